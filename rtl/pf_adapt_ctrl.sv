// Steers the adaptation pipeline: period ends, modes, radii, error choice, step size and record header.

`include "pf_assert.svh"

module pf_adapt_ctrl
  import pf_pkg::*;
#(
    parameter int unsigned RINGS  = 3,
    parameter int unsigned RING_W = 19
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  pf_desc_t                             desc_i,           // phase search output, cycle 0
    input  logic      [   RINGS-1:0][RING_W-1:0] ring_radius_i,    // the block's rings, cycle 0
    input  pf_frame_t                            frame_i,          // pilot state after the block
    input  phase_t                               freq_i,           // estimate after the block
    // delay lines
    output logic                                 window_read_o,
    // ring errors
    output logic      [   RINGS-1:0][RING_W-1:0] radius_o,         // cycle 2
    // error choice, with the errors
    output logic      [    POLS-1:0]             err_dd_o,         // decision-directed error
    output logic      [    POLS-1:0]             err_zero_o,       // no error
    // gradient bank
    output logic                                 read_valid_o,
    output logic      [   CTX_W-1:0]             read_ctx_o,
    output logic                                 read_restart_o,
    output logic                                 add_valid_o,
    output logic      [   CTX_W-1:0]             add_ctx_o,
    output logic                                 add_end_o,
    // step size
    output logic      [    MU_W-1:0]             mu_o,             // with the gradient sums
    output logic                                 mu_half_o,
    output logic                                 mirror_o,         // three cycles after mu_o
    output logic                                 zero_delta_o,     // with mirror_o
    // record header, with the step's delta
    output logic                                 update_valid_o,
    output logic      [   CTX_W-1:0]             update_ctx_o,
    output logic      [   GEN_W-1:0]             update_gen_o,
    output logic      [   SEQ_W-1:0]             update_target_o,
    output pf_frame_t                            update_frame_o,
    output phase_t                               update_freq_o,
    // context store
    output logic      [CONTEXTS-1:0]             dd_mode_o
);

  // Stages count cycles after desc_i.
  localparam int unsigned ST_COUNT = 1;
  localparam int unsigned ST_MODE = 2;
  localparam int unsigned ST_ERROR = 6;
  localparam int unsigned ST_SELECT = 7;
  localparam int unsigned ST_READ = 8;  // gradient bank
  localparam int unsigned ST_CONTRIB = 9;
  localparam int unsigned ST_SUM = 10;
  localparam int unsigned ST_DELTA = 13;
  localparam int unsigned ST_FRAME = LAT_PILOT;  // pilot unit output
  localparam int unsigned WINDOW_READ = ST_SELECT - 2;

  localparam int unsigned MASK_W = (1 << UPD_LOG2_W) - 1;

  localparam int unsigned X = 0;
  localparam int unsigned Y = 1;

  typedef logic [RING_W-1:0] ring_t;

  // DESCRIPTOR PIPELINE
  // Each stage reads only the fields it needs, and synthesis trims the rest.
  pf_desc_t [ST_DELTA:0] stage_desc;
  logic [ST_DELTA:ST_COUNT] ends_q;  // block ends an update period
  logic [ST_DELTA:ST_MODE] cma_q;  // block is in CMA mode
  logic [ST_DELTA:ST_MODE] rde_q;  // block is in radius-directed mode
  logic [ST_DELTA:ST_MODE] dd_q;  // block is in decision-directed mode

  pf_desc_line #(
      .DEPTH(ST_DELTA)
  ) u_desc_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .desc_i (desc_i),
      .stage_o(stage_desc)
  );

  always_ff @(posedge clk_i) begin
    ends_q[ST_DELTA:ST_COUNT+1] <= ends_q[ST_DELTA-1:ST_COUNT];
    cma_q[ST_DELTA:ST_MODE+1] <= cma_q[ST_DELTA-1:ST_MODE];
    rde_q[ST_DELTA:ST_MODE+1] <= rde_q[ST_DELTA-1:ST_MODE];
    dd_q[ST_DELTA:ST_MODE+1] <= dd_q[ST_DELTA-1:ST_MODE];
  end

  assign window_read_o = stage_desc[WINDOW_READ].valid;

  // BLOCK INDEX AND PERIOD BOUNDS
  logic [CONTEXTS-1:0][SEQ_W-1:0] restart_seq_q;
  logic [MASK_W-1:0] block_index;  // low bits of n
  logic [MASK_W-1:0] period_mask;
  logic period_start;
  logic period_end;
  logic starts_q;  // block starts an update period, cycle 1

  always_comb begin
    block_index = MASK_W'(desc_i.seq - restart_seq_q[desc_i.ctx]);
    if (desc_i.restart) begin
      block_index = '0;
    end
    period_mask  = ~({MASK_W{1'b1}} << desc_i.cfg.upd_log2);
    period_start = (block_index & period_mask) == '0;
    period_end   = (block_index & period_mask) == period_mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_seq_q <= '0;
    end else if (desc_i.valid && desc_i.restart) begin
      restart_seq_q[desc_i.ctx] <= desc_i.seq;
    end
  end

  always_ff @(posedge clk_i) begin
    starts_q <= period_start;
    ends_q[ST_COUNT] <= period_end;
  end

  // PERIOD COUNT AND MODE
  // The mode is decided at the first block of a period and held for the
  // rest of it. The past-CMA flag of the last block is both the period's
  // flag and dd_mode_o.
  logic [CONTEXTS-1:0][CMA_PERIODS_W-1:0] periods_q;
  logic [CONTEXTS-1:0] past_cma_q;
  logic [CONTEXTS-1:0] period_rde_q;  // rde of the period's first block
  logic [CMA_PERIODS_W-1:0] periods_before;
  logic [CMA_PERIODS_W-1:0] periods_after;
  logic block_past_cma;
  logic block_rde;

  always_comb begin
    periods_before = periods_q[stage_desc[ST_COUNT].ctx];
    if (stage_desc[ST_COUNT].restart) begin
      periods_before = '0;
    end

    block_past_cma = past_cma_q[stage_desc[ST_COUNT].ctx];
    block_rde = period_rde_q[stage_desc[ST_COUNT].ctx];
    if (starts_q) begin
      block_past_cma = periods_before >= stage_desc[ST_COUNT].cfg.cma_periods;
      block_rde = stage_desc[ST_COUNT].cfg.rde;
    end

    periods_after = periods_before;
    if (ends_q[ST_COUNT] && stage_desc[ST_COUNT].cfg.adapt_en && (periods_before != '1)) begin
      periods_after = periods_before + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      periods_q <= '0;
      past_cma_q <= '0;
      period_rde_q <= '0;
    end else if (stage_desc[ST_COUNT].valid) begin
      periods_q[stage_desc[ST_COUNT].ctx] <= periods_after;
      past_cma_q[stage_desc[ST_COUNT].ctx] <= block_past_cma;
      period_rde_q[stage_desc[ST_COUNT].ctx] <= block_rde;
    end
  end

  always_ff @(posedge clk_i) begin
    cma_q[ST_MODE] <= !block_past_cma;
    rde_q[ST_MODE] <= block_past_cma && block_rde;
    dd_q[ST_MODE]  <= block_past_cma && !block_rde;
  end

  assign dd_mode_o = past_cma_q;

  // RING RADII
  // In CMA mode every entry is the CMA radius, so the nearest-ring choice
  // has no effect and the same error unit serves both modes.
  ring_t [RINGS-1:0] ring_q;
  ring_t [RINGS-1:0] radius_d;
  ring_t [RINGS-1:0] radius_q;

  always_ff @(posedge clk_i) begin
    ring_q <= ring_radius_i;
  end

  always_comb begin
    radius_d = ring_q;
    if (!block_past_cma) begin
      radius_d = {RINGS{RING_W'(stage_desc[ST_COUNT].cfg.cma_radius)}};
    end
  end

  always_ff @(posedge clk_i) begin
    radius_q <= radius_d;
  end

  assign radius_o = radius_q;

  // ERROR CHOICE
  // The Y error is zero in CMA mode and, for DP-BPSK, in every mode.
  logic zero_y_q;

  always_ff @(posedge clk_i) begin
    zero_y_q <= cma_q[ST_ERROR-1] || (stage_desc[ST_ERROR-1].cfg.format == FMT_BPSK);
  end

  assign err_dd_o[X]    = dd_q[ST_ERROR];
  assign err_dd_o[Y]    = dd_q[ST_ERROR];
  assign err_zero_o[X]  = 1'b0;
  assign err_zero_o[Y]  = zero_y_q;

  // GRADIENT BANK
  assign read_valid_o   = stage_desc[ST_READ].valid;
  assign read_ctx_o     = stage_desc[ST_READ].ctx;
  assign read_restart_o = stage_desc[ST_READ].restart;
  assign add_valid_o    = stage_desc[ST_CONTRIB].valid;
  assign add_ctx_o      = stage_desc[ST_CONTRIB].ctx;
  assign add_end_o      = ends_q[ST_CONTRIB];

  // STEP SIZE
  // The radius-directed error has the CMA error's scale, so it takes the CMA step.
  // In CMA mode, and for DP-BPSK in every mode, the Y rows are the
  // time-reversed conjugates of the X rows.
  logic [MU_W-1:0] mu_q;
  logic mu_half_q;
  logic mirror_q;
  logic zero_delta_q;

  always_ff @(posedge clk_i) begin
    mu_q <= dd_q[ST_SUM-1] ? stage_desc[ST_SUM-1].cfg.mu_dd : stage_desc[ST_SUM-1].cfg.mu_cma;
    mu_half_q <= dd_q[ST_SUM-1] ? stage_desc[ST_SUM-1].cfg.mu_dd_half :
        stage_desc[ST_SUM-1].cfg.mu_cma_half;
    mirror_q <= cma_q[ST_DELTA-1] || (stage_desc[ST_DELTA-1].cfg.format == FMT_BPSK);
  end

  assign mu_o      = mu_q;
  assign mu_half_o = mu_half_q;
  assign mirror_o  = mirror_q;

  // A period that ends with adapt_en clear still sends its record, with a
  // zero delta. Only the adapt_en of the period's last block counts.
  always_ff @(posedge clk_i) begin
    zero_delta_q <= !stage_desc[ST_DELTA-1].cfg.adapt_en;
  end

  assign zero_delta_o = zero_delta_q;

  // FRAME STATE AND ESTIMATE
  // The pilot unit's state and the frequency estimate after the block travel
  // beside the descriptor, so that the record of the block ending a period
  // carries them.
  typedef struct packed {
    phase_t freq;
    pf_frame_t frame;
  } after_t;

  after_t [ST_DELTA:ST_FRAME+1] after_q;

  always_ff @(posedge clk_i) begin
    after_q[ST_FRAME+1] <= '{freq: freq_i, frame: frame_i};
    after_q[ST_DELTA:ST_FRAME+2] <= after_q[ST_DELTA-1:ST_FRAME+1];
  end

  // RECORD
  logic update_valid_q;
  logic [CTX_W-1:0] update_ctx_q;
  logic [GEN_W-1:0] update_gen_q;
  logic [SEQ_W-1:0] update_target_q;
  after_t update_after_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= stage_desc[ST_DELTA].valid && ends_q[ST_DELTA];
    end
  end

  always_ff @(posedge clk_i) begin
    update_ctx_q <= stage_desc[ST_DELTA].ctx;
    update_gen_q <= stage_desc[ST_DELTA].gen;
    update_target_q <= stage_desc[ST_DELTA].seq + SEQ_W'(stage_desc[ST_DELTA].cfg.delay);
    update_after_q <= after_q[ST_DELTA];
  end

  assign update_valid_o  = update_valid_q;
  assign update_ctx_o    = update_ctx_q;
  assign update_gen_o    = update_gen_q;
  assign update_target_o = update_target_q;
  assign update_frame_o  = update_after_q.frame;
  assign update_freq_o   = update_after_q.freq;

  // CHECKS
  `PF_STATIC_ASSERT(ErrorAfterMode, ST_ERROR > ST_MODE, "error choice ahead of the mode")
  `PF_STATIC_ASSERT(StepAfterMode, ST_SUM > ST_MODE && ST_DELTA > ST_SUM,
                    "step size ahead of the mode")
  `PF_STATIC_ASSERT(ReadAhead, ST_READ + 1 == ST_CONTRIB, "forwarding covers one cycle only")
  `PF_STATIC_ASSERT(FrameAhead, ST_FRAME + 1 < ST_DELTA,
                    "pilot state arrives after the record is formed")
  `PF_STATIC_ASSERT(RingFits, RING_W >= RADIUS_W, "ring radius narrower than the CMA radius")

  `PF_ASSERT_KNOWN(UpdateValidKnown, update_valid_o)
  `PF_ASSERT_KNOWN_IF(ZeroDeltaKnown, zero_delta_q, stage_desc[ST_DELTA].valid)
  `PF_ASSERT(OneMode, stage_desc[ST_MODE].valid |-> $onehot({cma_q[ST_MODE], rde_q[ST_MODE],
                                                             dd_q[ST_MODE]}))
  `PF_ASSERT_KNOWN_IF(RingKnown, ring_radius_i, desc_i.valid)

`ifndef PF_ASSERT_OFF
  // The count moves only at a period end with adapt_en set
  logic count_kept;

  assign count_kept = periods_after == periods_before;

  `PF_ASSERT(CountAtPeriodEnd, stage_desc[ST_COUNT].valid && !ends_q[ST_COUNT] |-> count_kept)
  `PF_ASSERT(CountNeedsAdapt,
             stage_desc[ST_COUNT].valid && !stage_desc[ST_COUNT].cfg.adapt_en |-> count_kept)

  // Blocks counted since the last period end, checked against the period ends
  // found from the sequence numbers, so every period yields exactly one record
  // and every block takes the mode of the first block of its period.
  logic [CONTEXTS-1:0][MASK_W:0] period_blocks_q;
  logic [MASK_W:0] period_blocks;
  logic [MASK_W:0] period_length;
  logic [CONTEXTS-1:0][2:0] period_modes_q;
  logic [2:0] delta_mode;
  logic mode_kept;  // same mode as the context's previous block

  always_comb begin
    period_blocks = period_blocks_q[stage_desc[ST_DELTA].ctx] + 1'b1;
    if (stage_desc[ST_DELTA].restart) begin
      period_blocks = (MASK_W + 1)'(1);
    end
    period_length = (MASK_W + 1)'(1) << stage_desc[ST_DELTA].cfg.upd_log2;
    delta_mode = {cma_q[ST_DELTA], rde_q[ST_DELTA], dd_q[ST_DELTA]};
    mode_kept = delta_mode == period_modes_q[stage_desc[ST_DELTA].ctx];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_blocks_q <= '0;
      period_modes_q  <= '0;
    end else if (stage_desc[ST_DELTA].valid) begin
      period_blocks_q[stage_desc[ST_DELTA].ctx] <= ends_q[ST_DELTA] ? '0 : period_blocks;
      period_modes_q[stage_desc[ST_DELTA].ctx]  <= delta_mode;
    end
  end

  `PF_ASSERT(OneUpdatePerPeriod,
             stage_desc[ST_DELTA].valid |-> ends_q[ST_DELTA] == (period_blocks == period_length))
  `PF_ASSERT(RecordAtPeriodEnd, update_valid_q == $past
             (stage_desc[ST_DELTA].valid && ends_q[ST_DELTA]))
  `PF_ASSERT(OneModePerPeriod,
             stage_desc[ST_DELTA].valid && (period_blocks != (MASK_W + 1)'(1)) |-> mode_kept)
`endif

endmodule

// Forms the equalizer errors, accumulates gradients per context and sends tap updates.

`include "pf_assert.svh"

module pf_adapt
  import pf_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // FFE input
    input  pf_desc_t                   ffe_desc_i,
    input  ext_block_t                 ffe_ext_i,
    // FFE output
    input  pf_desc_t                   y_desc_i,
    input  sym_block_t                 y_i,
    // phase search output
    input  pf_desc_t                   feed_desc_i,
    input  pf_dd_feed_t                feed_i,
    // context store
    output pf_update_t                 update_o,
    output logic        [CONTEXTS-1:0] dd_mode_o
);

  // Stages count cycles after AT_PILOT.
  localparam int unsigned ST_COUNT = 1;
  localparam int unsigned ST_MODE = 2;
  localparam int unsigned ST_RADII = 2;
  localparam int unsigned ST_ERROR = 6;
  localparam int unsigned ST_SELECT = 7;
  localparam int unsigned ST_READ = 8;  // gradient bank
  localparam int unsigned ST_CONTRIB = 9;
  localparam int unsigned ST_SUM = 10;
  localparam int unsigned ST_DELTA = 12;
  localparam int unsigned ST_UPDATE = 13;
  localparam int unsigned UPDATE_AT = AT_PILOT + ST_UPDATE;
  localparam int unsigned RING_LAT = 6;  // pf_adapt_cma
  localparam int unsigned DD_LAT = 6;  // pf_adapt_dd

  // Delay line read points
  localparam int unsigned WINDOW_READ_AT = AT_PILOT + ST_SELECT - 2;
  localparam int unsigned LANE_READ_AT = AT_PILOT - 2;
  localparam int unsigned WINDOW_DELAY = WINDOW_READ_AT - AT_FFE;
  localparam int unsigned LANE_DELAY = LANE_READ_AT - AT_FOE;

  localparam int unsigned CONTRIB_W = ERR_W + SAMPLE_W + $clog2(2 * ADAPT_SYMS);
  localparam int unsigned MASK_W = (1 << UPD_LOG2_W) - 1;

  // Ring lists in units of L^2, padded to RINGS entries by repeating the last
  localparam int unsigned RINGS = 3;
  localparam int unsigned RING_NUMBER_W = 5;
  localparam logic [RING_NUMBER_W-1:0] RING_BPSK = 1;
  localparam logic [RING_NUMBER_W-1:0] RING_INNER = 2;
  localparam logic [RING_NUMBER_W-1:0] RING_MIDDLE = 10;
  localparam logic [RING_NUMBER_W-1:0] RING_OUTER = 18;
  localparam int unsigned LEVEL_SQ_W = 2 * LEVEL_W;
  localparam int unsigned RING_LEVEL_W = LEVEL_W + RING_NUMBER_W;
  localparam int unsigned RING_PRODUCT_W = LEVEL_SQ_W + RING_NUMBER_W;
  localparam int unsigned RING_W = RING_PRODUCT_W - CMA_MAG_SHIFT;

  localparam int unsigned X = 0;
  localparam int unsigned Y = 1;

  typedef csample_t [POLS-1:0][ADAPT_SYMS-1:0][TAPS-1:0] windows_t;  // [input][lane][tap]
  typedef cplx_t [POLS-1:0][ADAPT_SYMS-1:0] lanes_t;  // [output][lane]
  typedef logic signed [CONTRIB_W-1:0] contrib_t;
  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef grad_t [POLS-1:0][POLS-1:0][TAPS-1:0] grad_part_t;  // [output][input][tap]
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
      .desc_i (feed_desc_i),
      .stage_o(stage_desc)
  );

  always_ff @(posedge clk_i) begin
    ends_q[ST_DELTA:ST_COUNT+1] <= ends_q[ST_DELTA-1:ST_COUNT];
    cma_q[ST_DELTA:ST_MODE+1] <= cma_q[ST_DELTA-1:ST_MODE];
    rde_q[ST_DELTA:ST_MODE+1] <= rde_q[ST_DELTA-1:ST_MODE];
    dd_q[ST_DELTA:ST_MODE+1] <= dd_q[ST_DELTA-1:ST_MODE];
  end

  // BLOCK INDEX AND PERIOD END
  logic [CONTEXTS-1:0][SEQ_W-1:0] restart_seq_q;
  logic [MASK_W-1:0] block_index;  // low bits of n
  logic [MASK_W-1:0] period_mask;
  logic period_end;

  always_comb begin
    block_index = MASK_W'(feed_desc_i.seq - restart_seq_q[feed_desc_i.ctx]);
    if (feed_desc_i.restart) begin
      block_index = '0;
    end
    period_mask = ~({MASK_W{1'b1}} << feed_desc_i.cfg.upd_log2);
    period_end  = (block_index & period_mask) == period_mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_seq_q <= '0;
    end else if (feed_desc_i.valid && feed_desc_i.restart) begin
      restart_seq_q[feed_desc_i.ctx] <= feed_desc_i.seq;
    end
  end

  always_ff @(posedge clk_i) begin
    ends_q[ST_COUNT] <= period_end;
  end

  // PERIOD COUNT AND MODE
  logic [CONTEXTS-1:0][CMA_PERIODS_W-1:0] periods_q;
  logic [CONTEXTS-1:0] past_cma_q;
  logic [CMA_PERIODS_W-1:0] periods_before;
  logic [CMA_PERIODS_W-1:0] periods_after;
  logic block_past_cma;

  always_comb begin
    periods_before = periods_q[stage_desc[ST_COUNT].ctx];
    if (stage_desc[ST_COUNT].restart) begin
      periods_before = '0;
    end
    block_past_cma = periods_before >= stage_desc[ST_COUNT].cfg.cma_periods;
    periods_after  = periods_before;
    if (ends_q[ST_COUNT] && (periods_before != '1)) begin
      periods_after = periods_before + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      periods_q  <= '0;
      past_cma_q <= '0;
    end else if (stage_desc[ST_COUNT].valid) begin
      periods_q[stage_desc[ST_COUNT].ctx]  <= periods_after;
      past_cma_q[stage_desc[ST_COUNT].ctx] <= block_past_cma;
    end
  end

  always_ff @(posedge clk_i) begin
    cma_q[ST_MODE] <= !block_past_cma;
    rde_q[ST_MODE] <= block_past_cma && stage_desc[ST_COUNT].cfg.rde;
    dd_q[ST_MODE]  <= block_past_cma && !stage_desc[ST_COUNT].cfg.rde;
  end

  assign dd_mode_o = past_cma_q;

  // RING RADII
  // In CMA mode every entry is the CMA radius, so the nearest-ring choice
  // has no effect and the same error unit serves both modes.
  // Each ring number times L is registered at the input, so that the only
  // multiply, by L, follows a register. L*L from the input port missed the
  // clock.
  logic [RING_LEVEL_W-1:0] bpsk_level_q;
  logic [RING_LEVEL_W-1:0] inner_level_q;
  logic [RING_LEVEL_W-1:0] middle_level_q;
  logic [RING_LEVEL_W-1:0] outer_level_q;
  logic [LEVEL_W-1:0] block_level;
  ring_t [RINGS-1:0] radius_d;
  ring_t [RINGS-1:0] radius_q;

  always_ff @(posedge clk_i) begin
    bpsk_level_q   <= RING_LEVEL_W'(RING_BPSK) * RING_LEVEL_W'(feed_desc_i.cfg.sym_level);
    inner_level_q  <= RING_LEVEL_W'(RING_INNER) * RING_LEVEL_W'(feed_desc_i.cfg.sym_level);
    middle_level_q <= RING_LEVEL_W'(RING_MIDDLE) * RING_LEVEL_W'(feed_desc_i.cfg.sym_level);
    outer_level_q  <= RING_LEVEL_W'(RING_OUTER) * RING_LEVEL_W'(feed_desc_i.cfg.sym_level);
  end

  assign block_level = stage_desc[ST_COUNT].cfg.sym_level;

  function automatic ring_t ring_radius(input logic [RING_LEVEL_W-1:0] ring_level,
                                        input logic [LEVEL_W-1:0] level);
    logic [RING_PRODUCT_W-1:0] scaled;
    scaled = RING_PRODUCT_W'(ring_level) * RING_PRODUCT_W'(level);
    return RING_W'(scaled >> CMA_MAG_SHIFT);
  endfunction

  always_comb begin
    unique case (stage_desc[ST_COUNT].cfg.format)
      FMT_BPSK: radius_d = {RINGS{ring_radius(bpsk_level_q, block_level)}};
      FMT_QPSK: radius_d = {RINGS{ring_radius(inner_level_q, block_level)}};
      FMT_8QAM: begin
        radius_d = {RINGS{ring_radius(middle_level_q, block_level)}};
        radius_d[0] = ring_radius(inner_level_q, block_level);
      end
      default: begin
        radius_d[0] = ring_radius(inner_level_q, block_level);
        radius_d[1] = ring_radius(middle_level_q, block_level);
        radius_d[2] = ring_radius(outer_level_q, block_level);
      end
    endcase
    if (!block_past_cma) begin
      radius_d = {RINGS{RING_W'(stage_desc[ST_COUNT].cfg.cma_radius)}};
    end
  end

  always_ff @(posedge clk_i) begin
    radius_q <= radius_d;
  end

  // DELAY LINES
  windows_t window;
  lanes_t   lane_q;

  pf_adapt_delay #(
      .WINDOW_DELAY(WINDOW_DELAY),
      .LANE_DELAY  (LANE_DELAY)
  ) u_delay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .window_valid_i(ffe_desc_i.valid),
      .ffe_ext_i     (ffe_ext_i),
      .lane_valid_i  (y_desc_i.valid),
      .y_i           (y_i),
      .window_read_i (stage_desc[WINDOW_READ_AT-AT_PILOT].valid),
      .window_o      (window),
      .lane_o        (lane_q)
  );

  // ERRORS
  cplx_t [POLS-1:0][ADAPT_SYMS-1:0] err_dd;
  cplx_t [POLS-1:0][ADAPT_SYMS-1:0] err_ring;
  cplx_t [POLS-1:0][ADAPT_SYMS-1:0] err_d;
  logic error_bpsk;

  pf_adapt_dd u_dd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(feed_desc_i.valid),
      .feed_i (feed_i),
      .err_o  (err_dd)
  );

  for (genvar o = 0; o < POLS; o++) begin : g_ring_pol
    for (genvar s = 0; s < ADAPT_SYMS; s++) begin : g_ring_lane
      pf_adapt_cma #(
          .RINGS (RINGS),
          .RING_W(RING_W)
      ) u_ring (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .valid_i (feed_desc_i.valid),
          .y_i     (lane_q[o][s]),
          .radius_i(radius_q),
          .err_o   (err_ring[o][s])
      );
    end
  end

  // The Y error is zero in CMA mode and, for DP-BPSK, in every mode.
  assign error_bpsk = stage_desc[ST_ERROR].cfg.format == FMT_BPSK;

  always_comb begin
    for (int s = 0; s < ADAPT_SYMS; s++) begin
      err_d[X][s] = dd_q[ST_ERROR] ? err_dd[X][s] : err_ring[X][s];
      err_d[Y][s] = dd_q[ST_ERROR] ? err_dd[Y][s] : '0;
      if (rde_q[ST_ERROR]) begin
        err_d[Y][s] = err_ring[Y][s];
      end
      if (error_bpsk) begin
        err_d[Y][s] = '0;
      end
    end
  end

  // GRADIENTS
  contrib_t [POLS-1:0][POLS-1:0][TAPS-1:0] contrib_re;
  contrib_t [POLS-1:0][POLS-1:0][TAPS-1:0] contrib_im;
  grad_part_t sum_re;
  grad_part_t sum_im;

  for (genvar o = 0; o < POLS; o++) begin : g_out
    for (genvar i = 0; i < POLS; i++) begin : g_in
      pf_adapt_grad u_grad (
          .clk_i       (clk_i),
          .err_i       (err_d[o]),
          .window_i    (window[i]),
          .contrib_re_o(contrib_re[o][i]),
          .contrib_im_o(contrib_im[o][i])
      );
    end
  end

  pf_adapt_bank u_bank (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_valid_i  (stage_desc[ST_READ].valid),
      .read_ctx_i    (stage_desc[ST_READ].ctx),
      .read_restart_i(stage_desc[ST_READ].restart),
      .add_valid_i   (stage_desc[ST_CONTRIB].valid),
      .add_ctx_i     (stage_desc[ST_CONTRIB].ctx),
      .add_end_i     (ends_q[ST_CONTRIB]),
      .contrib_re_i  (contrib_re),
      .contrib_im_i  (contrib_im),
      .sum_re_o      (sum_re),
      .sum_im_o      (sum_im)
  );

  // STEP SIZE
  // The radius-directed error has the CMA error's scale, so it takes the CMA step.
  logic [MU_W-1:0] mu;
  logic mirror;
  tap_store_t update_delta;

  assign mu = dd_q[ST_SUM] ? stage_desc[ST_SUM].cfg.mu_dd : stage_desc[ST_SUM].cfg.mu_cma;

  // In CMA mode, and for DP-BPSK in every mode, the Y rows are the
  // time-reversed conjugates of the X rows.
  assign mirror = cma_q[ST_DELTA] || (stage_desc[ST_DELTA].cfg.format == FMT_BPSK);

  pf_adapt_step u_step (
      .clk_i   (clk_i),
      .sum_re_i(sum_re),
      .sum_im_i(sum_im),
      .mu_i    (mu),
      .mirror_i(mirror),
      .delta_o (update_delta)
  );

  // UPDATE
  logic update_valid_q;
  logic [CTX_W-1:0] update_ctx_q;
  logic [GEN_W-1:0] update_gen_q;
  logic [SEQ_W-1:0] update_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= stage_desc[ST_DELTA].valid && ends_q[ST_DELTA] && stage_desc[ST_DELTA].cfg.adapt_en;
    end
  end

  always_ff @(posedge clk_i) begin
    update_ctx_q <= stage_desc[ST_DELTA].ctx;
    update_gen_q <= stage_desc[ST_DELTA].gen;
    update_target_q <= stage_desc[ST_DELTA].seq + SEQ_W'(stage_desc[ST_DELTA].cfg.delay);
  end

  assign update_o = '{
          valid: update_valid_q,
          ctx: update_ctx_q,
          gen: update_gen_q,
          target: update_target_q,
          delta: update_delta
      };

  // CHECKS
  `PF_STATIC_ASSERT(UpdateInTime, UPDATE_AT <= UPDATE_DEADLINE, "update leaves after the deadline")
  `PF_STATIC_ASSERT(DdAligned, ST_ERROR == DD_LAT, "decision-directed error latency changed")
  `PF_STATIC_ASSERT(RingAligned, ST_ERROR == RING_LAT && ST_RADII == 2,
                    "ring error latency changed")
  `PF_STATIC_ASSERT(RingFits, RING_W >= RADIUS_W, "ring radius narrower than the CMA radius")

  `PF_ASSERT_KNOWN(UpdateValidKnown, update_o.valid)
  `PF_ASSERT_KNOWN_IF(UpdateKnown, update_o, update_o.valid)
  `PF_STATIC_ASSERT(ReadAhead, ST_READ + 1 == ST_CONTRIB, "forwarding covers one cycle only")
  `PF_ASSERT(OneMode, stage_desc[ST_MODE].valid |-> $onehot({cma_q[ST_MODE], rde_q[ST_MODE],
                                                             dd_q[ST_MODE]}))

`ifndef PF_ASSERT_OFF
  // The alignment and deadline checks look back across the whole pipeline on
  // purpose. They are simulation only.
  /* verilator lint_off TICKCOUNT */

  // Cycles since reset, so that the checks below look back at reset values only.
  logic [$clog2(UPDATE_AT+1)-1:0] history_q;
  logic history_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (!history_full) begin
      history_q <= history_q + 1'b1;
    end
  end

  assign history_full = history_q == ($bits(history_q))'(UPDATE_AT);

  // The three inputs of a block arrive at their fixed points.
  `PF_ASSERT(YAligned, history_full |-> y_desc_i.valid == $past(ffe_desc_i.valid, AT_FOE - AT_FFE)
                       && (!y_desc_i.valid || y_desc_i == $past(ffe_desc_i, AT_FOE - AT_FFE)))
  `PF_ASSERT(FeedAligned,
             history_full |-> feed_desc_i.valid == $past(ffe_desc_i.valid, AT_PILOT - AT_FFE)
             && (!feed_desc_i.valid || feed_desc_i == $past(ffe_desc_i, AT_PILOT - AT_FFE)))

  // The update of a block leaves UPDATE_AT cycles after its issue.
  logic [CTX_W+GEN_W+SEQ_W:0] issue_key;
  logic [CTX_W+GEN_W+SEQ_W:0] update_key;

  assign issue_key = {
    ffe_desc_i.valid, ffe_desc_i.ctx, ffe_desc_i.gen, ffe_desc_i.seq + SEQ_W'(ffe_desc_i.cfg.delay)
  };
  assign update_key = {update_o.valid, update_o.ctx, update_o.gen, update_o.target};

  `PF_ASSERT(UpdateDeadline, update_o.valid |-> $past(issue_key, UPDATE_AT - AT_FFE) == update_key)
  /* verilator lint_on TICKCOUNT */

  // Blocks counted since the last period end, checked against the period ends
  // found from the sequence numbers, so every period yields at most one update.
  logic [CONTEXTS-1:0][MASK_W:0] period_blocks_q;
  logic [MASK_W:0] period_blocks;
  logic [MASK_W:0] period_length;

  always_comb begin
    period_blocks = period_blocks_q[stage_desc[ST_DELTA].ctx] + 1'b1;
    if (stage_desc[ST_DELTA].restart) begin
      period_blocks = (MASK_W + 1)'(1);
    end
    period_length = (MASK_W + 1)'(1) << stage_desc[ST_DELTA].cfg.upd_log2;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_blocks_q <= '0;
    end else if (stage_desc[ST_DELTA].valid) begin
      period_blocks_q[stage_desc[ST_DELTA].ctx] <= ends_q[ST_DELTA] ? '0 : period_blocks;
    end
  end

  `PF_ASSERT(OneUpdatePerPeriod,
             stage_desc[ST_DELTA].valid |-> ends_q[ST_DELTA] == (period_blocks == period_length))
  `PF_ASSERT(UpdateAtPeriodEnd, update_valid_q |-> $past(ends_q[ST_DELTA]))
`endif

endmodule

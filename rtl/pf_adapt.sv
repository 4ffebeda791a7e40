// Forms the equalizer errors, accumulates gradients per context and sends period-end records.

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
    // pilot unit and frequency estimator, LAT_PILOT cycles after feed_desc_i
    input  pf_frame_t                  frame_i,
    input  phase_t                     freq_i,
    // context store
    output pf_update_t                 update_o,
    output logic        [CONTEXTS-1:0] dd_mode_o
);

  // Stages count cycles after AT_PILOT, as in pf_adapt_ctrl.
  localparam int unsigned ST_RADII = 2;
  localparam int unsigned ST_ERROR = 6;
  localparam int unsigned ST_SELECT = 7;
  localparam int unsigned ST_UPDATE = 14;
  localparam int unsigned UPDATE_AT = AT_PILOT + ST_UPDATE;
  localparam int unsigned RING_LAT = 6;  // pf_adapt_cma
  localparam int unsigned DD_LAT = 6;  // pf_adapt_dd

  // Delay line read points
  localparam int unsigned WINDOW_READ_AT = AT_PILOT + ST_SELECT - 2;
  localparam int unsigned LANE_READ_AT = AT_PILOT - 2;
  localparam int unsigned WINDOW_DELAY = WINDOW_READ_AT - AT_FFE;
  localparam int unsigned LANE_DELAY = LANE_READ_AT - AT_FOE;

  localparam int unsigned CONTRIB_W = CMA_ERR_W + SAMPLE_W + $clog2(2 * ADAPT_SYMS);

  // Ring radii in units of L^2/2^CMA_MAG_SHIFT, the largest 18
  localparam int unsigned RINGS = 3;
  localparam int unsigned RING_W = 2 * LEVEL_W + 5 - CMA_MAG_SHIFT;

  typedef csample_t [POLS-1:0][ADAPT_SYMS-1:0][TAPS-1:0] windows_t;  // [input][lane][tap]
  typedef cplx_t [POLS-1:0][ADAPT_SYMS-1:0] lanes_t;  // [output][lane]
  typedef logic [RINGS-1:0][RING_W-1:0] radii_t;

  // RING RADII
  // Formed from the FFE input's descriptor and carried with the block's
  // lanes, so that no product of configuration fields is left in the
  // adaptation's own stages.
  radii_t ring_early;
  radii_t ring_late;
  radii_t radius;

  pf_adapt_radii #(
      .RINGS  (RINGS),
      .RING_W (RING_W),
      .LATENCY(AT_FOE - AT_FFE)
  ) u_radii (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (ffe_desc_i.valid),
      .format_i(ffe_desc_i.cfg.format),
      .level_i (ffe_desc_i.cfg.sym_level),
      .radius_o(ring_early)
  );

  // DELAY LINES
  windows_t window;
  lanes_t lane;
  logic window_read;

  pf_adapt_delay #(
      .WINDOW_DELAY(WINDOW_DELAY),
      .LANE_DELAY  (LANE_DELAY),
      .RADII_W     ($bits(radii_t))
  ) u_delay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .window_valid_i(ffe_desc_i.valid),
      .ffe_ext_i     (ffe_ext_i),
      .lane_valid_i  (y_desc_i.valid),
      .y_i           (y_i),
      .radii_i       (ring_early),
      .window_read_i (window_read),
      .window_o      (window),
      .lane_o        (lane),
      .radii_o       (ring_late)
  );

  // CONTROL
  logic [POLS-1:0] err_dd_choice;
  logic [POLS-1:0] err_zero_choice;
  logic read_valid;
  logic [CTX_W-1:0] read_ctx;
  logic read_restart;
  logic add_valid;
  logic [CTX_W-1:0] add_ctx;
  logic add_end;
  logic [MU_W-1:0] mu;
  logic mu_half;
  logic mirror;
  logic zero_delta;
  logic update_valid;
  logic [CTX_W-1:0] update_ctx;
  logic [GEN_W-1:0] update_gen;
  logic [SEQ_W-1:0] update_target;
  pf_frame_t update_frame;
  phase_t update_freq;

  pf_adapt_ctrl #(
      .RINGS (RINGS),
      .RING_W(RING_W)
  ) u_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .desc_i         (feed_desc_i),
      .ring_radius_i  (ring_late),
      .frame_i        (frame_i),
      .freq_i         (freq_i),
      .window_read_o  (window_read),
      .radius_o       (radius),
      .err_dd_o       (err_dd_choice),
      .err_zero_o     (err_zero_choice),
      .read_valid_o   (read_valid),
      .read_ctx_o     (read_ctx),
      .read_restart_o (read_restart),
      .add_valid_o    (add_valid),
      .add_ctx_o      (add_ctx),
      .add_end_o      (add_end),
      .mu_o           (mu),
      .mu_half_o      (mu_half),
      .mirror_o       (mirror),
      .zero_delta_o   (zero_delta),
      .update_valid_o (update_valid),
      .update_ctx_o   (update_ctx),
      .update_gen_o   (update_gen),
      .update_target_o(update_target),
      .update_frame_o (update_frame),
      .update_freq_o  (update_freq),
      .dd_mode_o      (dd_mode_o)
  );

  // ERRORS
  cplx_t [POLS-1:0][ADAPT_SYMS-1:0] err_dd;
  cerr_t [POLS-1:0][ADAPT_SYMS-1:0] err_ring;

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
          .y_i     (lane[o][s]),
          .radius_i(radius),
          .err_o   (err_ring[o][s])
      );
    end
  end

  // GRADIENTS
  logic [POLS-1:0][POLS-1:0][TAPS-1:0][CONTRIB_W-1:0] contrib_re;
  logic [POLS-1:0][POLS-1:0][TAPS-1:0][CONTRIB_W-1:0] contrib_im;
  logic [POLS-1:0][POLS-1:0][TAPS-1:0][GRAD_W-1:0] sum_re;
  logic [POLS-1:0][POLS-1:0][TAPS-1:0][GRAD_W-1:0] sum_im;

  for (genvar o = 0; o < POLS; o++) begin : g_out
    for (genvar i = 0; i < POLS; i++) begin : g_in
      pf_adapt_grad #(
          .INVERT(o == 1)
      ) u_grad (
          .clk_i       (clk_i),
          .err_ring_i  (err_ring[o]),
          .err_dd_i    (err_dd[o]),
          .dd_i        (err_dd_choice[o]),
          .zero_i      (err_zero_choice[o]),
          .window_i    (window[i]),
          .contrib_re_o(contrib_re[o][i]),
          .contrib_im_o(contrib_im[o][i])
      );
    end
  end

  pf_adapt_bank u_bank (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_valid_i  (read_valid),
      .read_ctx_i    (read_ctx),
      .read_restart_i(read_restart),
      .add_valid_i   (add_valid),
      .add_ctx_i     (add_ctx),
      .add_end_i     (add_end),
      .contrib_re_i  (contrib_re),
      .contrib_im_i  (contrib_im),
      .sum_re_o      (sum_re),
      .sum_im_o      (sum_im)
  );

  // STEP SIZE
  tap_store_t update_delta;

  pf_adapt_step u_step (
      .clk_i    (clk_i),
      .sum_re_i (sum_re),
      .sum_im_i (sum_im),
      .mu_i     (mu),
      .mu_half_i(mu_half),
      .mirror_i (mirror),
      .zero_i   (zero_delta),
      .delta_o  (update_delta)
  );

  // RECORD
  assign update_o = '{
          valid: update_valid,
          ctx: update_ctx,
          gen: update_gen,
          target: update_target,
          freq: update_freq,
          frame: update_frame,
          delta: update_delta
      };

  // CHECKS
  `PF_STATIC_ASSERT(UpdateInTime, UPDATE_AT <= UPDATE_DEADLINE, "record leaves after the deadline")
  `PF_STATIC_ASSERT(RecordInputs, AT_PILOT + LAT_PILOT == AT_RECORD,
                    "pilot state and estimate leave the pilot unit at another cycle")
  `PF_STATIC_ASSERT(LanesAfterFfe, LANE_READ_AT > AT_FOE && WINDOW_READ_AT > AT_FFE,
                    "delay line read ahead of its write")
  `PF_STATIC_ASSERT(DdAligned, ST_ERROR == DD_LAT, "decision-directed error latency changed")
  `PF_STATIC_ASSERT(RingAligned, ST_ERROR == RING_LAT && ST_RADII == 2,
                    "ring error latency changed")

  `PF_ASSERT_KNOWN(UpdateValidKnown, update_o.valid)
  `PF_ASSERT_KNOWN_IF(UpdateKnown, update_o, update_o.valid)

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

  // The record of a block leaves UPDATE_AT cycles after its issue, with a
  // zero delta when the block's adapt_en is clear.
  logic [CTX_W+GEN_W+SEQ_W:0] issue_key;
  logic [CTX_W+GEN_W+SEQ_W:0] update_key;

  assign issue_key = {
    ffe_desc_i.valid, ffe_desc_i.ctx, ffe_desc_i.gen, ffe_desc_i.seq + SEQ_W'(ffe_desc_i.cfg.delay)
  };
  assign update_key = {update_o.valid, update_o.ctx, update_o.gen, update_o.target};

  `PF_ASSERT(UpdateDeadline, update_o.valid |-> $past(issue_key, UPDATE_AT - AT_FFE) == update_key)
  `PF_ASSERT(IdleRecordZero, update_o.valid && !$past(ffe_desc_i.cfg.adapt_en, UPDATE_AT - AT_FFE)
                             |-> update_o.delta == '0)
  `PF_ASSERT(WindowReadAligned, history_full |-> window_read == $past
                                (ffe_desc_i.valid, WINDOW_DELAY))
  /* verilator lint_on TICKCOUNT */

  // The rings that reach the CMA stage are those of the block's own
  // configuration, also across commits.
  function automatic radii_t ring_list(input pf_format_e format, input logic [LEVEL_W-1:0] level);
    longint square;
    logic [RING_W-1:0] inner;
    logic [RING_W-1:0] middle;
    square = longint'(level) * longint'(level);
    inner  = RING_W'((2 * square) >> CMA_MAG_SHIFT);
    middle = RING_W'((10 * square) >> CMA_MAG_SHIFT);
    unique case (format)
      FMT_BPSK: return {RINGS{RING_W'(square >> CMA_MAG_SHIFT)}};
      FMT_QPSK: return {RINGS{inner}};
      FMT_8QAM: return {middle, middle, inner};
      default:  return {RING_W'((18 * square) >> CMA_MAG_SHIFT), middle, inner};
    endcase
  endfunction

  `PF_ASSERT(RingsOwnConfig, feed_desc_i.valid |-> ring_late == ring_list(
                             feed_desc_i.cfg.format, feed_desc_i.cfg.sym_level))
`endif

endmodule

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
  localparam int unsigned ST_ROTATED = 5;
  localparam int unsigned ST_ERROR = 6;
  localparam int unsigned ST_SELECT = 7;
  localparam int unsigned ST_READ = 8;  // gradient bank
  localparam int unsigned ST_CONTRIB = 9;
  localparam int unsigned ST_SUM = 10;
  localparam int unsigned ST_DELTA = 12;
  localparam int unsigned ST_UPDATE = 13;
  localparam int unsigned UPDATE_AT = AT_PILOT + ST_UPDATE;
  localparam int unsigned RING_LAT = 6;  // pf_adapt_cma

  // Both delay lines share one write pointer and read at a fixed distance behind it.
  // Each read port counts its own pointer, because an address formed from the
  // write pointer fanned out to every macro tile and missed the clock.
  localparam int unsigned DELAY_DEPTH = 64;
  localparam int unsigned DELAY_AW = $clog2(DELAY_DEPTH);
  localparam int unsigned WINDOW_READ_AT = AT_PILOT + ST_SELECT - 2;
  localparam int unsigned LANE_READ_AT = AT_PILOT - 2;
  localparam int unsigned WINDOW_DELAY = WINDOW_READ_AT - AT_FFE;
  localparam int unsigned LANE_DELAY = LANE_READ_AT - AT_FOE;

  localparam int unsigned EPS_W = DEC_W + 1;
  localparam int unsigned PRODUCT_W = ERR_W + SAMPLE_W;
  localparam int unsigned CONTRIB_W = PRODUCT_W + $clog2(2 * ADAPT_SYMS);
  localparam int unsigned TOTAL_W = GRAD_W + 1;
  localparam int unsigned WIDE_W = GRAD_W + 2;  // covers a shift by 2**MU_W - 1
  localparam int unsigned ROUNDED_W = GRAD_W + 1;
  localparam int unsigned MASK_W = (1 << UPD_LOG2_W) - 1;
  localparam int unsigned DELTA_W = TAP_STORE_W;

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

  typedef csample_t [TAPS-1:0] window_t;
  typedef window_t [ADAPT_SYMS-1:0] pol_windows_t;
  typedef pol_windows_t [POLS-1:0] windows_t;  // [input][lane]
  typedef cplx_t [POLS-1:0][ADAPT_SYMS-1:0] lanes_t;  // [output][lane]
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [CONTRIB_W-1:0] contrib_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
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
  logic [DELAY_AW-1:0] write_ptr_q;
  logic [DELAY_AW-1:0] window_read_ptr_q;
  logic [DELAY_AW-1:0] lane_read_ptr_q;
  windows_t window_in;
  windows_t window_ram;
  windows_t window_q;
  lanes_t lane_in;
  lanes_t lane_ram;
  lanes_t lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q       <= '0;
      window_read_ptr_q <= DELAY_AW'(DELAY_DEPTH - WINDOW_DELAY);
      lane_read_ptr_q   <= DELAY_AW'(DELAY_DEPTH - LANE_DELAY);
    end else begin
      write_ptr_q       <= write_ptr_q + 1'b1;
      window_read_ptr_q <= window_read_ptr_q + 1'b1;
      lane_read_ptr_q   <= lane_read_ptr_q + 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < POLS; i++) begin
      for (int s = 0; s < ADAPT_SYMS; s++) begin
        for (int t = 0; t < TAPS; t++) begin
          window_in[i][s][t] = ffe_ext_i[i][2*s*ADAPT_STRIDE+t+TAP_OFFSET];
        end
      end
    end
    for (int o = 0; o < POLS; o++) begin
      for (int s = 0; s < ADAPT_SYMS; s++) begin
        lane_in[o][s] = y_i[o][s*ADAPT_STRIDE];
      end
    end
  end

  pf_ram_1r1w #(
      .WIDTH($bits(windows_t)),
      .DEPTH(DELAY_DEPTH)
  ) u_window_ram (
      .clk_i  (clk_i),
      .we_i   (ffe_desc_i.valid),
      .waddr_i(write_ptr_q),
      .wdata_i(window_in),
      .re_i   (stage_desc[WINDOW_READ_AT-AT_PILOT].valid),
      .raddr_i(window_read_ptr_q),
      .rdata_o(window_ram)
  );

  pf_ram_1r1w #(
      .WIDTH($bits(lanes_t)),
      .DEPTH(DELAY_DEPTH)
  ) u_lane_ram (
      .clk_i  (clk_i),
      .we_i   (y_desc_i.valid),
      .waddr_i(write_ptr_q),
      .wdata_i(lane_in),
      .re_i   (1'b1),
      .raddr_i(lane_read_ptr_q),
      .rdata_o(lane_ram)
  );

  always_ff @(posedge clk_i) begin
    window_q <= window_ram;
    lane_q   <= lane_ram;
  end

  // ERRORS
  logic signed [POLS-1:0][ADAPT_SYMS-1:0][EPS_W-1:0] eps_re_q;
  logic signed [POLS-1:0][ADAPT_SYMS-1:0][EPS_W-1:0] eps_im_q;
  logic [POLS-1:0][ADAPT_SYMS-1:0][LUT_W-1:0] theta_index_q;
  cplx_t [POLS-1:0][ADAPT_SYMS-1:0] err_rotated;
  cplx_t [ST_ERROR:ST_ROTATED+1][POLS-1:0][ADAPT_SYMS-1:0] err_dd_q;
  cplx_t [POLS-1:0][ADAPT_SYMS-1:0] err_dd;
  cplx_t [POLS-1:0][ADAPT_SYMS-1:0] err_ring;
  cplx_t [POLS-1:0][ADAPT_SYMS-1:0] err_q;
  logic error_bpsk;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < POLS; p++) begin
      for (int s = 0; s < ADAPT_SYMS; s++) begin
        eps_re_q[p][s] <= EPS_W'(feed_i.dec[p][s].re) - EPS_W'(feed_i.sym[p][s].re);
        eps_im_q[p][s] <= EPS_W'(feed_i.dec[p][s].im) - EPS_W'(feed_i.sym[p][s].im);
        theta_index_q[p][s] <= feed_i.theta[p][s][PHASE_W-1-:LUT_W];
      end
    end
  end

  for (genvar p = 0; p < POLS; p++) begin : g_pol
    for (genvar s = 0; s < ADAPT_SYMS; s++) begin : g_lane
      pf_rotate #(
          .IN_W   (EPS_W),
          .OUT_W  (ERR_W),
          .FORWARD(1'b1)
      ) u_rotate (
          .clk_i  (clk_i),
          .re_i   (eps_re_q[p][s]),
          .im_i   (eps_im_q[p][s]),
          .index_i(theta_index_q[p][s]),
          .re_o   (err_rotated[p][s].re),
          .im_o   (err_rotated[p][s].im)
      );
    end
  end

  always_ff @(posedge clk_i) begin
    err_dd_q[ST_ROTATED+1] <= err_rotated;
    for (int st = ST_ROTATED + 2; st <= ST_ERROR; st++) begin
      err_dd_q[st] <= err_dd_q[st-1];
    end
  end

  assign err_dd = err_dd_q[ST_ERROR];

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

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < ADAPT_SYMS; s++) begin
      err_q[X][s] <= dd_q[ST_ERROR] ? err_dd[X][s] : err_ring[X][s];
      err_q[Y][s] <= dd_q[ST_ERROR] ? err_dd[Y][s] : '0;
      if (rde_q[ST_ERROR]) begin
        err_q[Y][s] <= err_ring[Y][s];
      end
      if (error_bpsk) begin
        err_q[Y][s] <= '0;
      end
    end
  end

  // GRADIENT PRODUCTS
  product_t [POLS-1:0][POLS-1:0][ADAPT_SYMS-1:0][TAPS-1:0] prod_rr_q;
  product_t [POLS-1:0][POLS-1:0][ADAPT_SYMS-1:0][TAPS-1:0] prod_ii_q;
  product_t [POLS-1:0][POLS-1:0][ADAPT_SYMS-1:0][TAPS-1:0] prod_ir_q;
  product_t [POLS-1:0][POLS-1:0][ADAPT_SYMS-1:0][TAPS-1:0] prod_ri_q;

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int s = 0; s < ADAPT_SYMS; s++) begin
          for (int t = 0; t < TAPS; t++) begin
            prod_rr_q[o][i][s][t] <= err_q[o][s].re * window_q[i][s][t].re;
            prod_ii_q[o][i][s][t] <= err_q[o][s].im * window_q[i][s][t].im;
            prod_ir_q[o][i][s][t] <= err_q[o][s].im * window_q[i][s][t].re;
            prod_ri_q[o][i][s][t] <= err_q[o][s].re * window_q[i][s][t].im;
          end
        end
      end
    end
  end

  // BLOCK CONTRIBUTION
  contrib_t [POLS-1:0][POLS-1:0][TAPS-1:0] contrib_re_q;
  contrib_t [POLS-1:0][POLS-1:0][TAPS-1:0] contrib_im_q;

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          contrib_t sum_re;
          contrib_t sum_im;
          sum_re = '0;
          sum_im = '0;
          for (int s = 0; s < ADAPT_SYMS; s++) begin
            sum_re = sum_re + CONTRIB_W'(prod_rr_q[o][i][s][t]) + CONTRIB_W'(prod_ii_q[o][i][s][t]);
            sum_im = sum_im + CONTRIB_W'(prod_ir_q[o][i][s][t]) - CONTRIB_W'(prod_ri_q[o][i][s][t]);
          end
          contrib_re_q[o][i][t] <= sum_re;
          contrib_im_q[o][i][t] <= sum_im;
        end
      end
    end
  end

  // ACCUMULATE
  // The bank is flops, written in cycle ST_CONTRIB and read one cycle ahead of
  // it. The block one cycle ahead is still being added when the read happens,
  // so its sum is forwarded when it belongs to the same context and did not
  // end a period. That sum closes the loop in one stage. Zero replaces the
  // read for the restart block and after a period end. The bank needs no
  // reset since the restart block of every context substitutes zero.
  grad_part_t [CONTEXTS-1:0] acc_re_q;
  grad_part_t [CONTEXTS-1:0] acc_im_q;
  grad_part_t base_re_q;
  grad_part_t base_im_q;
  logic ahead_same;
  logic [POLS-1:0][POLS-1:0] forward_q;  // one copy per filter, for the fanout
  logic [CONTEXTS-1:0] acc_write_q;
  total_t [POLS-1:0][POLS-1:0][TAPS-1:0] total_re;
  total_t [POLS-1:0][POLS-1:0][TAPS-1:0] total_im;
  logic acc_overflow;
  grad_part_t sum_re_q;
  grad_part_t sum_im_q;

  assign ahead_same = stage_desc[ST_CONTRIB].valid
      && (stage_desc[ST_CONTRIB].ctx == stage_desc[ST_READ].ctx);

  always_ff @(posedge clk_i) begin
    base_re_q <= acc_re_q[stage_desc[ST_READ].ctx];
    base_im_q <= acc_im_q[stage_desc[ST_READ].ctx];
    if (stage_desc[ST_READ].restart || (ahead_same && ends_q[ST_CONTRIB])) begin
      base_re_q <= '0;
      base_im_q <= '0;
    end
    forward_q <= {(POLS * POLS) {ahead_same && !ends_q[ST_CONTRIB] && !stage_desc[ST_READ].restart}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_write_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        acc_write_q[c] <= stage_desc[ST_READ].valid && (stage_desc[ST_READ].ctx == CTX_W'(c));
      end
    end
  end

  always_comb begin
    acc_overflow = 1'b0;
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          total_t base_re;
          total_t base_im;
          base_re = TOTAL_W'(forward_q[o][i] ? sum_re_q[o][i][t] : base_re_q[o][i][t]);
          base_im = TOTAL_W'(forward_q[o][i] ? sum_im_q[o][i][t] : base_im_q[o][i][t]);
          total_re[o][i][t] = base_re + TOTAL_W'(contrib_re_q[o][i][t]);
          total_im[o][i][t] = base_im + TOTAL_W'(contrib_im_q[o][i][t]);
          acc_overflow |= total_re[o][i][t][TOTAL_W-1] != total_re[o][i][t][GRAD_W-1];
          acc_overflow |= total_im[o][i][t][TOTAL_W-1] != total_im[o][i][t][GRAD_W-1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (acc_write_q[c]) begin
        for (int o = 0; o < POLS; o++) begin
          for (int i = 0; i < POLS; i++) begin
            for (int t = 0; t < TAPS; t++) begin
              acc_re_q[c][o][i][t] <= ends_q[ST_CONTRIB] ? '0 : GRAD_W'(total_re[o][i][t]);
              acc_im_q[c][o][i][t] <= ends_q[ST_CONTRIB] ? '0 : GRAD_W'(total_im[o][i][t]);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          sum_re_q[o][i][t] <= GRAD_W'(total_re[o][i][t]);
          sum_im_q[o][i][t] <= GRAD_W'(total_im[o][i][t]);
        end
      end
    end
  end

  // STEP SIZE SHIFT
  logic [MU_W-1:0] mu;
  grad_part_t shift_re_q;
  grad_part_t shift_im_q;
  logic [POLS-1:0][POLS-1:0][TAPS-1:0] half_re_q;  // rounding bit below the shift
  logic [POLS-1:0][POLS-1:0][TAPS-1:0] half_im_q;

  // The radius-directed error has the CMA error's scale, so it takes the CMA step.
  assign mu = dd_q[ST_SUM] ? stage_desc[ST_SUM].cfg.mu_dd : stage_desc[ST_SUM].cfg.mu_cma;

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          shift_re_q[o][i][t] <= shift_down(sum_re_q[o][i][t], mu);
          shift_im_q[o][i][t] <= shift_down(sum_im_q[o][i][t], mu);
          half_re_q[o][i][t]  <= half_bit(sum_re_q[o][i][t], mu);
          half_im_q[o][i][t]  <= half_bit(sum_im_q[o][i][t], mu);
        end
      end
    end
  end

  function automatic grad_t shift_down(input grad_t value, input logic [MU_W-1:0] amount);
    logic signed [WIDE_W-1:0] wide;
    wide = WIDE_W'(value);
    return GRAD_W'(wide >>> amount);
  endfunction

  function automatic logic half_bit(input grad_t value, input logic [MU_W-1:0] amount);
    logic signed [WIDE_W-1:0] wide;
    wide = WIDE_W'(value);
    if (amount == '0) begin
      return 1'b0;
    end
    return wide[amount-1'b1];
  endfunction

  // ROUND AND SATURATE
  tap_store_t delta_q;

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          delta_q[o][i][t].re <= round_sat(shift_re_q[o][i][t], half_re_q[o][i][t]);
          delta_q[o][i][t].im <= round_sat(shift_im_q[o][i][t], half_im_q[o][i][t]);
        end
      end
    end
  end

  function automatic delta_t round_sat(input grad_t value, input logic half);
    logic signed [ROUNDED_W-1:0] rounded;
    rounded = ROUNDED_W'(value) + ROUNDED_W'({1'b0, half});
    if (rounded > $signed(ROUNDED_W'((1 << (DELTA_W - 1)) - 1))) begin
      return {1'b0, {(DELTA_W - 1) {1'b1}}};
    end else if (rounded < -$signed(ROUNDED_W'(1 << (DELTA_W - 1)))) begin
      return {1'b1, {(DELTA_W - 1) {1'b0}}};
    end
    return DELTA_W'(rounded);
  endfunction

  function automatic delta_t negate_sat(input delta_t value);
    if (value == {1'b1, {(DELTA_W - 1) {1'b0}}}) begin
      return {1'b0, {(DELTA_W - 1) {1'b1}}};
    end
    return -value;
  endfunction

  // UPDATE
  // In CMA mode, and for DP-BPSK in every mode, the Y rows are the
  // time-reversed conjugates of the X rows.
  logic update_valid_q;
  logic [CTX_W-1:0] update_ctx_q;
  logic [GEN_W-1:0] update_gen_q;
  logic [SEQ_W-1:0] update_target_q;
  tap_store_t update_delta_q;
  tap_store_t delta_out;

  always_comb begin
    delta_out = delta_q;
    if (cma_q[ST_DELTA] || (stage_desc[ST_DELTA].cfg.format == FMT_BPSK)) begin
      for (int t = 0; t < TAPS; t++) begin
        delta_out[Y][Y][t].re = delta_q[X][X][TAPS-1-t].re;
        delta_out[Y][Y][t].im = negate_sat(delta_q[X][X][TAPS-1-t].im);
        delta_out[Y][X][t].re = negate_sat(delta_q[X][Y][TAPS-1-t].re);
        delta_out[Y][X][t].im = delta_q[X][Y][TAPS-1-t].im;
      end
    end
  end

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
    update_delta_q <= delta_out;
  end

  assign update_o = '{
          valid: update_valid_q,
          ctx: update_ctx_q,
          gen: update_gen_q,
          target: update_target_q,
          delta: update_delta_q
      };

  // CHECKS
  `PF_STATIC_ASSERT(UpdateInTime, UPDATE_AT <= UPDATE_DEADLINE, "update leaves after the deadline")
  `PF_STATIC_ASSERT(DelayFits, WINDOW_DELAY < DELAY_DEPTH && LANE_DELAY < DELAY_DEPTH,
                    "delay lines too short")
  `PF_STATIC_ASSERT(RotateAligned, ST_ROTATED == 1 + ROTATE_LAT && ST_ERROR > ST_ROTATED,
                    "rotator latency changed")
  `PF_STATIC_ASSERT(RingAligned, ST_ERROR == RING_LAT && ST_RADII == 2,
                    "ring error latency changed")
  `PF_STATIC_ASSERT(RingFits, RING_W >= RADIUS_W, "ring radius narrower than the CMA radius")
  `PF_STATIC_ASSERT(LanesFit, ADAPT_STRIDE * ADAPT_SYMS == P, "adapted lanes must divide P")

  `PF_ASSERT_KNOWN(UpdateValidKnown, update_o.valid)
  `PF_ASSERT_KNOWN_IF(UpdateKnown, update_o, update_o.valid)
  `PF_ASSERT_KNOWN_IF(FeedKnown, feed_i, feed_desc_i.valid)
  `PF_ASSERT_KNOWN_IF(WindowKnown, ffe_ext_i, ffe_desc_i.valid)
  `PF_ASSERT_KNOWN_IF(LaneKnown, y_i, y_desc_i.valid)
  `PF_STATIC_ASSERT(ReadAhead, ST_READ + 1 == ST_CONTRIB, "forwarding covers one cycle only")
  `PF_ASSERT(WindowPointer, window_read_ptr_q == write_ptr_q - DELAY_AW'(WINDOW_DELAY))
  `PF_ASSERT(LanePointer, lane_read_ptr_q == write_ptr_q - DELAY_AW'(LANE_DELAY))
  `PF_ASSERT(OneBankWrite, $onehot0(acc_write_q))
  `PF_ASSERT(ForwardCopies, forward_q == '0 || forward_q == '1)
  `PF_ASSERT_NEVER(AccumulatorOverflow, stage_desc[ST_CONTRIB].valid && acc_overflow)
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

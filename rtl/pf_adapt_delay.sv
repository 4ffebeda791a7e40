// Holds the FFE windows and outputs of the adapted symbols until their errors are formed.

`include "pf_assert.svh"

module pf_adapt_delay
  import pf_pkg::*;
#(
    parameter int unsigned WINDOW_DELAY = 33,  // FFE input to window read
    parameter int unsigned LANE_DELAY   = 20,  // FFE output to lane read
    parameter int unsigned RADII_W      = 57   // ring radii of the block
) (
    input logic clk_i,
    input logic rst_ni,
    // FFE input
    input logic window_valid_i,
    input ext_block_t ffe_ext_i,
    // FFE output
    input logic lane_valid_i,
    input sym_block_t y_i,
    input logic [RADII_W-1:0] radii_i,
    // delayed
    input logic window_read_i,
    output csample_t [POLS-1:0][ADAPT_SYMS-1:0][TAPS-1:0] window_o,  // [input][lane][tap]
    output cplx_t [POLS-1:0][ADAPT_SYMS-1:0] lane_o,  // [output][lane]
    output logic [RADII_W-1:0] radii_o  // with lane_o
);

  localparam int unsigned DELAY_DEPTH = 64;
  localparam int unsigned DELAY_AW = $clog2(DELAY_DEPTH);

  typedef csample_t [POLS-1:0][ADAPT_SYMS-1:0][TAPS-1:0] windows_t;
  typedef cplx_t [POLS-1:0][ADAPT_SYMS-1:0] lanes_t;
  typedef logic [RADII_W-1:0] radii_t;

  // The radii ride in the lane line, which reaches the CMA stage with the block.
  typedef struct packed {
    radii_t radii;
    lanes_t lanes;
  } lane_word_t;

  // POINTERS
  // Both delay lines share one write pointer and read at a fixed distance behind it.
  // Each read port counts its own pointer, because an address formed from the
  // write pointer fanned out to every macro tile and missed the clock.
  logic [DELAY_AW-1:0] write_ptr_q;
  logic [DELAY_AW-1:0] window_read_ptr_q;
  logic [DELAY_AW-1:0] lane_read_ptr_q;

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

  // ADAPTED SAMPLES
  windows_t window_in;
  windows_t window_ram;
  lanes_t lane_in;
  lane_word_t lane_ram;
  lane_word_t lane_q;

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

  // DELAY LINES
  pf_ram_1r1w #(
      .WIDTH($bits(windows_t)),
      .DEPTH(DELAY_DEPTH)
  ) u_window_ram (
      .clk_i  (clk_i),
      .we_i   (window_valid_i),
      .waddr_i(write_ptr_q),
      .wdata_i(window_in),
      .re_i   (window_read_i),
      .raddr_i(window_read_ptr_q),
      .rdata_o(window_ram)
  );

  pf_ram_1r1w #(
      .WIDTH($bits(lane_word_t)),
      .DEPTH(DELAY_DEPTH)
  ) u_lane_ram (
      .clk_i  (clk_i),
      .we_i   (lane_valid_i),
      .waddr_i(write_ptr_q),
      .wdata_i({radii_i, lane_in}),
      .re_i   (1'b1),
      .raddr_i(lane_read_ptr_q),
      .rdata_o(lane_ram)
  );

  // The windows leave straight from the RAM's read register and are registered
  // again in each filter's gradient, so every module starts at a register.
  always_ff @(posedge clk_i) begin
    lane_q <= lane_ram;
  end

  assign window_o = window_ram;
  assign lane_o   = lane_q.lanes;
  assign radii_o  = lane_q.radii;

  // CHECKS
  `PF_STATIC_ASSERT(DelayFits, WINDOW_DELAY < DELAY_DEPTH && LANE_DELAY < DELAY_DEPTH,
                    "delay lines too short")
  `PF_STATIC_ASSERT(LanesFit, ADAPT_STRIDE * ADAPT_SYMS == P, "adapted lanes must divide P")

  `PF_ASSERT_KNOWN_IF(WindowKnown, ffe_ext_i, window_valid_i)
  `PF_ASSERT_KNOWN_IF(LaneKnown, {radii_i, y_i}, lane_valid_i)
  `PF_ASSERT(WindowPointer, window_read_ptr_q == write_ptr_q - DELAY_AW'(WINDOW_DELAY))
  `PF_ASSERT(LanePointer, lane_read_ptr_q == write_ptr_q - DELAY_AW'(LANE_DELAY))

endmodule

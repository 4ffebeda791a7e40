module pf_tb_port_checks #(
    parameter int unsigned CONTEXTS = 8,
    parameter int unsigned CTX_W = 3,
    parameter int unsigned OUT_W = 1280,
    parameter int unsigned TUSER_W = 35,
    parameter int unsigned RELEASE_CYCLES = 8  // synchronizer depth allowance
) (
    input logic clk_i,
    input logic rst_ni,
    input logic s_axis_tready_o,
    input logic m_axis_tvalid_o,
    input logic [OUT_W-1:0] m_axis_tdata_o,
    input logic [CTX_W-1:0] m_axis_tdest_o,
    input logic [TUSER_W-1:0] m_axis_tuser_o,
    input logic [31:0] prdata_o,
    input logic pready_o,
    input logic pslverr_o,
    input logic irq_o
);

  // RESET HISTORY
  int unsigned low_cycles = 0;
  int unsigned high_cycles = 0;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_cycles <= 0;
      if (low_cycles < 1000) low_cycles <= low_cycles + 1;
    end else begin
      low_cycles <= 0;
      if (high_cycles < 1000) high_cycles <= high_cycles + 1;
    end
  end

  // The first edge after rst_ni falls may still see the old outputs, so the check starts two cycles in.
  in_reset_quiet : assert property (@(posedge clk_i) (!rst_ni && low_cycles >= 2)
      |-> (!s_axis_tready_o && !m_axis_tvalid_o && !pready_o && !irq_o))
    else $error("pf_tb: outputs active while rst_ni is low");

  tready_high : assert property (@(posedge clk_i) (rst_ni && high_cycles >= RELEASE_CYCLES)
      |-> s_axis_tready_o)
    else $error("pf_tb: s_axis_tready_o low out of reset");

  // A reset pulse between two edges is seen through high_cycles, which it clears asynchronously
  tready_stays : assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(s_axis_tready_o) && high_cycles >= 1 |-> s_axis_tready_o)
    else $error("pf_tb: s_axis_tready_o fell out of reset");

  pready_with_tready : assert property (@(posedge clk_i) disable iff (!rst_ni)
      pready_o == s_axis_tready_o)
    else $error("pf_tb: pready_o and s_axis_tready_o differ out of reset");

  // NO X OUT OF RESET
  outputs_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_tready_o |-> !$isunknown({m_axis_tvalid_o, pready_o, pslverr_o, prdata_o, irq_o}))
    else $error("pf_tb: X on a control output out of reset");

  // There is no AXI4-Stream hold check on the egress beat. A beat that does
  // not transfer may be replaced by another context's, or TVALID may fall,
  // when the ready bit of its TDEST falls after the beat was selected.
  beat_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o |-> !$isunknown({m_axis_tdata_o, m_axis_tdest_o, m_axis_tuser_o}))
    else $error("pf_tb: X on an egress beat");

  // NO PATH FROM AN INPUT TO AN OUTPUT
  // The testbench changes inputs only between clock edges, so an output that changes there follows
  // an input combinationally.
  realtime last_edge = 0;
  always @(posedge clk_i) last_edge = $realtime;

  always @(m_axis_tvalid_o, m_axis_tdata_o, m_axis_tdest_o, m_axis_tuser_o) begin
    if (rst_ni && high_cycles >= 1 && $realtime != last_edge)
      $error("pf_tb: an egress output changed between clock edges at %0t", $realtime);
  end

  always @(prdata_o, pready_o, pslverr_o, irq_o) begin
    if (rst_ni && high_cycles >= 1 && $realtime != last_edge)
      $error("pf_tb: an APB output or irq_o changed between clock edges at %0t", $realtime);
  end

endmodule

// Reset from an unknown start: every control output is known once reset is applied.
module pf_reset_tb;
  import pf_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned SETTLE_CYCLES = 4;  // reset synchronizer depth and margin
  localparam int unsigned RUN_CYCLES = 64;

  // DUT PORTS
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;  // falls after time 0, so the asynchronous reset sees an edge
  logic s_axis_tvalid_i = 1'b0;
  logic s_axis_tready_o;
  logic [IN_DATA_W-1:0] s_axis_tdata_i = '0;
  logic [CTX_W-1:0] s_axis_tdest_i = '0;
  logic m_axis_tvalid_o;
  logic [CONTEXTS-1:0] m_axis_tready_i = '1;
  logic [OUT_DATA_W-1:0] m_axis_tdata_o;
  logic [CTX_W-1:0] m_axis_tdest_o;
  logic [TUSER_W-1:0] m_axis_tuser_o;
  logic psel_i = 1'b0;
  logic penable_i = 1'b0;
  logic pwrite_i = 1'b0;
  logic [APB_ADDR_W-1:0] paddr_i = '0;
  logic [APB_DATA_W-1:0] pwdata_i = '0;
  logic [3:0] pstrb_i = '0;
  logic [2:0] pprot_i = '0;
  logic [APB_DATA_W-1:0] prdata_o;
  logic pready_o;
  logic pslverr_o;
  logic irq_o;

  pf_engine dut (.*);

  always #5 clk_i = ~clk_i;

  // CONTROL OUTPUTS
  int unsigned checked = 0;
  int unsigned unknown = 0;

  task automatic check_outputs(string phase, int unsigned cycle);
    checked++;
    if ($isunknown(
            {s_axis_tready_o, m_axis_tvalid_o, m_axis_tdest_o, pready_o, pslverr_o, irq_o}
        )) begin
      unknown++;
      $error("pf_reset_tb: %s cycle %0d: tready %b tvalid %b tdest %b pready %b pslverr %b irq %b",
             phase, cycle, s_axis_tready_o, m_axis_tvalid_o, m_axis_tdest_o, pready_o, pslverr_o,
             irq_o);
    end
  endtask

  // SEQUENCE
  initial begin
    #2 rst_ni = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk_i);
    #1 check_outputs("in reset", RESET_CYCLES);
    rst_ni = 1'b1;
    repeat (SETTLE_CYCLES) @(posedge clk_i);
    for (int unsigned cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(posedge clk_i);
      #1 check_outputs("after reset", cycle);
    end
    if (unknown != 0)
      $fatal(1, "FAIL: %0d of %0d checks saw an unknown control output", unknown, checked);
    $display("PASS: control outputs known in %0d checks", checked);
    $finish;
  end
endmodule

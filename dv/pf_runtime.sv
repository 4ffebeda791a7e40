// Smallest timed model, built only to compile the simulator runtime once.
module pf_runtime;
  logic clk_q = 1'b0;

  always #5 clk_q = ~clk_q;

  initial #20 $finish;
endmodule

// Simulation model of the ASAP7 1R1W macro fakeregfile_32x46.

`ifdef PF_ASAP7_MACROS
`ifndef SYNTHESIS

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  pf_asap7_regfile #(
      .WORDS(32),
      .WIDTH(46)
  ) u_body (
      .*
  );

endmodule

`endif  // SYNTHESIS
`endif  // PF_ASAP7_MACROS

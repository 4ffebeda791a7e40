// Simulation model of the ASAP7 1R1W macro fakeregfile_128x64.

`ifdef PF_ASAP7_MACROS
`ifndef SYNTHESIS

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  pf_asap7_regfile #(
      .WORDS(128),
      .WIDTH(64)
  ) u_body (
      .*
  );

endmodule

`endif  // SYNTHESIS
`endif  // PF_ASAP7_MACROS

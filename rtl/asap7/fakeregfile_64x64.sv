// Simulation model of the ASAP7 1R1W macro fakeregfile_64x64.

`ifdef PF_ASAP7_MACROS
`ifndef SYNTHESIS

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  // Hazard rule: a read in the same cycle as a write to the same address returns the OLD data.
  // The contents have no reset.
  logic [63:0] mem[64];

  // WRITE
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ
  // Read data holds while ren_in is low.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

`endif  // SYNTHESIS
`endif  // PF_ASAP7_MACROS

// Simulation body shared by the ASAP7 1R1W macro models.

`ifdef PF_ASAP7_MACROS
`ifndef SYNTHESIS

module pf_asap7_regfile #(
    parameter int unsigned WORDS = 32,
    parameter int unsigned WIDTH = 46,
    // Derived; do not override.
    parameter int unsigned AW = $clog2(WORDS)
) (
    input  logic             rclk,
    input  logic             ren_in,
    input  logic [   AW-1:0] raddr_in,
    output logic [WIDTH-1:0] rdata_out,
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [   AW-1:0] waddr_in,
    input  logic [WIDTH-1:0] wdata_in,
    input  logic [WIDTH-1:0] wmask_in
);

  // Hazard rule: a read in the same cycle as a write to the same address returns the OLD data.
  // The contents have no reset.
  logic [WIDTH-1:0] mem[WORDS];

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

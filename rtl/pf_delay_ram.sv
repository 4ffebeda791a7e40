// Fixed delay line in a RAM, for data that waits while an estimate is formed.
module pf_delay_ram #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LAG   = 16   // write to read, the registered read adds one cycle
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  `include "pf_assert.svh"

  localparam int unsigned PTR_W = $clog2(LAG);

  `PF_STATIC_ASSERT(LagFits, LAG >= 2, "delay line too short for its RAM")

  // The read trails the write by LAG addresses. When LAG fills the RAM, the
  // two meet and the read returns the old data, which is the one wanted.
  logic [PTR_W-1:0] ptr_q;
  logic [PTR_W-1:0] read_ptr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else begin
      ptr_q <= ptr_q + 1'b1;
    end
  end

  assign read_ptr = ptr_q - PTR_W'(LAG);

  pf_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(2 ** PTR_W)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(ptr_q),
      .wdata_i(data_i),
      .re_i   (1'b1),
      .raddr_i(read_ptr),
      .rdata_o(data_o)
  );

  `PF_ASSERT_KNOWN(PointerKnown, ptr_q)

endmodule

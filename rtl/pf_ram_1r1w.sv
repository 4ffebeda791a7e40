// One-read one-write RAM with registered read data.

`include "pf_assert.svh"

module pf_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    // Derived; do not override.
    parameter int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    // write port
    input  logic             we_i,
    input  logic [   AW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    // read port
    input  logic             re_i,
    input  logic [   AW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  // Hazard rule: a read in the same cycle as a write to the same address returns the OLD data.
  // The contents have no reset, and rdata_o is unknown until the first read.

`ifdef PF_ASAP7_MACROS
  localparam bit UseMacro = (WIDTH * DEPTH > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  // MACRO TILES
  // Synthesis refuses flop arrays above 4,096 bits, so these go to 1R1W macro tiles.
  if (UseMacro) begin : g_macro
    localparam int unsigned MacroDepth = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
    localparam int unsigned MacroAw = $clog2(MacroDepth);
    localparam int unsigned ColTiles = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowTiles = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowAw = (RowTiles > 1) ? $clog2(RowTiles) : 1;
    localparam int unsigned PadWidth = ColTiles * MacroWidth;

    logic [RowAw-1:0] wrow;
    logic [RowAw-1:0] rrow;
    logic [RowAw-1:0] rrow_q;
    logic [MacroAw-1:0] waddr_m;
    logic [MacroAw-1:0] raddr_m;
    logic [PadWidth-1:0] wdata_pad;
    logic [PadWidth-1:0] rdata_row[RowTiles];
    logic [PadWidth-1:0] rdata_sel;

    assign wrow      = RowAw'({{MacroAw{1'b0}}, waddr_i} >> MacroAw);
    assign rrow      = RowAw'({{MacroAw{1'b0}}, raddr_i} >> MacroAw);
    assign waddr_m   = MacroAw'(waddr_i);
    assign raddr_m   = MacroAw'(raddr_i);
    assign wdata_pad = PadWidth'(wdata_i);

    // Row of the last read
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= rrow;
      end
    end

    for (genvar r = 0; r < RowTiles; r++) begin : g_row
      logic we_row;
      logic re_row;
      assign we_row = we_i && (wrow == RowAw'(r));
      assign re_row = re_i && (rrow == RowAw'(r));

      for (genvar c = 0; c < ColTiles; c++) begin : g_col
        logic [MacroWidth-1:0] wdata_t;
        logic [MacroWidth-1:0] rdata_t;
        assign wdata_t = wdata_pad[c*MacroWidth+:MacroWidth];
        assign rdata_row[r][c*MacroWidth+:MacroWidth] = rdata_t;

        if (MacroDepth == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (re_row),
              .raddr_in (raddr_m),
              .rdata_out(rdata_t),
              .wclk     (clk_i),
              .wen_in   (we_row),
              .waddr_in (waddr_m),
              .wdata_in (wdata_t),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (MacroDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (re_row),
              .raddr_in (raddr_m),
              .rdata_out(rdata_t),
              .wclk     (clk_i),
              .wen_in   (we_row),
              .waddr_in (waddr_m),
              .wdata_in (wdata_t),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (re_row),
              .raddr_in (raddr_m),
              .rdata_out(rdata_t),
              .wclk     (clk_i),
              .wen_in   (we_row),
              .waddr_in (waddr_m),
              .wdata_in (wdata_t),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end
      end
    end

    assign rdata_sel = rdata_row[rrow_q];
    assign rdata_o   = rdata_sel[WIDTH-1:0];

    // Padding of the last column
    if (PadWidth > WIDTH) begin : g_unused
      logic unused_pad;
      assign unused_pad = ^rdata_sel[PadWidth-1:WIDTH];
    end
  end else begin : g_flops
    // FLOPS
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `PF_STATIC_ASSERT(g_width_ok, WIDTH >= 1, "pf_ram_1r1w: WIDTH must be at least 1")
  `PF_STATIC_ASSERT(g_depth_ok, DEPTH >= 2, "pf_ram_1r1w: DEPTH must be at least 2")
  `PF_STATIC_ASSERT(g_aw_ok, AW == $clog2(DEPTH), "pf_ram_1r1w: AW is derived, do not set it")

  // CHECKS
  // There is no reset here, so the checks run from time 0.
  `PF_ASSERT_KNOWN_IF_AT(waddr_known_a, waddr_i, we_i, clk_i, 1'b0)
  `PF_ASSERT_KNOWN_IF_AT(raddr_known_a, raddr_i, re_i, clk_i, 1'b0)
  `PF_ASSERT_AT(waddr_range_a, we_i |-> (32'(waddr_i) < DEPTH), clk_i, 1'b0)
  `PF_ASSERT_AT(raddr_range_a, re_i |-> (32'(raddr_i) < DEPTH), clk_i, 1'b0)

endmodule

// Ingress stream slave with a four-block FIFO per context in one shared RAM.

`include "pf_assert.svh"

module pf_ingress
  import pf_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // stream slave
    input  logic                                s_axis_tvalid_i,
    output logic                                s_axis_tready_o,
    input  in_block_t                           s_axis_tdata_i,
    input  logic      [   CTX_W-1:0]            s_axis_tdest_i,
    // scheduler
    input  logic      [CONTEXTS-1:0]            accept_i,
    input  logic      [CONTEXTS-1:0]            flush_i,
    output logic      [CONTEXTS-1:0][      2:0] level_o,
    output logic      [CONTEXTS-1:0][SEQ_W-1:0] head_seq_o,
    input  logic                                pop_i,
    input  logic      [   CTX_W-1:0]            pop_ctx_i,
    output in_block_t                           pop_data_o,
    // events
    output logic      [CONTEXTS-1:0][      2:0] drop_count_o,
    output logic                                bad_tdest_o
);

  localparam int unsigned PTR_W = $clog2(INGRESS_DEPTH);
  localparam int unsigned LEVEL_BITS = PTR_W + 1;
  localparam int unsigned ADDR_W = CTX_W + PTR_W;
  localparam int unsigned RAM_DEPTH = CONTEXTS * INGRESS_DEPTH;

  `PF_STATIC_ASSERT(g_depth_pow2, INGRESS_DEPTH == (1 << PTR_W),
                    "INGRESS_DEPTH must be a power of two")
  `PF_STATIC_ASSERT(g_level_fits, LEVEL_BITS == 3, "level ports are 3 bits wide")
  `PF_STATIC_ASSERT(g_addr_fits, ADDR_W == $clog2(RAM_DEPTH), "RAM address is context then pointer")

  logic      [ CONTEXTS-1:0][     PTR_W-1:0] wr_ptr_q;
  logic      [ CONTEXTS-1:0][     PTR_W-1:0] wr_ptr_d;
  logic      [ CONTEXTS-1:0][     PTR_W-1:0] rd_ptr_q;
  logic      [ CONTEXTS-1:0][     PTR_W-1:0] rd_ptr_d;
  logic      [ CONTEXTS-1:0][LEVEL_BITS-1:0] level_q;
  logic      [ CONTEXTS-1:0][LEVEL_BITS-1:0] level_d;
  logic      [ CONTEXTS-1:0][     SEQ_W-1:0] next_seq;  // number of the next accepted beat
  logic      [ CONTEXTS-1:0][     SEQ_W-1:0] head_seq_q;
  logic      [ CONTEXTS-1:0][     SEQ_W-1:0] head_seq_d;
  logic      [ CONTEXTS-1:0][     SEQ_W-1:0] head_next_q;  // head_seq_q + 1
  logic      [ CONTEXTS-1:0][     SEQ_W-1:0] head_next_d;

  logic                                      beat;
  logic                                      tdest_ok;
  logic      [ CONTEXTS-1:0]                 hit;
  logic      [ CONTEXTS-1:0]                 full;
  logic      [ CONTEXTS-1:0]                 write;
  logic      [ CONTEXTS-1:0]                 pop;
  logic      [ CONTEXTS-1:0][           2:0] drop_count;

  logic                                      ram_we;
  logic      [   ADDR_W-1:0]                 ram_waddr;
  logic      [   ADDR_W-1:0]                 ram_raddr;
  logic      [IN_DATA_W-1:0]                 ram_rdata;
  logic                                      pop_q;
  in_block_t                                 pop_data_q;

  // ACCEPT OR DROP
  // Ready is the synchronized reset itself, so the first cycle after release
  // already takes a beat.
  assign s_axis_tready_o = rst_ni;
  assign beat            = s_axis_tvalid_i && s_axis_tready_o;
  assign tdest_ok        = 32'(s_axis_tdest_i) < CONTEXTS;
  assign bad_tdest_o     = beat && !tdest_ok;

  // Fullness is taken after this cycle's pop and flush. A beat for a full FIFO
  // that pops is written to the address read in the same cycle, and the RAM
  // returns the old word to that read.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      hit[c]        = beat && tdest_ok && (s_axis_tdest_i == CTX_W'(c));
      pop[c]        = pop_i && (pop_ctx_i == CTX_W'(c));
      full[c]       = !flush_i[c] && (level_q[c] == LEVEL_BITS'(INGRESS_DEPTH)) && !pop[c];
      write[c]      = hit[c] && accept_i[c] && !full[c];
      drop_count[c] = 3'(hit[c] && !write[c]) + (flush_i[c] ? 3'(level_q[c]) : 3'd0);
    end
  end

  assign drop_count_o = drop_count;

  // POINTERS AND LEVELS
  // A flush drops what was queued at the start of the cycle. A beat written in
  // the same cycle stays, because it lands at the write pointer. A full FIFO
  // that pops and takes a beat in one cycle stays at four blocks. The number
  // of the next beat is the head number plus the level, and the head number
  // is registered with its successor. Every sum starts at registers, and the
  // write and the pop only select. The successor after a pop is formed from
  // the head number, not from the successor, because synthesis turns a
  // select between a register and its increment into an add of the select.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      wr_ptr_d[c] = wr_ptr_q[c] + PTR_W'(write[c]);
      next_seq[c] = head_seq_q[c] + SEQ_W'(level_q[c]);
      if (flush_i[c]) begin
        rd_ptr_d[c]   = wr_ptr_q[c];
        level_d[c]    = LEVEL_BITS'(write[c]);
        head_seq_d[c]  = next_seq[c];
        head_next_d[c] = next_seq[c] + SEQ_W'(1);
      end else begin
        rd_ptr_d[c]   = rd_ptr_q[c] + PTR_W'(pop[c]);
        level_d[c]    = level_q[c] + LEVEL_BITS'(write[c]) - LEVEL_BITS'(pop[c]);
        head_seq_d[c]  = pop[c] ? head_next_q[c] : head_seq_q[c];
        head_next_d[c] = pop[c] ? head_seq_q[c] + SEQ_W'(2) : head_next_q[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      level_q    <= '0;
      head_seq_q <= '0;
      head_next_q <= {CONTEXTS{SEQ_W'(1)}};
    end else begin
      wr_ptr_q   <= wr_ptr_d;
      rd_ptr_q   <= rd_ptr_d;
      level_q    <= level_d;
      head_seq_q <= head_seq_d;
      head_next_q <= head_next_d;
    end
  end

  assign level_o    = level_q;
  assign head_seq_o = head_seq_q;

  // BLOCK RAM
  assign ram_we    = |write;
  assign ram_waddr = {s_axis_tdest_i, wr_ptr_q[s_axis_tdest_i]};
  assign ram_raddr = {pop_ctx_i, rd_ptr_q[pop_ctx_i]};

  pf_ram_1r1w #(
      .WIDTH(IN_DATA_W),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(s_axis_tdata_i),
      .re_i   (pop_i),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q <= 1'b0;
    end else begin
      pop_q <= pop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_q) begin
      pop_data_q <= ram_rdata;
    end
  end

  assign pop_data_o = pop_data_q;

  // CHECKS
  `PF_ASSERT_AT(tready_low_in_reset_a, !rst_ni |-> !s_axis_tready_o, clk_i, 1'b0)
  `PF_ASSERT_NEVER(pop_empty_a, pop_i && (level_q[pop_ctx_i] == '0))
  `PF_ASSERT_NEVER(pop_ctx_range_a, pop_i && (32'(pop_ctx_i) >= CONTEXTS))
  `PF_ASSERT_NEVER(pop_flush_a, pop_i && flush_i[pop_ctx_i])
  `PF_ASSERT_KNOWN(pop_known_a, pop_i)
  `PF_ASSERT_KNOWN(tvalid_known_a, s_axis_tvalid_i)
  `PF_ASSERT_KNOWN_IF(tdest_known_a, s_axis_tdest_i, s_axis_tvalid_i)
  `PF_ASSERT_KNOWN(flush_known_a, flush_i)
  `PF_ASSERT_KNOWN(accept_known_a, accept_i)

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_checks
    `PF_ASSERT_NEVER(level_max_a, level_q[c] > LEVEL_BITS'(INGRESS_DEPTH))
    // A beat that the context accepts is never dropped for fullness in a cycle
    // in which a block leaves its FIFO or the FIFO is flushed.
    `PF_ASSERT_NEVER(pop_full_drop_a, hit[c] && accept_i[c] && pop[c] && !write[c])
    `PF_ASSERT_NEVER(flush_beat_drop_a, hit[c] && accept_i[c] && flush_i[c] && !write[c])
    `PF_ASSERT(level_ptr_a, PTR_W'(wr_ptr_q[c] - rd_ptr_q[c]) == PTR_W'(level_q[c]))
    `PF_ASSERT(head_next_a, head_next_q[c] == head_seq_q[c] + SEQ_W'(1))
  end

endmodule

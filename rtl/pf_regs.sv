// APB register bank with the configuration shadows, status, counters and interrupt.

`include "pf_assert.svh"

module pf_regs
  import pf_pkg::*;
#(
    localparam int unsigned APB_STRB_W = APB_DATA_W / 8,
    localparam int unsigned ROUND_W = 24,
    localparam int unsigned OWNER_W = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // APB
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o,

    // Requests to the scheduler
    output pf_ctx_req_t [CONTEXTS-1:0] req_o,
    input  logic        [CONTEXTS-1:0] commit_ack_i,
    input  logic        [CONTEXTS-1:0] reset_ack_i,

    // Context state
    input pf_cfg_t       [CONTEXTS-1:0] active_cfg_i,
    input pf_ctx_live_t  [CONTEXTS-1:0] live_i,
    input pf_ctx_event_t [CONTEXTS-1:0] event_i,
    input logic                         bad_tdest_i,

    // Calendar
    input logic [ SLOT_W-1:0]              slot_i,
    input logic [ROUND_W-1:0]              round_i,
    input logic [ GROUPS-1:0][OWNER_W-1:0] group_owner_i,
    input logic [ GROUPS-1:0]              group_held_i,
    input logic [ GROUPS-1:0]              group_draining_i
);

  localparam int unsigned STATUS_W = 8;
  localparam int unsigned BLOCKS_W = 32;
  localparam int unsigned DROP_COUNT_W = 3;
  localparam int unsigned WORD_W = 6;  // word index inside a 256-byte window
  localparam int unsigned WINDOW_W = APB_ADDR_W - 7;  // 128-byte windows

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5046_0001;
  localparam logic [WINDOW_W-1:0] FIRST_CTX_WINDOW = WINDOW_W'(2);

  // Global word indices
  localparam logic [WORD_W-1:0] REG_ID = 6'd0;
  localparam logic [WORD_W-1:0] REG_BUILD0 = 6'd1;
  localparam logic [WORD_W-1:0] REG_BUILD1 = 6'd2;
  localparam logic [WORD_W-1:0] REG_LATENCY = 6'd3;
  localparam logic [WORD_W-1:0] REG_ROUND = 6'd4;
  localparam logic [WORD_W-1:0] REG_GROUP_OWNER = 6'd5;
  localparam logic [WORD_W-1:0] REG_GROUP_STATE = 6'd6;
  localparam logic [WORD_W-1:0] REG_GLOBAL_STATUS = 6'd7;
  localparam logic [WORD_W-1:0] REG_GLOBAL_IRQ_MASK = 6'd8;
  localparam logic [WORD_W-1:0] REG_IRQ_PENDING = 6'd9;
  localparam logic [WORD_W-1:0] REG_BAD_TDEST_COUNT = 6'd10;

  // Context word indices
  localparam logic [WORD_W-1:0] REG_CFG3 = 6'd3;
  localparam logic [WORD_W-1:0] REG_CONTROL = 6'd4;
  localparam logic [WORD_W-1:0] REG_STATUS = 6'd5;
  localparam logic [WORD_W-1:0] REG_IRQ_MASK = 6'd6;
  localparam logic [WORD_W-1:0] REG_LIVE = 6'd7;
  localparam logic [WORD_W-1:0] REG_ACT_CFG0 = 6'd8;
  localparam logic [WORD_W-1:0] REG_ACT_CFG3 = 6'd11;
  localparam logic [WORD_W-1:0] REG_CNT_DROP = 6'd12;
  localparam logic [WORD_W-1:0] REG_CNT_BLOCKS = 6'd18;

  typedef enum logic [2:0] {
    CNT_DROP       = 3'd0,
    CNT_UNDERRUN   = 3'd1,
    CNT_OVERFLOW   = 3'd2,
    CNT_SLIP       = 3'd3,
    CNT_LOSS       = 3'd4,
    CNT_RESET_DROP = 3'd5
  } count_e;
  localparam int unsigned COUNTERS = 6;

  // CONFIGURATION WORDS
  // The update delay has no place in the CFG words, LIVE shows it instead.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [APB_DATA_W-1:0] cfg_word(input pf_cfg_t cfg, input logic [1:0] index);
    unique case (index)
      2'd0:
      return {
        cfg.llr_scale, 3'd0, cfg.llr_width4, 3'd0, cfg.pilot_period, cfg.groups, 2'd0, cfg.format
      };
      2'd1:
      return {
        3'd0,
        cfg.rde,
        cfg.cma_periods,
        cfg.adapt_en,
        cfg.mu_dd,
        cfg.mu_dd_half,
        cfg.mu_cma,
        cfg.mu_cma_half,
        cfg.upd_log2
      };
      2'd2: return {5'd0, cfg.sym_level, cfg.cma_radius};
      default: return {27'd0, cfg.foe_en, cfg.foe_alpha};
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic pf_cfg_t cfg_update(input pf_cfg_t cfg, input logic [1:0] index,
                                         input logic [APB_DATA_W-1:0] word);
    pf_cfg_t result;
    result = cfg;
    unique case (index)
      2'd0: begin
        result.format       = pf_format_e'(word[1:0]);
        result.groups       = word[7:4];
        result.pilot_period = word[16:8];
        result.llr_width4   = word[20];
        result.llr_scale    = word[31:24];
      end
      2'd1: begin
        result.upd_log2    = word[2:0];
        result.mu_cma_half = word[3];
        result.mu_cma      = word[8:4];
        result.mu_dd_half  = word[9];
        result.mu_dd       = word[14:10];
        result.adapt_en    = word[15];
        result.cma_periods = word[27:16];
        result.rde         = word[28];
      end
      2'd2: begin
        result.cma_radius = word[15:0];
        result.sym_level  = word[26:16];
      end
      default: begin
        result.foe_alpha = word[3:0];
        result.foe_en    = word[4];
      end
    endcase
    return result;
  endfunction

  function automatic logic [COUNT_W-1:0] count_next(
      input logic [COUNT_W-1:0] value, input logic clear, input logic [DROP_COUNT_W-1:0] increment);
    logic [COUNT_W:0] sum;
    // The clear picks last, after the adder, because it comes from the APB
    // write of the same cycle. An increment alone never saturates.
    sum = {1'b0, value} + (COUNT_W + 1)'(increment);
    if (clear) begin
      return COUNT_W'(increment);
    end
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // ADDRESS DECODE
  // The decode is registered in the setup phase, so the access phase only
  // muxes stored values.
  logic                  setup;
  logic                  access;
  logic                  wait_state;
  logic                  decode;
  logic                  write;
  logic [  WINDOW_W-1:0] window;
  logic [  WINDOW_W-1:0] ctx_window;
  logic                  global_hit;
  logic                  ctx_hit;
  logic [    WORD_W-1:0] word_d;
  logic [     CTX_W-1:0] ctx_d;
  logic                  global_sel_q;
  logic [  CONTEXTS-1:0] ctx_sel_d;
  logic [  CONTEXTS-1:0] ctx_sel_q;
  logic [    WORD_W-1:0] word_q;
  logic                  error_q;
  logic                  read_q;
  logic [APB_DATA_W-1:0] write_mask;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign wait_state = access && !pready_o;
  assign decode = setup || wait_state;
  assign write = access && pwrite_i;

  assign window = paddr_i[APB_ADDR_W-1:7];
  assign ctx_window = window - FIRST_CTX_WINDOW;
  assign global_hit = (paddr_i[APB_ADDR_W-1:8] == '0) && (paddr_i[7:2] <= REG_BAD_TDEST_COUNT);
  assign ctx_hit    = (window >= FIRST_CTX_WINDOW) && (32'(ctx_window) < CONTEXTS)
      && (paddr_i[6:2] <= REG_CNT_BLOCKS[4:0]);
  assign ctx_d = CTX_W'(ctx_window);
  assign word_d = global_hit ? paddr_i[7:2] : {1'b0, paddr_i[6:2]};

  always_comb begin
    ctx_sel_d = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_sel_d[c] = ctx_hit && (ctx_d == CTX_W'(c));
    end
  end

  // These flops have no reset and take the setup phase even while the bank is
  // in reset, so a transfer whose setup phase is the last cycle of reset
  // completes in the first cycle after it. PREADY is low only in reset. An
  // access phase that waits for it reloads them from the address and direction
  // that the master holds, so it completes after the reset with the registers
  // as they stand then.
  always_ff @(posedge clk_i) begin
    if (decode) begin
      global_sel_q <= global_hit;
      ctx_sel_q    <= ctx_sel_d;
      word_q       <= word_d;
    end
  end

  // The output flags load every cycle, so one idle or setup cycle in reset
  // makes them known, and so does a waiting access phase, whose inputs are
  // the held ones. They are high only in the access phase, which keeps every
  // input port off the paths to PRDATA and PSLVERR.
  always_ff @(posedge clk_i) begin
    error_q <= decode && !global_hit && !ctx_hit;
    read_q  <= decode && !pwrite_i;
  end

  for (genvar b = 0; b < APB_STRB_W; b++) begin : g_mask
    assign write_mask[8*b+:8] = {8{pstrb_i[b]}};
  end

  // EVENTS
  // Events are registered first because transfer and drop pulses arrive late
  // in the cycle from the stream side.
  pf_ctx_event_t [CONTEXTS-1:0] event_q;
  logic                         bad_tdest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q     <= '0;
      bad_tdest_q <= 1'b0;
    end else begin
      event_q     <= event_i;
      bad_tdest_q <= bad_tdest_i;
    end
  end

  // GLOBAL REGISTERS
  logic               global_status_q;
  logic               global_mask_q;
  logic [COUNT_W-1:0] bad_tdest_count_q;
  logic               global_write;

  assign global_write = write && global_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_status_q   <= 1'b0;
      global_mask_q     <= 1'b0;
      bad_tdest_count_q <= '0;
    end else begin
      if (bad_tdest_q) begin
        global_status_q <= 1'b1;
      end else if (global_write && (word_q == REG_GLOBAL_STATUS) && pstrb_i[0] && pwdata_i[0]) begin
        global_status_q <= 1'b0;
      end

      if (global_write && (word_q == REG_GLOBAL_IRQ_MASK) && pstrb_i[0]) begin
        global_mask_q <= pwdata_i[0];
      end

      bad_tdest_count_q <= count_next(
          bad_tdest_count_q,
          global_write && (word_q == REG_BAD_TDEST_COUNT),
          DROP_COUNT_W'(bad_tdest_q)
      );
    end
  end

  // CONTEXT REGISTERS
  pf_cfg_t [CONTEXTS-1:0]                              shadow_q;
  logic    [CONTEXTS-1:0]                              commit_q;
  logic    [CONTEXTS-1:0]                              soft_reset_q;
  logic    [CONTEXTS-1:0][  STATUS_W-1:0]              status_q;
  logic    [CONTEXTS-1:0][  STATUS_W-1:0]              irq_mask_q;
  logic    [CONTEXTS-1:0][  COUNTERS-1:0][COUNT_W-1:0] count_q;
  logic    [CONTEXTS-1:0][  BLOCKS_W-1:0]              blocks_q;
  logic    [CONTEXTS-1:0][APB_DATA_W-1:0]              ctx_rdata;
  logic    [CONTEXTS-1:0]                              irq_pending;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    logic                                     ctx_write;
    logic                                     cfg_write;
    pf_cfg_t                                  shadow_d;
    logic    [         1:0]                   cfg_index;
    logic                                     commit_set;
    logic                                     soft_reset_set;
    logic    [STATUS_W-1:0]                   status_set;
    logic    [STATUS_W-1:0]                   status_clear;
    logic    [COUNTERS-1:0][DROP_COUNT_W-1:0] count_increment;

    assign ctx_write = write && ctx_sel_q[c];
    assign cfg_write = ctx_write && (word_q <= REG_CFG3);
    assign cfg_index = word_q[1:0];

    // Shadow configuration
    always_comb begin
      shadow_d = shadow_q[c];
      if (cfg_write) begin
        shadow_d = cfg_update(
          shadow_q[c],
          cfg_index,
          (cfg_word(
            shadow_q[c], cfg_index) & ~write_mask) | (pwdata_i & write_mask)
        );
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_q[c] <= CFG_RESET;
      end else begin
        shadow_q[c] <= shadow_d;
      end
    end

    // Commit and soft reset requests
    // The scheduler samples and acknowledges the requests in the last cycle of
    // slot 23, so the request outputs carry the write of the current access
    // phase, and an acknowledge clears a request written in its own cycle.
    assign commit_set     = ctx_write && (word_q == REG_CONTROL) && pstrb_i[0] && pwdata_i[0];
    assign soft_reset_set = ctx_write && (word_q == REG_CONTROL) && pstrb_i[0] && pwdata_i[1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        commit_q[c]     <= 1'b0;
        soft_reset_q[c] <= 1'b0;
      end else begin
        commit_q[c]     <= (commit_q[c] || commit_set) && !commit_ack_i[c];
        soft_reset_q[c] <= (soft_reset_q[c] || soft_reset_set) && !reset_ack_i[c];
      end
    end

    always_comb begin
      req_o[c]              = '0;
      req_o[c].commit       = commit_q[c] || commit_set;
      req_o[c].soft_reset   = soft_reset_q[c] || soft_reset_set;
      req_o[c].shadow       = shadow_d;
      req_o[c].shadow.delay = '0;
    end

    // Status
    assign status_set = {
      event_q[c].reset_drop != '0,
      event_q[c].slip,
      event_q[c].lock_lost,
      event_q[c].lock_acquired,
      event_q[c].commit_reject,
      event_q[c].egress_overflow,
      event_q[c].underrun,
      event_q[c].ingress_drop != '0
    };
    assign status_clear = (ctx_write && (word_q == REG_STATUS) && pstrb_i[0])
        ? pwdata_i[STATUS_W-1:0] : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_q[c]   <= '0;
        irq_mask_q[c] <= '0;
      end else begin
        status_q[c] <= (status_q[c] & ~status_clear) | status_set;
        if (ctx_write && (word_q == REG_IRQ_MASK) && pstrb_i[0]) begin
          irq_mask_q[c] <= pwdata_i[STATUS_W-1:0];
        end
      end
    end

    assign irq_pending[c] = |(status_q[c] & irq_mask_q[c]);

    // Set bits of the last cycle, for the sticky check
    logic [STATUS_W-1:0] status_set_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_set_q <= '0;
      end else begin
        status_set_q <= status_set;
      end
    end

    // Counters
    assign count_increment[CNT_DROP]       = event_q[c].ingress_drop;
    assign count_increment[CNT_UNDERRUN]   = DROP_COUNT_W'(event_q[c].underrun);
    assign count_increment[CNT_OVERFLOW]   = DROP_COUNT_W'(event_q[c].egress_overflow);
    assign count_increment[CNT_SLIP]       = DROP_COUNT_W'(event_q[c].slip);
    assign count_increment[CNT_LOSS]       = DROP_COUNT_W'(event_q[c].lock_lost);
    assign count_increment[CNT_RESET_DROP] = DROP_COUNT_W'(event_q[c].reset_drop);

    for (genvar n = 0; n < COUNTERS; n++) begin : g_count
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q[c][n] <= '0;
        end else begin
          count_q[c][n] <= count_next(count_q[c][n], ctx_write &&
                                      (word_q == REG_CNT_DROP + WORD_W'(n)), count_increment[n]);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        blocks_q[c] <= '0;
      end else if (ctx_write && (word_q == REG_CNT_BLOCKS)) begin
        blocks_q[c] <= BLOCKS_W'(event_q[c].transfer);
      end else begin
        blocks_q[c] <= blocks_q[c] + BLOCKS_W'(event_q[c].transfer);
      end
    end

    // Read data
    always_comb begin
      ctx_rdata[c] = '0;
      unique case (word_q)
        REG_CONTROL: begin
          ctx_rdata[c][0] = commit_q[c] || live_i[c].commit_pending;
          ctx_rdata[c][1] = soft_reset_q[c] || live_i[c].reset_pending;
        end
        REG_STATUS:     ctx_rdata[c][STATUS_W-1:0] = status_q[c];
        REG_IRQ_MASK:   ctx_rdata[c][STATUS_W-1:0] = irq_mask_q[c];
        REG_LIVE: begin
          ctx_rdata[c][0]     = live_i[c].draining;
          ctx_rdata[c][1]     = live_i[c].locked;
          ctx_rdata[c][2]     = live_i[c].swapped;
          ctx_rdata[c][3]     = live_i[c].dd_mode;
          ctx_rdata[c][15:8]  = live_i[c].epoch;
          ctx_rdata[c][19:16] = live_i[c].gen;
          ctx_rdata[c][30:24] = active_cfg_i[c].delay;
        end
        REG_CNT_BLOCKS: ctx_rdata[c] = blocks_q[c];
        default: begin
          if (word_q <= REG_CFG3) begin
            ctx_rdata[c] = cfg_word(shadow_q[c], word_q[1:0]);
          end else if ((word_q >= REG_ACT_CFG0) && (word_q <= REG_ACT_CFG3)) begin
            ctx_rdata[c] = cfg_word(active_cfg_i[c], word_q[1:0]);
          end
          for (int n = 0; n < COUNTERS; n++) begin
            if (word_q == REG_CNT_DROP + WORD_W'(n)) begin
              ctx_rdata[c][COUNT_W-1:0] = count_q[c][n];
            end
          end
        end
      endcase
    end

    // CHECKS
    `PF_ASSERT(commit_ack_pending_a, commit_ack_i[c] |-> req_o[c].commit)
    `PF_ASSERT(reset_ack_pending_a, reset_ack_i[c] |-> req_o[c].soft_reset)
    `PF_ASSERT(status_sticky_a, (status_q[c] & status_set_q) == status_set_q)
    `PF_ASSERT_KNOWN(event_known_a, event_i[c])
  end

  // READ DATA
  logic [APB_DATA_W-1:0] global_rdata;
  logic [APB_DATA_W-1:0] rdata;

  always_comb begin
    global_rdata = '0;
    unique case (word_q)
      REG_ID: global_rdata = ID_VALUE;
      REG_BUILD0: global_rdata = {8'(PHASES), 8'(TAPS), 8'(CONTEXTS), 8'(P)};
      REG_BUILD1: begin
        global_rdata = {
          8'd0,
          4'(FORMATS_BUILT),
          4'(ADAPT_SYMS),
          4'(UPDATE_PERIODS),
          4'(PENDING),
          4'(INGRESS_DEPTH),
          4'(EGRESS_DEPTH)
        };
      end
      REG_LATENCY: global_rdata = APB_DATA_W'(EGRESS_OWN_DELAY);
      REG_ROUND: global_rdata = {round_i, 3'd0, slot_i};
      REG_GROUP_OWNER: global_rdata = group_owner_i;
      REG_GROUP_STATE: global_rdata = {16'd0, group_draining_i, group_held_i};
      REG_GLOBAL_STATUS: global_rdata[0] = global_status_q;
      REG_GLOBAL_IRQ_MASK: global_rdata[0] = global_mask_q;
      REG_IRQ_PENDING: begin
        global_rdata[CONTEXTS-1:0] = irq_pending;
        global_rdata[31] = global_status_q && global_mask_q;
      end
      REG_BAD_TDEST_COUNT: global_rdata[COUNT_W-1:0] = bad_tdest_count_q;
      default: global_rdata = '0;
    endcase
  end

  always_comb begin
    rdata = global_sel_q ? global_rdata : '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      rdata |= ctx_sel_q[c] ? ctx_rdata[c] : '0;
    end
  end

  // INTERRUPT
  // The interrupt is registered, so irq_o is high in cycle t + 1 exactly when
  // IRQ_PENDING, read in cycle t, is not zero. It is low in reset and in the
  // first cycle after it.
  logic irq_d;
  logic irq_q;

  assign irq_d = (|irq_pending) || (global_status_q && global_mask_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_d;
    end
  end

  // APB OUTPUTS
  // PREADY follows the synchronized reset directly so that the first cycle
  // after its release already completes an access.
  assign pready_o  = rst_ni;
  assign pslverr_o = error_q;
  assign prdata_o  = read_q ? rdata : '0;
  assign irq_o     = irq_q;

  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  // CHECKS
  `PF_STATIC_ASSERT(g_contexts_fit, CONTEXTS <= 16, "IRQ_PENDING holds 16 contexts")
  `PF_STATIC_ASSERT(g_ctx_fit, CTX_W <= OWNER_W, "group owner field is 4 bits")
  `PF_STATIC_ASSERT(g_cfg0_fit, $bits(pf_format_e)
                    == 2 && SHARE_W == 4 && PERIOD_W == 9 && SCALE_W == 8, "CFG0 layout")
  `PF_STATIC_ASSERT(g_cfg1_fit, UPD_LOG2_W == 3 && MU_W == 5 && CMA_PERIODS_W == 12, "CFG1 layout")
  `PF_STATIC_ASSERT(g_cfg2_fit, RADIUS_W == 16 && LEVEL_W == 11, "CFG2 layout")
  `PF_STATIC_ASSERT(g_cfg3_fit, ALPHA_W == 4 && DELAY_W == 7, "CFG3 and LIVE layout")
  `PF_STATIC_ASSERT(g_build1_fit, UPDATE_PERIODS < 16 && PENDING < 16,
                    "BUILD1 M and PENDING fields")
  `PF_STATIC_ASSERT(g_latency_fit, EGRESS_OWN_DELAY < 256, "LATENCY field is 8 bits")

  `PF_ASSERT(apb_setup_first_a, access |-> $past(setup || wait_state))
  `PF_ASSERT(apb_stable_a, access |-> ($stable(paddr_i) && $stable(pwrite_i)))
  // The master holds an access phase that waits, and so do the decode flops.
  `PF_ASSERT(apb_wait_held_a, $past(wait_state) |-> (access && $stable({paddr_i, pwrite_i})))
  `PF_ASSERT(apb_wait_wdata_a, ($past(wait_state) && pwrite_i) |-> $stable({pwdata_i, pstrb_i}))
  `PF_ASSERT(apb_wait_decode_a, $past(wait_state) |-> $stable({global_sel_q, ctx_sel_q, word_q,
                                                               read_q, error_q}))
  `PF_ASSERT_KNOWN(apb_select_known_a, psel_i)
  `PF_ASSERT_KNOWN_IF(apb_control_known_a, {penable_i, pwrite_i, paddr_i}, psel_i)
  `PF_ASSERT_KNOWN_IF(apb_wdata_known_a, {pwdata_i, pstrb_i}, write)
  `PF_ASSERT_NEVER(pslverr_idle_a, pslverr_o && !access)
  `PF_ASSERT_NEVER(prdata_idle_a, (prdata_o != '0) && !(access && !pwrite_i))
  `PF_ASSERT_NEVER(decode_overlap_a, access && global_sel_q && (ctx_sel_q != '0))
  `PF_ASSERT(ctx_sel_onehot_a, access |-> $onehot0(ctx_sel_q))
  `PF_ASSERT_KNOWN(irq_known_a, irq_o)
  `PF_ASSERT(irq_follows_a, irq_o == $past(irq_d))

endmodule

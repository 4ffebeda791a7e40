module pf_tb_cover #(
    parameter int unsigned CONTEXTS = 8,
    parameter int unsigned CTX_W = 3,
    parameter int unsigned MAX_DELAY = 64  // largest update delay of the build, in blocks
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                s_axis_tvalid_i,
    input logic                s_axis_tready_o,
    input logic [   CTX_W-1:0] s_axis_tdest_i,
    input logic                m_axis_tvalid_o,
    input logic [CONTEXTS-1:0] m_axis_tready_i,
    input logic [   CTX_W-1:0] m_axis_tdest_o,
    input logic                psel_i,
    input logic                penable_i,
    input logic                pwrite_i,
    input logic                pready_o,
    input logic                pslverr_o
);

  // PORT HISTORY
  // Ready bits and the beat are taken at the falling edge, before the
  // testbench's probes touch the ready bits.
  logic [CONTEXTS-1:0] ready_last = '0;
  logic                held_last = 1'b0;
  logic                tready_last = 1'b0;
  logic                first_cycle;

  // PORTS
  // Values are passed to sample(), so each bin sees the ports as they were
  // at the falling edge.
  covergroup ports_cg with function sample (
      int bad_tdest, int apb_error, int first_beat, int first_apb
  );
    bad_tdest_cp: coverpoint bad_tdest {bins dropped = {1};}
    apb_error_cp: coverpoint apb_error {bins read = {0}; bins write = {1};}
    first_beat_cp: coverpoint first_beat {bins beat = {1};}
    first_apb_cp: coverpoint first_apb {
      bins setup_read = {0}; bins setup_write = {1}; bins access_write = {3};
    }
  endgroup

  // EGRESS
  // Ready is judged against the bit of the cycle before, which the changed
  // egress rule selects from.
  covergroup egress_cg with function sample (int presented, int valid_fell);
    presented_cp: coverpoint presented {
      bins transfer_steady = {3};
      bins ready_fell_after_selection = {2};
      bins ready_rose_after_selection = {1};
      bins held = {0};
    }
    valid_fell_cp: coverpoint valid_fell {bins seen = {1};}
  endgroup

  ports_cg  ports_cg_inst = new();
  egress_cg egress_cg_inst = new();

  always @(negedge clk_i) begin
    logic [CONTEXTS-1:0] ready;
    int bad_tdest;
    int apb_error;
    int first_apb;
    int presented;
    ready = m_axis_tready_i;
    bad_tdest = int'(s_axis_tvalid_i && s_axis_tready_o && (32'(s_axis_tdest_i) >= CONTEXTS));
    apb_error = (psel_i && penable_i && pready_o && pslverr_o) ? int'(pwrite_i) : -1;
    first_cycle = rst_ni && s_axis_tready_o && !tready_last;
    first_apb = (first_cycle && psel_i) ? 2 * int'(penable_i) + int'(pwrite_i) : -1;
    presented = m_axis_tvalid_o ? 2 * int'(ready_last[m_axis_tdest_o]) + int'(ready[m_axis_tdest_o]) : -1;
    if (rst_ni) begin
      ports_cg_inst.sample(bad_tdest, apb_error, int'(first_cycle && s_axis_tvalid_i), first_apb);
      egress_cg_inst.sample(presented, int'(held_last && !m_axis_tvalid_o));
    end
    held_last   = m_axis_tvalid_o && !ready[m_axis_tdest_o];
    ready_last  = ready;
    tready_last = rst_ni && s_axis_tready_o;
  end

  // SETTINGS
  covergroup setting_cg with function sample (int format, int groups, int period, int width4);
    format_cp: coverpoint format {bins format[] = {[0 : 3]};}
    share_cp: coverpoint groups {bins slots_4 = {1}; bins slots_16 = {4}; bins slots_32 = {8};}
    period_cp: coverpoint period {bins off = {0}; bins p40 = {40}; bins p256 = {256};}
    width_cp: coverpoint width4 {bins bits_5 = {0}; bins bits_4 = {1};}
    setting_x: cross format_cp, share_cp, period_cp, width_cp;
  endgroup

  // Steps corrected per format, on a data symbol or on a pilot
  covergroup slip_cg with function sample (int format, int on_pilot);
    format_cp: coverpoint format {bins format[] = {[0 : 3]};}
    where_cp: coverpoint on_pilot {bins data = {0}; bins pilot = {1};}
    slip_x: cross format_cp, where_cp;
  endgroup

  // Block issued back to back at each distance behind a period end whose
  // record is still pending
  covergroup gap_cg with function sample (int gap);
    gap_cp: coverpoint gap {bins gap[] = {[1 : MAX_DELAY]};}
  endgroup

  // Format or share commit requested in mid pilot frame, per pair of formats
  covergroup commit_cg with function sample (int from, int to);
    from_cp: coverpoint from {bins format[] = {[0 : 3]};}
    to_cp: coverpoint to {bins format[] = {[0 : 3]};}
    pair_x: cross from_cp, to_cp;
  endgroup

  // Ready period of a 4-slot context beside a 28-slot one
  covergroup small_large_cg with function sample (int period);
    period_cp: coverpoint period {bins period[] = {[1 : 8]};}
  endgroup

  covergroup saturation_cg with function sample (int format);
    format_cp: coverpoint format {bins format[] = {[0 : 3]};}
  endgroup

  // A generation's first pilot-masked block, by format and share
  covergroup first_masked_cg with function sample (int format, int groups);
    format_cp: coverpoint format {bins format[] = {[0 : 3]};}
    share_cp: coverpoint groups {bins slots_4 = {1}; bins slots_32 = {8}; bins other = {[2 : 7]};}
  endgroup

  localparam int EV_OVERFLOW = 0;
  localparam int EV_DRAIN_QUEUED = 1;
  localparam int EV_GLOBAL_RESET_TRAFFIC = 2;
  localparam int EV_SOFT_RESET_TRAFFIC = 3;
  localparam int EV_SOFT_RESET_PRESENTED = 4;
  localparam int EV_FIRST_BEAT_AFTER_SOFT_RESET = 5;
  localparam int EV_CMA_PERIODS_COMMIT = 6;
  localparam int EV_MODE_COMMIT_MID_PERIOD = 7;
  localparam int EV_ADAPT_AFTER_IDLE_PERIODS = 8;
  localparam int EV_ZERO_DELTA_APPLIED = 9;
  localparam int EV_FREQUENCY_APPLIED = 10;

  covergroup event_cg with function sample (int kind);
    kind_cp: coverpoint kind {
      bins overflow = {EV_OVERFLOW};
      bins drain_queued = {EV_DRAIN_QUEUED};
      bins global_reset_traffic = {EV_GLOBAL_RESET_TRAFFIC};
      bins soft_reset_traffic = {EV_SOFT_RESET_TRAFFIC};
      bins soft_reset_presented = {EV_SOFT_RESET_PRESENTED};
      bins first_beat_after_soft_reset = {EV_FIRST_BEAT_AFTER_SOFT_RESET};
      bins cma_periods_mid_generation = {EV_CMA_PERIODS_COMMIT};
      bins mode_commit_mid_period = {EV_MODE_COMMIT_MID_PERIOD};
      bins adapt_en_after_idle_periods = {EV_ADAPT_AFTER_IDLE_PERIODS};
      bins zero_delta_record_applied = {EV_ZERO_DELTA_APPLIED};
      bins frequency_changed_at_target = {EV_FREQUENCY_APPLIED};
    }
  endgroup

  setting_cg     setting_cg_inst = new();
  slip_cg        slip_cg_inst = new();
  gap_cg         gap_cg_inst = new();
  commit_cg      commit_cg_inst = new();
  small_large_cg small_large_cg_inst = new();
  saturation_cg  saturation_cg_inst = new();
  first_masked_cg first_masked_cg_inst = new();
  event_cg       event_cg_inst = new();

  // The coverage file of a Verilator model holds unset counts for a
  // covergroup that was never sampled, so every group takes one sample that
  // hits no bin.
  initial begin
    setting_cg_inst.sample(-1, -1, -1, -1);
    slip_cg_inst.sample(-1, -1);
    gap_cg_inst.sample(0);
    commit_cg_inst.sample(-1, -1);
    small_large_cg_inst.sample(0);
    saturation_cg_inst.sample(-1);
    first_masked_cg_inst.sample(-1, 0);
    event_cg_inst.sample(-1);
  end

  function automatic void setting(int format, int groups, int period, int width4);
    setting_cg_inst.sample(format, groups, period, width4);
  endfunction

  function automatic void slip(int format, int on_pilot);
    slip_cg_inst.sample(format, on_pilot);
  endfunction

  function automatic void gap(int distance);
    gap_cg_inst.sample(distance);
  endfunction

  function automatic void commit_mid_frame(int from, int to);
    commit_cg_inst.sample(from, to);
  endfunction

  function automatic void small_beside_large(int period);
    small_large_cg_inst.sample(period);
  endfunction

  function automatic void saturation(int format);
    saturation_cg_inst.sample(format);
  endfunction

  function automatic void first_masked(int format, int groups);
    first_masked_cg_inst.sample(format, groups);
  endfunction

  function automatic void event_seen(int kind);
    event_cg_inst.sample(kind);
  endfunction

endmodule

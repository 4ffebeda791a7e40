// Pilot frame hunt and lock with slip and polarization-swap correction.
module pf_pilot
  import pf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pf_desc_t   desc_i,
    input sym_block_t s_i,

    output pf_desc_t desc_o,
    output sym_block_t w_o,
    output logic [P-1:0] pilot_mask_o,
    output logic lock_o,

    output logic frame_valid_o,  // state after the block's last lane, at AT_DEMAP
    output logic [CTX_W-1:0] frame_ctx_o,
    output pf_frame_t frame_o,

    output logic [CONTEXTS-1:0] locked_o,
    output logic [CONTEXTS-1:0] swapped_o,
    output logic [CONTEXTS-1:0] lock_acquired_o,
    output logic [CONTEXTS-1:0] lock_lost_o,
    output logic [CONTEXTS-1:0] slip_o
);

  `include "pf_assert.svh"

  localparam int unsigned HISTORY = PERIOD_MAX;  // hunt table entries, by symbol time
  localparam int unsigned TIME_W = $clog2(HISTORY);
  localparam int unsigned HUNT_W = PERIOD_W + $clog2(LOCK_HITS);
  localparam int unsigned LANE_W = $clog2(P);
  localparam int unsigned ROWS = HISTORY / P;
  localparam int unsigned ROW_W = TIME_W - LANE_W;
  localparam int unsigned BAD_W = $clog2(LOSS_FRAMES);
  localparam int unsigned COPY_LANES = 8;  // lanes behind one register copy
  localparam int unsigned COPIES = P / COPY_LANES;

  `PF_STATIC_ASSERT(PeriodAboveBlock, PERIOD_MIN > P, "a block must hold at most one pilot pair")
  `PF_STATIC_ASSERT(WholeCopies, P % COPY_LANES == 0, "every register copy serves whole lanes")
  `PF_STATIC_ASSERT(HitsPowerOfTwo, LOCK_HITS == 2 ** $clog2(LOCK_HITS),
                    "the hunt length is a shift")

  typedef logic [1:0] quad_t;
  typedef logic [PERIOD_W-1:0] position_t;

  typedef struct packed {
    logic [SCORE_W-1:0] run;  // hits in a row at this time, saturating at LOCK_HITS
    quad_t quad_y;
    quad_t quad_x;
  } hunt_entry_t;

  typedef struct packed {
    position_t count;  // frame position of lane 0
    logic [ROW_W-1:0] write_row;  // table row of lane 0
    logic [ROW_W-1:0] read_row;  // table row one period before lane 0
    position_t last_position;  // frame position of the previous block's last lane
    logic last_near;  // that lane's run one hit short of full
  } frame_state_t;

  typedef struct packed {
    pf_lock_e state;
    logic [HUNT_W-1:0] hunt_left;  // HUNT lanes before a lane may lock
    position_t pilot_pos;
    position_t pilot_next;
    logic swap;
    quad_t [POLS-1:0] rotation;
    logic [POLS-1:0] cand_valid;
    quad_t [POLS-1:0] cand;
    logic [BAD_W-1:0] bad;
    logic first_valid;  // first pilot seen, pair completes in a later block
    quad_t [POLS-1:0] first_quad;
  } lock_state_t;

  localparam lock_state_t LOCK_INIT = '{state: LOCK_HUNT, default: '0};

  function automatic quad_t quadrant(input cplx_t value);
    unique case ({
      value.re[SYM_W-1], value.im[SYM_W-1]
    })
      2'b00:   return 2'd0;
      2'b10:   return 2'd1;
      2'b11:   return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // Half-turn formats see only the sign of the in-phase part, so their
  // sectors, rotations and slips are 0 or 2.
  function automatic quad_t sector(input cplx_t value, input pf_format_e format);
    if (format == FMT_BPSK || format == FMT_8QAM) begin
      return value.re[SYM_W-1] ? 2'd2 : 2'd0;
    end
    return quadrant(value);
  endfunction

  // A score counts hits at one position in consecutive HUNT frames and every
  // position is new in the first frame, so a score reaches LOCK_HITS exactly
  // when the last LOCK_HITS frames all hit and HUNT has run LOCK_HITS frames.
  // The hit runs depend on the input alone and are kept in stage 1; the lock
  // loop only counts the HUNT lanes down.
  function automatic logic [HUNT_W-1:0] hunt_length(input position_t period);
    return HUNT_W'(period) << $clog2(LOCK_HITS);
  endfunction

  // DESCRIPTORS
  pf_desc_t [LAT_PILOT:0] desc_at;

  pf_desc_line #(
      .DEPTH(LAT_PILOT)
  ) u_desc_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .desc_i (desc_i),
      .stage_o(desc_at)
  );

  assign desc_o = desc_at[LAT_PILOT];

  // INPUT REGISTER
  sym_block_t s_in_q;

  always_ff @(posedge clk_i) begin
    s_in_q <= s_i;
  end

  // STAGE 0: LANE WRAP POINTS
  // The wrap point and offset of every lane, the restart row and the context
  // selects of stage 1 are registered from the input descriptor, to keep the
  // period arithmetic and the context decode out of the frame count loop.
  position_t period_0;
  logic [TIME_W-1:0] start_read_0;
  logic [CONTEXTS-1:0] frame_select_q;  // clear on a restart
  logic [ROW_W-1:0] restart_row_q;  // zero without a restart
  logic [LANE_W-1:0] read_offset_q;
  position_t [P:0] wrap_from_q;  // lowest count at which the lane wraps
  position_t [P:0] wrap_offset_q;  // lane minus period

  always_comb begin
    period_0 = desc_at[0].cfg.pilot_period;
    start_read_0 = TIME_W'(HISTORY) - TIME_W'(period_0);
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      frame_select_q[c] <= !desc_at[0].restart && (desc_at[0].ctx == CTX_W'(c));
    end
    restart_row_q <= desc_at[0].restart ? start_read_0[TIME_W-1:LANE_W] : '0;
    read_offset_q <= start_read_0[LANE_W-1:0];
    for (int lane = 0; lane <= P; lane++) begin
      wrap_from_q[lane]   <= (period_0 >= PERIOD_W'(lane)) ? period_0 - PERIOD_W'(lane) : '0;
      wrap_offset_q[lane] <= PERIOD_W'(lane) - period_0;
    end
  end

  // STAGE 1: FRAME POSITIONS AND HIT RUNS
  // The frame counters and the hunt table are read and written in this
  // stage, so blocks of one context may follow back to back.
  frame_state_t [CONTEXTS-1:0] frame_q;
  hunt_entry_t [CONTEXTS-1:0][ROWS-1:0][P-1:0] table_q;

  frame_state_t frame;
  frame_state_t frame_next;
  position_t period_in;
  logic pilots_in;
  hunt_entry_t [ROWS-1:0][P-1:0] rows;  // table of the block's context
  hunt_entry_t [2*P-1:0] window;
  hunt_entry_t [P-1:0] seen;
  hunt_entry_t [P-1:0] written;
  quad_t [P-1:0][POLS-1:0] quad_in;
  logic [P-1:0] run_full;
  logic [P-1:0] run_near;
  logic [P-1:0] before_near;
  position_t [P:0] position_in;

  // Table read selects
  // Each group of COPY_LANES lanes reads the hunt table through its own copy
  // of the context and row selects. The copies are equal registers and need
  // the keep attribute, or synthesis joins them into selects of some 2,000
  // loads. The frame state is written only at the end of the cycle, so a
  // block right behind a valid one of its own context takes the row after
  // that block's.
  logic [ROW_W-1:0] stored_row_0;
  logic follow_0;
  logic [COPIES-1:0][CONTEXTS-1:0] table_select;
  logic [COPIES-1:0][ROWS-1:0] table_row;  // read row, one-hot

  always_comb begin
    stored_row_0 = frame_q[desc_at[0].ctx].read_row;
    follow_0 = desc_at[1].valid && (desc_at[1].ctx == desc_at[0].ctx);
  end

  for (genvar g = 0; g < COPIES; g++) begin : g_table_select
    (* keep *) logic [CONTEXTS-1:0] select_q;
    (* keep *) logic [ROWS-1:0] row_q;

    always_ff @(posedge clk_i) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        select_q[c] <= (desc_at[0].ctx == CTX_W'(c));
      end
      if (desc_at[0].restart) begin
        row_q <= ROWS'(1) << start_read_0[TIME_W-1:LANE_W];
      end else if (follow_0) begin
        row_q <= {row_q[ROWS-2:0], row_q[ROWS-1]};
      end else begin
        row_q <= ROWS'(1) << stored_row_0;
      end
    end

    assign table_select[g] = select_q;
    assign table_row[g] = row_q;
  end

  always_comb begin
    period_in = desc_at[1].cfg.pilot_period;
    pilots_in = (period_in != '0);
    frame = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (frame_select_q[c]) begin
        frame = frame | frame_q[c];
      end
    end
    frame.read_row = frame.read_row | restart_row_q;

    // Lane positions, lane P being lane 0 of the next block
    for (int lane = 0; lane <= P; lane++) begin
      position_in[lane] = (frame.count >= wrap_from_q[lane]) ? frame.count + wrap_offset_q[lane] :
          frame.count + PERIOD_W'(lane);
    end

    // Hit runs, from the entries one period ago
    rows = '0;
    for (int g = 0; g < COPIES; g++) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (table_select[g][c]) begin
          for (int row = 0; row < ROWS; row++) begin
            rows[row][g*COPY_LANES+:COPY_LANES] |= table_q[c][row][g*COPY_LANES+:COPY_LANES];
          end
        end
      end
    end
    window = '0;
    for (int g = 0; g < COPIES; g++) begin
      for (int row = 0; row < ROWS; row++) begin
        if (table_row[g][row]) begin
          window[g*COPY_LANES+:COPY_LANES] |= rows[row][g*COPY_LANES+:COPY_LANES];
          window[P+g*COPY_LANES+:COPY_LANES] |= rows[(row+1)%ROWS][g*COPY_LANES+:COPY_LANES];
        end
      end
    end
    seen = window[read_offset_q+:P];
    for (int lane = 0; lane < P; lane++) begin
      logic hit;
      for (int pol = 0; pol < POLS; pol++) begin
        quad_in[lane][pol] = sector(s_in_q[pol][lane], desc_at[1].cfg.format);
      end
      hit = (seen[lane].quad_x == quad_in[lane][0]) && (seen[lane].quad_y == quad_in[lane][1]);
      written[lane].quad_x = quad_in[lane][0];
      written[lane].quad_y = quad_in[lane][1];
      if (!hit) begin
        written[lane].run = '0;
      end else if (seen[lane].run >= SCORE_W'(LOCK_HITS)) begin
        written[lane].run = SCORE_W'(LOCK_HITS);
      end else begin
        written[lane].run = seen[lane].run + 1'b1;
      end
      run_full[lane] = (written[lane].run == SCORE_W'(LOCK_HITS));
      run_near[lane] = (written[lane].run >= SCORE_W'(LOCK_HITS - 1));
    end
    before_near = {run_near[P-2:0], frame.last_near};

    frame_next.count = position_in[P];
    frame_next.write_row = frame.write_row + 1'b1;
    frame_next.read_row = frame.read_row + 1'b1;
    frame_next.last_position = position_in[P-1];
    frame_next.last_near = run_near[P-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
    end else if (desc_at[1].valid) begin
      frame_q[desc_at[1].ctx] <= frame_next;
    end
  end

  // A run is full only after LOCK_HITS hits in a row, whatever the entry held
  // before, so the update saturates on >= and a restart needs no clear. The
  // table is still reset, because a run counted up from an unknown entry would
  // stay unknown in a four-state simulation and hide the lock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        for (int row = 0; row < ROWS; row++) begin
          table_q[c][row] <= '0;
        end
      end
    end else if (desc_at[1].valid && pilots_in) begin
      table_q[desc_at[1].ctx][frame.write_row] <= written;
    end
  end

  sym_block_t sym_1_q;
  quad_t [P-1:0][POLS-1:0] quad_1_q;
  logic [P-1:0] run_full_1_q;
  logic [P-1:0] before_near_1_q;
  position_t [P:0] position_1_q;
  position_t position_before_1_q;

  always_ff @(posedge clk_i) begin
    sym_1_q <= s_in_q;
    quad_1_q <= quad_in;
    run_full_1_q <= run_full;
    before_near_1_q <= before_near;
    position_1_q <= position_in;
    position_before_1_q <= frame.last_position;
  end

  // STAGE 1: LOCK STATE READ
  // The lock state is read in stage 1 to keep the context select out of the
  // loop. The block in stage 2 writes its state only at the end of the cycle,
  // so a block of the same context right behind it takes that block's new
  // state from a register instead of the read.
  lock_state_t [CONTEXTS-1:0] state_q;
  logic [CONTEXTS-1:0] read_select_q;
  lock_state_t state_read_d;
  lock_state_t state_read_q;
  lock_state_t state_last_q;
  logic forward_d;
  logic forward_q;

  // The context is decoded at the input into a register of its own, apart
  // from the selects of the frame and table reads.
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      read_select_q[c] <= (desc_i.ctx == CTX_W'(c));
    end
  end

  always_comb begin
    state_read_d = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (read_select_q[c]) begin
        state_read_d = state_read_d | state_q[c];
      end
    end
    if (desc_at[1].restart) begin
      state_read_d = LOCK_INIT;
      state_read_d.hunt_left = hunt_length(desc_at[1].cfg.pilot_period);
    end
    forward_d = desc_at[2].valid && !desc_at[1].restart && (desc_at[2].ctx == desc_at[1].ctx);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= forward_d;
    end
  end

  always_ff @(posedge clk_i) begin
    state_read_q <= state_read_d;
  end

  // STAGE 2: LOCK LOOP
  lock_state_t current;
  lock_state_t next;
  position_t period;
  logic pilots_on;
  position_t [COPIES-1:0][1:0] pilot_copy;  // by lane group and source
  position_t [COPIES-1:0][1:0] next_copy;
  logic [COPIES-1:0][HUNT_W-1:0] hunt_copy_read;  // by lane group
  logic [COPIES-1:0][HUNT_W-1:0] hunt_copy_last;
  logic [COPIES-1:0] forward_copy;
  logic [1:0][P-1:0] pilot_match;
  logic [1:0][P-1:0] next_match;
  logic [1:0][P-1:0] hunt_done;
  logic [P-1:0] at_first;
  logic [P-1:0] at_second;
  logic [P-1:0] reached;
  position_t [P-1:0] lane_before;
  logic [P-1:0] after_change;
  logic change;
  logic found;
  logic [LANE_W-1:0] found_lane;
  logic have_first;
  logic have_second;
  logic [LANE_W-1:0] second_lane;
  quad_t [POLS-1:0] first_quad;
  quad_t [POLS-1:0] second_quad;
  quad_t [POLS-1:0] stream_first;
  quad_t [POLS-1:0] stream_second;
  logic [HUNT_W:0] hunt_step;
  logic good;
  logic new_swap;
  quad_t [POLS-1:0] new_rotation;
  logic acquired;
  logic lost;
  logic slipped;

  always_comb begin
    period = desc_at[2].cfg.pilot_period;
    pilots_on = (period != '0);
    current = forward_q ? state_last_q : state_read_q;

    // Pilot lanes and lanes that may lock
    // The lane compares are made against both sources and the results are
    // selected, which keeps the wide fanout of the pilot positions and the
    // hunt count off the forwarding select.
    for (int side = 0; side < 2; side++) begin
      for (int lane = 0; lane < P; lane++) begin
        pilot_match[side][lane] = (position_1_q[lane] == pilot_copy[lane/COPY_LANES][side]);
        next_match[side][lane]  = (position_1_q[lane] == next_copy[lane/COPY_LANES][side]);
      end
    end
    for (int lane = 0; lane < P; lane++) begin
      hunt_done[0][lane] = (hunt_copy_read[lane/COPY_LANES] <= HUNT_W'(lane));
      hunt_done[1][lane] = (hunt_copy_last[lane/COPY_LANES] <= HUNT_W'(lane));
    end
    for (int lane = 0; lane < P; lane++) begin
      at_first[lane] = pilots_on && pilot_match[forward_copy[lane/COPY_LANES]][lane];
      at_second[lane] = pilots_on && next_match[forward_copy[lane/COPY_LANES]][lane];
      reached[lane] = pilots_on && (current.state == LOCK_HUNT) && run_full_1_q[lane]
          && hunt_done[forward_copy[lane/COPY_LANES]][lane];
    end

    lane_before = {position_1_q[P-2:0], position_before_1_q};

    // First lane whose score reaches the lock threshold
    found = 1'b0;
    found_lane = '0;
    for (int lane = P - 1; lane >= 0; lane--) begin
      if (reached[lane]) begin
        found = 1'b1;
        found_lane = LANE_W'(lane);
      end
    end

    // Pilot pair quadrants
    // The lanes of a block hold distinct positions, so at most one lane
    // matches each pilot and the selects are AND-OR rather than priority.
    first_quad  = '0;
    second_lane = '0;
    second_quad = '0;
    for (int lane = 0; lane < P; lane++) begin
      first_quad  = first_quad | (at_first[lane] ? quad_1_q[lane] : '0);
      second_lane = second_lane | (at_second[lane] ? LANE_W'(lane) : '0);
      second_quad = second_quad | (at_second[lane] ? quad_1_q[lane] : '0);
    end
    have_first  = current.first_valid || (at_first != '0);
    have_second = (at_second != '0);
    if (at_first == '0) begin
      first_quad = current.first_quad;
    end
    stream_first = current.swap ? {first_quad[0], first_quad[1]} : first_quad;
    stream_second = current.swap ? {second_quad[0], second_quad[1]} : second_quad;

    // State update
    next = current;
    change = 1'b0;
    acquired = 1'b0;
    lost = 1'b0;
    slipped = 1'b0;
    good = 1'b0;
    new_swap = 1'b0;
    new_rotation = '0;

    unique case (current.state)
      LOCK_HUNT: begin
        if (found) begin
          next.state = LOCK_VERIFY;
          next.pilot_pos = position_1_q[found_lane];
          next.pilot_next = position_1_q[found_lane+1];
          next.first_valid = 1'b0;
          // A hunt that began on the second pilot fills its run one lane
          // after the first pilot's run came one hit short.
          if (before_near_1_q[found_lane]) begin
            next.pilot_pos  = lane_before[found_lane];
            next.pilot_next = position_1_q[found_lane];
          end
        end
      end

      LOCK_VERIFY: begin
        next.first_valid = 1'b0;
        if (have_second && have_first) begin
          change = 1'b1;
          if ((second_quad[0] - first_quad[0]) == 2'd0 && (second_quad[1] - first_quad[1]) == 2'd2)
          begin
            acquired = 1'b1;
            next.state = LOCK_LOCKED;
            next.swap = 1'b0;
            next.rotation = first_quad;
          end else if ((second_quad[0] - first_quad[0]) == 2'd2 &&
                       (second_quad[1] - first_quad[1]) == 2'd0) begin
            acquired = 1'b1;
            next.state = LOCK_LOCKED;
            next.swap = 1'b1;
            next.rotation = {first_quad[0], first_quad[1]};
          end else begin
            next.state = LOCK_HUNT;
          end
        end else if (have_first) begin
          next.first_valid = 1'b1;
          next.first_quad  = first_quad;
        end
      end

      LOCK_LOCKED: begin
        next.first_valid = 1'b0;
        if (have_second && have_first) begin
          good = ((stream_second[0] - stream_first[0]) == 2'd0)
              && ((stream_second[1] - stream_first[1]) == 2'd2);
          if (!good) begin
            if (current.bad == BAD_W'(LOSS_FRAMES - 1)) begin
              change = 1'b1;
              lost = 1'b1;
              next.state = LOCK_HUNT;
            end else begin
              next.bad = current.bad + 1'b1;
            end
          end else begin
            next.bad = '0;
            for (int stream = 0; stream < POLS; stream++) begin
              if (stream_first[stream] == current.rotation[stream]) begin
                next.cand_valid[stream] = 1'b0;
              end else if (current.cand_valid[stream] &&
                           current.cand[stream] == stream_first[stream]) begin
                next.rotation[stream] = stream_first[stream];
                next.cand_valid[stream] = 1'b0;
                slipped = 1'b1;
              end else begin
                next.cand_valid[stream] = 1'b1;
                next.cand[stream] = stream_first[stream];
              end
            end
            change = slipped;
          end
        end else if (have_first) begin
          next.first_valid = 1'b1;
          next.first_quad  = first_quad;
        end
      end

      default: begin
        next.state = LOCK_HUNT;
      end
    endcase

    // Entering HUNT clears the correction and restarts the hunt count
    hunt_step = {1'b0, current.hunt_left} - (HUNT_W + 1)'(P);
    if (next.state == LOCK_HUNT && current.state != LOCK_HUNT) begin
      next.swap = 1'b0;
      next.rotation = '0;
      next.cand_valid = '0;
      next.cand = '0;
      next.bad = '0;
      next.first_valid = 1'b0;
      next.hunt_left = hunt_length(period) - HUNT_W'(P - 1) + HUNT_W'(second_lane);
    end else if (next.state == LOCK_HUNT) begin
      next.hunt_left = hunt_step[HUNT_W] ? '0 : hunt_step[HUNT_W-1:0];
    end

    new_swap = next.swap;
    new_rotation = next.rotation;

    for (int lane = 0; lane < P; lane++) begin
      after_change[lane] = change && (LANE_W'(lane) > second_lane);
    end

    if (!pilots_on) begin
      next = LOCK_INIT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (desc_at[2].valid) begin
      state_q[desc_at[2].ctx] <= next;
    end
  end

  always_ff @(posedge clk_i) begin
    state_last_q <= next;
  end

  // The pilot positions and hunt counts of both sources, and the forwarding
  // select, are copied for each group of lanes, so that no register drives
  // the compares of every lane. As with the table select, the keep attribute
  // holds the equal copies apart.
  for (genvar g = 0; g < COPIES; g++) begin : g_pilot_copy
    (* keep *) position_t [1:0] pilot_q;
    (* keep *) position_t [1:0] next_q;
    (* keep *) logic [HUNT_W-1:0] hunt_read_q;
    (* keep *) logic [HUNT_W-1:0] hunt_last_q;
    (* keep *) logic forward_copy_q;

    always_ff @(posedge clk_i) begin
      pilot_q     <= {next.pilot_pos, state_read_d.pilot_pos};
      next_q      <= {next.pilot_next, state_read_d.pilot_next};
      hunt_read_q <= state_read_d.hunt_left;
      hunt_last_q <= next.hunt_left;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        forward_copy_q <= 1'b0;
      end else begin
        forward_copy_q <= forward_d;
      end
    end

    assign pilot_copy[g]     = pilot_q;
    assign next_copy[g]      = next_q;
    assign hunt_copy_read[g] = hunt_read_q;
    assign hunt_copy_last[g] = hunt_last_q;
    assign forward_copy[g]   = forward_copy_q;
  end

  // Per-lane correction and pilot mask
  sym_block_t sym_2_q;
  logic [P-1:0] lane_swap_2_q;
  quad_t [P-1:0][POLS-1:0] lane_rotation_2_q;
  logic [P-1:0] mask_2_q;
  logic lock_2_q;

  always_ff @(posedge clk_i) begin
    sym_2_q <= sym_1_q;
    for (int lane = 0; lane < P; lane++) begin
      lane_swap_2_q[lane] <= after_change[lane] ? new_swap : current.swap;
      lane_rotation_2_q[lane] <= after_change[lane] ? new_rotation : current.rotation;
      mask_2_q[lane] <= (current.state == LOCK_LOCKED) && (at_first[lane] || at_second[lane]);
    end
    lock_2_q <= (next.state == LOCK_LOCKED);
  end

  // STAGE 3: APPLY
  function automatic sym_t negate(input sym_t value);
    return (value == {1'b1, {(SYM_W - 1) {1'b0}}}) ? {1'b0, {(SYM_W - 1) {1'b1}}} : -value;
  endfunction

  function automatic cplx_t unrotate(input cplx_t value, input quad_t rotation);
    cplx_t result;
    unique case (rotation)
      2'd0: result = value;
      2'd1: begin
        result.re = value.im;
        result.im = negate(value.re);
      end
      2'd2: begin
        result.re = negate(value.re);
        result.im = negate(value.im);
      end
      default: begin
        result.re = negate(value.im);
        result.im = value.re;
      end
    endcase
    return result;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < P; lane++) begin
      for (int stream = 0; stream < POLS; stream++) begin
        w_o[stream][lane] <= unrotate(
            sym_2_q[lane_swap_2_q[lane]?POLS-1-stream : stream][lane],
            lane_rotation_2_q[lane][stream]
        );
      end
    end
    pilot_mask_o <= mask_2_q;
    lock_o <= lock_2_q;
  end

  // END-OF-BLOCK STATE
  // The pilot position is taken from the registered copy of the loop's
  // result, to keep the adaptation's load off the lock loop. It is zero when
  // the state is not LOCKED.
  position_t frame_qp_q;

  always_ff @(posedge clk_i) begin
    frame_qp_q <= (state_last_q.state == LOCK_LOCKED) ? state_last_q.pilot_pos : '0;
  end

  assign frame_valid_o = desc_at[LAT_PILOT].valid;
  assign frame_ctx_o = desc_at[LAT_PILOT].ctx;
  assign frame_o = '{locked: lock_o, qp: frame_qp_q};

  // EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_acquired_o <= '0;
      lock_lost_o <= '0;
      slip_o <= '0;
    end else begin
      lock_acquired_o <= '0;
      lock_lost_o <= '0;
      slip_o <= '0;
      if (desc_at[2].valid) begin
        lock_acquired_o[desc_at[2].ctx] <= acquired;
        lock_lost_o[desc_at[2].ctx] <= lost;
        slip_o[desc_at[2].ctx] <= slipped;
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      locked_o[ctx]  = (state_q[ctx].state == LOCK_LOCKED);
      swapped_o[ctx] = state_q[ctx].swap;
    end
  end

  // ASSERTIONS
  `PF_ASSERT(OnePilotPair, desc_at[2].valid |-> ($countones(at_first) <= 1 && $countones(at_second)
                           <= 1))
  `PF_ASSERT(HuntOnlyWithPilots, (desc_at[2].valid && !pilots_on) |-> (next.state == LOCK_HUNT))
  `PF_ASSERT(ReadRowForwarded, desc_at[1].valid |-> table_row[0] == ROWS'(1) << frame.read_row)
  `PF_ASSERT_KNOWN(StateKnown, state_q)
  `PF_ASSERT(FramePilotZero, (frame_valid_o && !frame_o.locked) |-> frame_o.qp == '0)
  `PF_ASSERT_KNOWN_IF(FrameKnown, frame_o, frame_valid_o)
  `PF_ASSERT_KNOWN_IF(CurrentKnown, current, desc_at[2].valid)

endmodule

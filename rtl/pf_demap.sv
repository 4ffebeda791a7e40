// Max-log soft demapper with per-context scaling, pilot removal and packing.
module pf_demap
  import pf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pf_desc_t desc_i,
    input sym_block_t w_i,
    input logic [P-1:0] pilot_mask_i,
    input logic lock_i,

    output pf_desc_t desc_o,
    output logic [OUT_DATA_W-1:0] llr_o,
    output logic [LLR_COUNT_W-1:0] count_o,
    output logic lock_o
);

  `include "pf_assert.svh"

  localparam int unsigned METRIC_W = SYM_W + 2;
  localparam int unsigned SCALED_W = METRIC_W + SCALE_W + 1;
  localparam int unsigned BITS_MAX = 4;  // bits per symbol per polarization
  localparam int unsigned LANE_FIELDS = POLS * BITS_MAX;
  localparam int unsigned PILOTS_MAX = 2;  // a block spans at most one pilot pair

  typedef logic signed [METRIC_W-1:0] metric_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic [LLR_W-1:0] code_t;
  typedef metric_t [POLS-1:0][BITS_MAX-1:0] lane_metrics_t;
  typedef scaled_t [POLS-1:0][BITS_MAX-1:0] lane_scaled_t;
  typedef code_t [LANE_FIELDS-1:0] lane_codes_t;

  // DESCRIPTORS
  pf_desc_t [LAT_DEMAP:0] desc_at;

  pf_desc_line #(
      .DEPTH(LAT_DEMAP)
  ) u_desc_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .desc_i (desc_i),
      .stage_o(desc_at)
  );

  assign desc_o = desc_at[LAT_DEMAP];

  // STAGE 1: INPUT REGISTER
  sym_block_t w_1_q;
  logic [P-1:0] mask_1_q;
  logic lock_1_q;

  always_ff @(posedge clk_i) begin
    w_1_q <= w_i;
    mask_1_q <= pilot_mask_i;
    lock_1_q <= lock_i;
  end

  // STAGE 2: METRICS
  logic [P-1:0] mask_2_q;
  logic lock_2_q;
  lane_metrics_t [P-1:0] metric_2_q;

  function automatic metric_t inner_metric(input sym_t x, input logic [LEVEL_W-1:0] level);
    metric_t value;
    metric_t twice_level;
    value = METRIC_W'(x);
    twice_level = METRIC_W'({1'b0, level, 1'b0});
    if (value > twice_level) begin
      return (value - METRIC_W'({1'b0, level})) <<< 1;
    end else if (value < -twice_level) begin
      return (value + METRIC_W'({1'b0, level})) <<< 1;
    end
    return value;
  endfunction

  function automatic metric_t outer_metric(input sym_t x, input logic [LEVEL_W-1:0] level);
    metric_t magnitude;
    magnitude = (x < 0) ? -METRIC_W'(x) : METRIC_W'(x);
    return METRIC_W'({1'b0, level, 1'b0}) - magnitude;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < P; lane++) begin
      for (int pol = 0; pol < POLS; pol++) begin
        for (int bit_index = 0; bit_index < BITS_MAX; bit_index++) begin
          metric_2_q[lane][pol][bit_index] <= '0;
        end
        unique case (desc_at[1].cfg.format)
          FMT_BPSK: begin
            metric_2_q[lane][pol][0] <= METRIC_W'(w_1_q[pol][lane].re);
          end
          FMT_QPSK: begin
            metric_2_q[lane][pol][0] <= METRIC_W'(w_1_q[pol][lane].re);
            metric_2_q[lane][pol][1] <= METRIC_W'(w_1_q[pol][lane].im);
          end
          FMT_8QAM: begin
            metric_2_q[lane][pol][0] <= inner_metric(w_1_q[pol][lane].re, desc_at[1].cfg.sym_level);
            metric_2_q[lane][pol][1] <= outer_metric(w_1_q[pol][lane].re, desc_at[1].cfg.sym_level);
            metric_2_q[lane][pol][2] <= METRIC_W'(w_1_q[pol][lane].im);
          end
          default: begin
            metric_2_q[lane][pol][0] <= inner_metric(w_1_q[pol][lane].re, desc_at[1].cfg.sym_level);
            metric_2_q[lane][pol][1] <= outer_metric(w_1_q[pol][lane].re, desc_at[1].cfg.sym_level);
            metric_2_q[lane][pol][2] <= inner_metric(w_1_q[pol][lane].im, desc_at[1].cfg.sym_level);
            metric_2_q[lane][pol][3] <= outer_metric(w_1_q[pol][lane].im, desc_at[1].cfg.sym_level);
          end
        endcase
      end
    end
    mask_2_q <= mask_1_q;
    lock_2_q <= lock_1_q;
  end

  // STAGE 3: SCALING AND COUNT
  function automatic int unsigned format_bits(input pf_format_e format);
    unique case (format)
      FMT_BPSK: return 1;
      FMT_QPSK: return 2;
      FMT_8QAM: return 3;
      default:  return 4;
    endcase
  endfunction

  logic [P-1:0][PILOTS_MAX:0] select_3_q;  // slot takes lane slot + skip
  logic lock_3_q;
  lane_scaled_t [P-1:0] scaled_3_q;
  logic [LLR_COUNT_W-1:0] count_3_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < P; lane++) begin
      for (int pol = 0; pol < POLS; pol++) begin
        for (int bit_index = 0; bit_index < BITS_MAX; bit_index++) begin
          scaled_3_q[lane][pol][bit_index] <= SCALED_W'(metric_2_q[lane][pol][bit_index]) *
              SCALED_W'({1'b0, desc_at[2].cfg.llr_scale});
        end
      end
    end
    lock_3_q <= lock_2_q;
    count_3_q <= LLR_COUNT_W'((int'(P) - $countones(
        mask_2_q
    )) * POLS * format_bits(
        desc_at[2].cfg.format
    ));
  end

  // PILOT COMPACTION SELECT
  // Output slot j takes the j-th data lane, which is lane j, j+1 or j+2
  // because a block holds at most two pilots. The pilot count ahead of each
  // lane is formed a stage early, from mask_2_q, and as a log-depth scan,
  // because a running count across the block does not fit in one cycle.
  localparam int unsigned PILOT_COUNT_W = $clog2(PILOTS_MAX + 1);
  localparam int unsigned SCAN_LEVELS = $clog2(P);

  logic [PILOT_COUNT_W-1:0] pilot_scan[SCAN_LEVELS+1][P];
  logic [PILOT_COUNT_W-1:0] pilots_before[P];
  logic [P-1:0][PILOTS_MAX:0] select_d;

  always_comb begin
    pilot_scan[0][0] = '0;
    for (int lane = 1; lane < P; lane++) begin
      pilot_scan[0][lane] = PILOT_COUNT_W'(mask_2_q[lane-1]);
    end
    for (int level = 0; level < SCAN_LEVELS; level++) begin
      for (int lane = 0; lane < P; lane++) begin
        pilot_scan[level+1][lane] = pilot_scan[level][lane];
        if (lane >= (1 << level)) begin
          pilot_scan[level+1][lane] = pilot_scan[level][lane] + pilot_scan[level][lane-(1<<level)];
        end
      end
    end
    pilots_before = pilot_scan[SCAN_LEVELS];

    select_d = '0;
    for (int slot = 0; slot < P; slot++) begin
      for (int skip = 0; skip <= PILOTS_MAX; skip++) begin
        if (slot + skip < P) begin
          select_d[slot][skip] = !mask_2_q[slot+skip] && (int'(pilots_before[slot+skip]) == skip);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    select_3_q <= select_d;
  end

  // STAGE 4: CODES AND PACKING
  function automatic code_t llr_code(input scaled_t value, input logic width4);
    scaled_t level;
    level = value >>> LLR_SHIFT;
    if (width4) begin
      if (level > 7) return code_t'(7);
      if (level < -8) return code_t'(-8);
    end else begin
      if (level > 15) return code_t'(15);
      if (level < -16) return code_t'(-16);
    end
    return code_t'(level);
  endfunction

  lane_codes_t [P-1:0] lane_codes;
  lane_codes_t [P-1:0] slot_codes;
  logic [P-1:0] slot_valid;
  logic [LLR_FIELDS-1:0][LLR_W-1:0] fields;

  always_comb begin
    for (int lane = 0; lane < P; lane++) begin
      for (int pol = 0; pol < POLS; pol++) begin
        for (int bit_index = 0; bit_index < BITS_MAX; bit_index++) begin
          lane_codes[lane][pol*BITS_MAX+bit_index] =
              llr_code(scaled_3_q[lane][pol][bit_index], desc_at[3].cfg.llr_width4);
        end
      end
    end
  end

  // Slot select
  always_comb begin
    for (int slot = 0; slot < P; slot++) begin
      slot_codes[slot] = '0;
      for (int skip = 0; skip <= PILOTS_MAX; skip++) begin
        if (slot + skip < P && select_3_q[slot][skip]) begin
          slot_codes[slot] = lane_codes[slot+skip];
        end
      end
      slot_valid[slot] = |select_3_q[slot];
    end
  end

  always_comb begin
    fields = '0;
    for (int slot = 0; slot < P; slot++) begin
      for (int pol = 0; pol < POLS; pol++) begin
        for (int bit_index = 0; bit_index < BITS_MAX; bit_index++) begin
          unique case (desc_at[3].cfg.format)
            FMT_BPSK: begin
              if (bit_index < 1 && slot_valid[slot]) begin
                fields[slot*POLS*1+pol*1+bit_index] = slot_codes[slot][pol*BITS_MAX+bit_index];
              end
            end
            FMT_QPSK: begin
              if (bit_index < 2 && slot_valid[slot]) begin
                fields[slot*POLS*2+pol*2+bit_index] = slot_codes[slot][pol*BITS_MAX+bit_index];
              end
            end
            FMT_8QAM: begin
              if (bit_index < 3 && slot_valid[slot]) begin
                fields[slot*POLS*3+pol*3+bit_index] = slot_codes[slot][pol*BITS_MAX+bit_index];
              end
            end
            default: begin
              if (slot_valid[slot]) begin
                fields[slot*POLS*4+pol*4+bit_index] = slot_codes[slot][pol*BITS_MAX+bit_index];
              end
            end
          endcase
        end
      end
    end
  end

  logic [OUT_DATA_W-1:0] llr_4_q;
  logic [LLR_COUNT_W-1:0] count_4_q;
  logic lock_4_q;

  always_ff @(posedge clk_i) begin
    llr_4_q   <= fields;
    count_4_q <= count_3_q;
    lock_4_q  <= lock_3_q;
  end

  // STAGE 5: OUTPUT
  always_ff @(posedge clk_i) begin
    llr_o   <= llr_4_q;
    count_o <= count_4_q;
    lock_o  <= lock_4_q;
  end

  // ASSERTIONS
  `PF_ASSERT(PilotsPerBlock, desc_i.valid |-> ($countones(pilot_mask_i) <= PILOTS_MAX))
  `PF_ASSERT(CountInRange, desc_o.valid |-> (int'(count_o) <= LLR_FIELDS))
  `PF_ASSERT_KNOWN_IF(FormatKnown, desc_i.cfg.format, desc_i.valid)

endmodule

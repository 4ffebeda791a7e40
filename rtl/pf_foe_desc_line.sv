// Frequency estimator's descriptor line, with only the fields it reads as ports.
module pf_foe_desc_line
  import pf_pkg::*;
#(
    parameter int unsigned DEPTH    = LAT_FOE_EST,
    parameter int unsigned V_AT     = 1,
    parameter int unsigned PILOT_AT = 1,
    parameter int unsigned W_AT     = 4,
    parameter int unsigned SHIFT_AT = 8,
    parameter int unsigned AVG_AT   = 9,
    parameter int unsigned MEAN_AT  = 10,
    parameter int unsigned ANGLE_AT = 25
) (
    input logic clk_i,
    input logic rst_ni,
    input pf_desc_t desc_i,
    output logic [LEVEL_W-1:0] v_level_o,
    output pf_format_e v_next_format_o,
    output pf_format_e w_format_o,
    output pf_format_e mask_format_o,
    output logic [PERIOD_W-1:0] pilot_qp_o,
    output logic [PERIOD_W-1:0] pilot_pos_o,
    output logic [PERIOD_W-1:0] pilot_period_o,
    output logic pilot_locked_o,
    output logic shift_restart_o,
    output logic [CTX_W-1:0] shift_ctx_o,
    output logic [ALPHA_W-1:0] shift_alpha_o,
    output logic avg_valid_o,
    output logic [CTX_W-1:0] avg_ctx_o,
    output pf_format_e avg_format_o,
    output logic mean_valid_o,
    output pf_format_e angle_format_o,
    output logic valid_o,
    output logic [CTX_W-1:0] ctx_o
);

  `include "pf_assert.svh"

  `PF_STATIC_ASSERT(
      Order,
      (V_AT >= 1) && (W_AT > V_AT) && (PILOT_AT >= 1) && (PILOT_AT + 2 < SHIFT_AT) && (SHIFT_AT > W_AT + 2) && (AVG_AT > SHIFT_AT) && (MEAN_AT > AVG_AT) && (ANGLE_AT > MEAN_AT) && (DEPTH > ANGLE_AT),
      "descriptor taps out of order or past the line")

  // LINE
  pf_desc_t [DEPTH:0] stage_desc;

  pf_desc_line #(
      .DEPTH(DEPTH)
  ) u_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .desc_i (desc_i),
      .stage_o(stage_desc)
  );

  // FIRST PRODUCTS AND LANES
  assign v_level_o       = stage_desc[V_AT].cfg.sym_level;
  assign v_next_format_o = stage_desc[V_AT+1].cfg.format;
  assign w_format_o      = stage_desc[W_AT].cfg.format;
  assign mask_format_o   = stage_desc[W_AT+1].cfg.format;

  // PILOT LANES
  assign pilot_qp_o      = stage_desc[PILOT_AT].frame.qp;
  assign pilot_pos_o     = stage_desc[PILOT_AT].frame_pos;
  assign pilot_period_o  = stage_desc[PILOT_AT+1].cfg.pilot_period;
  assign pilot_locked_o  = stage_desc[PILOT_AT+2].frame.locked;

  // AVERAGE
  assign shift_restart_o = stage_desc[SHIFT_AT].restart;
  assign shift_ctx_o     = stage_desc[SHIFT_AT].ctx;
  assign shift_alpha_o   = stage_desc[SHIFT_AT].cfg.foe_alpha;
  assign avg_valid_o     = stage_desc[AVG_AT].valid;
  assign avg_ctx_o       = stage_desc[AVG_AT].ctx;
  assign avg_format_o    = stage_desc[AVG_AT].cfg.format;
  assign mean_valid_o    = stage_desc[MEAN_AT].valid;

  // FREQUENCY
  assign angle_format_o  = stage_desc[ANGLE_AT].cfg.format;
  assign valid_o         = stage_desc[DEPTH].valid;
  assign ctx_o           = stage_desc[DEPTH].ctx;

endmodule

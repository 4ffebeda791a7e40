// Engine parameters around the synthesized netlist, which has none of its own.
module pf_engine
  import pf_pkg::*;
#(
    parameter int unsigned P = pf_pkg::P,
    parameter int unsigned CONTEXTS = pf_pkg::CONTEXTS,
    parameter int unsigned TAPS = pf_pkg::TAPS,
    parameter int unsigned PHASES = pf_pkg::PHASES
) (
    input logic clk_i,
    input logic rst_ni,

    // INGRESS
    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,
    input  logic [IN_DATA_W-1:0] s_axis_tdata_i,
    input  logic [    CTX_W-1:0] s_axis_tdest_i,

    // EGRESS
    output logic                  m_axis_tvalid_o,
    input  logic [  CONTEXTS-1:0] m_axis_tready_i,
    output logic [OUT_DATA_W-1:0] m_axis_tdata_o,
    output logic [     CTX_W-1:0] m_axis_tdest_o,
    output logic [   TUSER_W-1:0] m_axis_tuser_o,

    // APB
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    output logic irq_o
);

  `include "pf_assert.svh"

  `PF_STATIC_ASSERT(SymbolsMatch, P == pf_pkg::P, "P differs from the netlist's build")
  `PF_STATIC_ASSERT(ContextsMatch, CONTEXTS == pf_pkg::CONTEXTS,
                    "CONTEXTS differs from the netlist's build")
  `PF_STATIC_ASSERT(TapsMatch, TAPS == pf_pkg::TAPS, "TAPS differs from the netlist's build")
  `PF_STATIC_ASSERT(PhasesMatch, PHASES == pf_pkg::PHASES,
                    "PHASES differs from the netlist's build")

  pf_engine_netlist u_netlist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tdest_i (s_axis_tdest_i),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tdest_o (m_axis_tdest_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .irq_o          (irq_o)
  );
endmodule

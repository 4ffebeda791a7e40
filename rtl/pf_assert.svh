// Assertion macros for every module of the engine.
//
// PF_ASSERT, PF_ASSERT_NEVER, PF_ASSERT_KNOWN(_IF) and PF_ASSUME are clocked by
// the module's clk_i and disabled while rst_ni is low. The _AT forms take the
// clock and the disable condition instead, for modules with other names or no
// reset. PF_ASSERT_INIT checks at time 0 and PF_STATIC_ASSERT checks constants
// at elaboration (use it at module scope). Write no semicolon after a call.
// All of them expand to nothing under SYNTHESIS or PF_NO_ASSERT.
//
//   `PF_ASSERT(NAME, PROP)
//   `PF_ASSERT_AT(NAME, PROP, CLK, DISABLE)
//   `PF_ASSERT_NEVER(NAME, EXPR)
//   `PF_ASSERT_NEVER_AT(NAME, EXPR, CLK, DISABLE)
//   `PF_ASSERT_KNOWN(NAME, SIG)
//   `PF_ASSERT_KNOWN_IF(NAME, SIG, ENABLE)
//   `PF_ASSERT_KNOWN_IF_AT(NAME, SIG, ENABLE, CLK, DISABLE)
//   `PF_ASSUME(NAME, PROP)
//   `PF_ASSUME_AT(NAME, PROP, CLK, DISABLE)
//   `PF_ASSERT_INIT(NAME, EXPR)
//   `PF_STATIC_ASSERT(NAME, EXPR, "message")

`ifndef PF_ASSERT_SVH
`define PF_ASSERT_SVH

`ifdef SYNTHESIS
`define PF_ASSERT_OFF
`endif
`ifdef PF_NO_ASSERT
`ifndef PF_ASSERT_OFF
`define PF_ASSERT_OFF
`endif
`endif

`ifndef PF_ASSERT_OFF

`define PF_ASSERT_AT(NAME, PROP, CLK, DIS) \
  NAME : assert property (@(posedge CLK) disable iff (DIS) (PROP)) \
    else $error("[PF_ASSERT] %m: %s failed", `"NAME`");

`define PF_ASSERT(NAME, PROP) `PF_ASSERT_AT(NAME, PROP, clk_i, !rst_ni)

`define PF_ASSERT_NEVER_AT(NAME, EXPR, CLK, DIS) \
  NAME : assert property (@(posedge CLK) disable iff (DIS) !(EXPR)) \
    else $error("[PF_ASSERT] %m: %s (never) failed", `"NAME`");

`define PF_ASSERT_NEVER(NAME, EXPR) `PF_ASSERT_NEVER_AT(NAME, EXPR, clk_i, !rst_ni)

`define PF_ASSERT_KNOWN_IF_AT(NAME, SIG, EN, CLK, DIS) \
  NAME : assert property (@(posedge CLK) disable iff (DIS) (EN) |-> !$isunknown(SIG)) \
    else $error("[PF_ASSERT] %m: %s failed: X/Z on %s", `"NAME`", `"SIG`");

`define PF_ASSERT_KNOWN_IF(NAME, SIG, EN) `PF_ASSERT_KNOWN_IF_AT(NAME, SIG, EN, clk_i, !rst_ni)

`define PF_ASSERT_KNOWN(NAME, SIG) `PF_ASSERT_KNOWN_IF_AT(NAME, SIG, 1'b1, clk_i, !rst_ni)

`define PF_ASSUME_AT(NAME, PROP, CLK, DIS) \
  NAME : assume property (@(posedge CLK) disable iff (DIS) (PROP)) \
    else $error("[PF_ASSUME] %m: %s failed", `"NAME`");

`define PF_ASSUME(NAME, PROP) `PF_ASSUME_AT(NAME, PROP, clk_i, !rst_ni)

`define PF_ASSERT_INIT(NAME, EXPR) \
  initial begin : NAME \
    assert (EXPR) else $error("[PF_ASSERT] %m: %s failed at time 0", `"NAME`"); \
  end

`define PF_STATIC_ASSERT(NAME, EXPR, MSG) \
  if (!(EXPR)) begin : NAME \
    $fatal(1, "[PF_STATIC_ASSERT] %s: %s", `"NAME`", MSG); \
  end

`else  // PF_ASSERT_OFF: synthesis or PF_NO_ASSERT

`define PF_ASSERT_AT(NAME, PROP, CLK, DIS)
`define PF_ASSERT(NAME, PROP)
`define PF_ASSERT_NEVER_AT(NAME, EXPR, CLK, DIS)
`define PF_ASSERT_NEVER(NAME, EXPR)
`define PF_ASSERT_KNOWN_IF_AT(NAME, SIG, EN, CLK, DIS)
`define PF_ASSERT_KNOWN_IF(NAME, SIG, EN)
`define PF_ASSERT_KNOWN(NAME, SIG)
`define PF_ASSUME_AT(NAME, PROP, CLK, DIS)
`define PF_ASSUME(NAME, PROP)
`define PF_ASSERT_INIT(NAME, EXPR)
`define PF_STATIC_ASSERT(NAME, EXPR, MSG)

`endif  // PF_ASSERT_OFF

`endif  // PF_ASSERT_SVH

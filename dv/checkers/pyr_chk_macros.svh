// Checker property macros

`ifndef PYR_CHK_MACROS_SVH
`define PYR_CHK_MACROS_SVH

// Write every property as one clocked expression under FORMAL, because the
// Yosys front end takes nothing else, and as an implication for Verilator.
// Properties named env_ constrain the testbench and become assumptions.
`ifdef FORMAL

`define PYR_ASSERT(label, cond, expr) \
  label: assert property (@(posedge clk) rst || !(cond) || (expr));

`define PYR_ASSUME(label, cond, expr) \
  label: assume property (@(posedge clk) rst || !(cond) || (expr));

`define PYR_ASSERT_RESET(label, cond, expr) \
  label: assert property (@(posedge clk) !(cond) || (expr));

`else

`define PYR_ASSERT(label, cond, expr) \
  label: assert property (@(posedge clk) disable iff (rst) (cond) |-> (expr));

`define PYR_ASSUME(label, cond, expr) \
  label: assert property (@(posedge clk) disable iff (rst) (cond) |-> (expr));

`define PYR_ASSERT_RESET(label, cond, expr) \
  label: assert property (@(posedge clk) (cond) |-> (expr));

`endif

`endif

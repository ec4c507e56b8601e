// Property macros of the formal checkers, shared by SymbiYosys and Verilator.
`ifndef WAC_FORMAL_SVH
`define WAC_FORMAL_SVH

// read_slang takes no sequence operators and no implication in a property,
// so every property is a boolean expression over $past values.
`define WAC_PROVE(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

`define WAC_REQUIRE(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

// Every formal trace starts in reset. The initial value is formal-only and
// never reaches the simulation build.
`ifdef FORMAL
`define WAC_FORMAL_RESET \
  logic formal_first_q = 1'b1; \
  always_ff @(posedge clk_i) formal_first_q <= 1'b0; \
  always_comb if (formal_first_q) assume (!rst_ni);
`else
`define WAC_FORMAL_RESET
`endif

`endif

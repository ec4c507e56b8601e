package wac_model_pkg;
  import wac_pkg::*;

  // Class members read or written through a handle are reported as unused or
  // undriven by the linter, which does not follow them. The model also
  // computes in int and keeps only the low bits of many values.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  // The package's classes are spread over include files named by topic.
  /* verilator lint_off DECLFILENAME */

  `include "wac_model_types.svh"
  `include "wac_model_tables.svh"
  `include "wac_model_back.svh"
  `include "wac_model_event.svh"
  `include "wac_model_framing.svh"
  `include "wac_store_check.svh"
  `include "wac_scoreboard.svh"

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

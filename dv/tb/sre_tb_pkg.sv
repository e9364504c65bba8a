// =============================================================================
// sre_tb_pkg.sv : top-level testbench classes
// =============================================================================
// Constructor arguments share the names of the members they set, interface
// signals are read through virtual interfaces the linter cannot follow, and
// the package holds several classes per file.
/* verilator lint_off VARHIDDEN */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off DECLFILENAME */

package sre_tb_pkg;

  `include "sre_model_dpi.svh"
  `include "sre_tb_util.svh"
  `include "sre_tb_stream.svh"
  `include "sre_tb_axil.svh"
  `include "sre_tb_axi_mem.svh"
  `include "sre_tb_scoreboard.svh"
  `include "sre_tb_env.svh"
  `include "sre_tb_tests.svh"
  `include "sre_tb_tests_hazard.svh"
  `include "sre_tb_tests_epoch.svh"
  `include "sre_tb_tests_export.svh"
  `include "sre_tb_tests_accuracy.svh"
  `include "sre_tb_tests_axil.svh"
  `include "sre_tb_tests_audit.svh"
  `include "sre_tb_tests_ring.svh"
  `include "sre_tb_tests_gaps.svh"
  `include "sre_tb_tests_soak.svh"
  `include "sre_tb_tests_matrix.svh"
  `include "sre_tb_tests_window.svh"

endpackage

/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on VARHIDDEN */

// Testbench classes

package bn_tb_pkg;
  import bn_pkg::*;

  // Class members are read through handles, which the unused checks do not follow
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
  // Several classes share a file by topic
  /* verilator lint_off DECLFILENAME */

  `include "bn_tb_tlp.svh"
  `include "bn_tb_ref.svh"
  `include "bn_tb_ctrl.svh"
  `include "bn_tb_sb.svh"
  `include "bn_tb_owed.svh"
  `include "bn_tb_forgot.svh"
  `include "bn_tb_env.svh"
  `include "bn_tests.svh"
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */
endpackage

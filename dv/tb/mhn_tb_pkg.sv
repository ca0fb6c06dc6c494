`include "mhn_defs.vh"

package mhn_tb_pkg;

  `include "mhn_tb_base.svh"
  `include "mhn_tb_golden.svh"
  `include "mhn_tb_cfg.svh"
  `include "mhn_tb_agent.svh"
  `include "mhn_tb_agent_snoop.svh"
  `include "mhn_tb_agent_traffic.svh"
  `include "mhn_tb_icn.svh"
  `include "mhn_tb_axi_mem.svh"
  `include "mhn_tb_env.svh"
  `include "mhn_tb_tasks.svh"
  `include "mhn_top_tests.svh"
  `include "mhn_tests_model.svh"
  `include "mhn_tests_features.svh"
  `include "mhn_tests_mutants.svh"
  `include "mhn_tests_contain.svh"
  `include "mhn_tests_persist.svh"
  `include "mhn_tests_cover.svh"
  `include "mhn_tests_spec.svh"
  `include "mhn_tests_life.svh"
  `include "mhn_tests_credit.svh"
  `include "mhn_tests_quar.svh"
  `include "mhn_tests_sweep.svh"
  `include "mhn_tests_poison.svh"
  `include "mhn_tests_report.svh"
  `include "mhn_tests_checkers.svh"
  `include "mhn_tests_errors.svh"
  `include "mhn_tests_reset.svh"
  typedef mhn_tests_reset mhn_test_library;

endpackage

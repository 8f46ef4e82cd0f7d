// Testbench package

`include "ceu_defs.vh"

package ceu_tb_pkg;

  import ceu_model_pkg::*;

  `include "ceu_rand.sv"
  `include "ceu_obs.sv"
  `include "ceu_rfw_check.sv"
  `include "ceu_prog.sv"
  `include "ceu_drivers.sv"
  `include "ceu_axi_slave.sv"
  `include "ceu_mem_slave.sv"
  `include "ceu_sampler_model.sv"
  `include "ceu_rt_mon.sv"
  `include "ceu_scoreboard.sv"
  `include "ceu_env.sv"
  `include "ceu_test_lib.sv"
  `include "ceu_preempt.sv"
  `include "ceu_tests_alu.sv"
  `include "ceu_tests_ctrl.sv"
  `include "ceu_tests_system.sv"
  `include "ceu_tests_mem.sv"
  `include "ceu_tests_msg.sv"
  `include "ceu_tests_reset.sv"
  `include "ceu_tests_cov.sv"
  `include "ceu_tests_fair.sv"
  `include "ceu_tests_preempt.sv"
  `include "ceu_tests_share.sv"
  `include "ceu_tests_phases.sv"
  `include "ceu_tests_busy.sv"
  `include "ceu_tests_leftover.sv"
  `include "ceu_tests_drain.sv"
  `include "ceu_tests.sv"

endpackage

// Directed top-level tests

`include "ceu_defs.vh"

package ceu_directed_pkg;

  import ceu_model_pkg::*;
  import ceu_tb_pkg::*;

  `include "ceu_dir_obs.sv"
  `include "ceu_dir_base.sv"
  `include "ceu_dir_flow.sv"
  `include "ceu_dir_ctx.sv"
  `include "ceu_dir_apb.sv"
  `include "ceu_dir_system.sv"
  `include "ceu_dir_cancel.sv"
  `include "ceu_dir_race.sv"
  `include "ceu_dir_preempt.sv"
  `include "ceu_dir_preempt_err.sv"
  `include "ceu_dir_preempt_flow.sv"
  `include "ceu_directed.sv"

endpackage

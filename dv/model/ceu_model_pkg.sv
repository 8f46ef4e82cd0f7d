// Reference model package

`include "ceu_defs.vh"

package ceu_model_pkg;

  `include "ceu_fp.sv"
  `include "ceu_sfu_check.sv"
  typedef class ceu_msg_model;
  `include "ceu_mem_ref.sv"
  `include "ceu_isa_model.sv"
  `include "ceu_msg_model.sv"

endpackage

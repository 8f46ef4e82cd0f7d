// Reference model package

`include "ceu_defs.vh"

package ceu_model_pkg;

  `include "ceu_fp.sv"
  `include "ceu_sfu_check.sv"
  `include "ceu_mem_ref.sv"
  `include "ceu_isa_model.sv"

endpackage

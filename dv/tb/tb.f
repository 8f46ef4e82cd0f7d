+incdir+rtl/include
+incdir+dv/model
+incdir+dv/tb
+incdir+dv/asm
+incdir+dv/tests
dv/model/ceu_model_pkg.sv
dv/tb/ceu_tb_if.sv
dv/tb/ceu_tb_pkg.sv
dv/tb/ceu_done_mon.sv
dv/tb/ceu_ret_mon.sv
dv/tb/ceu_arb_wait_mon.sv
dv/tb/ceu_rfw_mon.sv
dv/tb/ceu_reset_chk.sv
dv/tb/ceu_slm_write_mon.sv
dv/tb/tb_top.sv
-f dv/chk/top_chk.f
-f dv/cov/cov.f

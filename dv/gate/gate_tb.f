+incdir+rtl/include
+incdir+dv/model
+incdir+dv/tb
+incdir+dv/asm
+incdir+dv/tests
dv/model/ceu_model_pkg.sv
dv/tb/ceu_tb_if.sv
dv/tb/ceu_tb_pkg.sv
dv/gate/tb_gate.sv
dv/tb/ceu_reset_chk.sv

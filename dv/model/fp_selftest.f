+incdir+rtl/include
+incdir+dv/model
dv/model/ceu_model_pkg.sv
dv/model/ceu_fp_selftest.sv

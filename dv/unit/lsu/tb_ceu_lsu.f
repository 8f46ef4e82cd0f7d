+incdir+rtl/include
+incdir+dv/model
+incdir+dv/unit/lsu
rtl/lib/ceu_ram_sp.v
rtl/lib/ceu_ram_1r1w.v
rtl/fpu/ceu_fpu_add.v
rtl/fpu/ceu_fpu_lzc.v
dv/model/ceu_model_pkg.sv
dv/unit/lsu/ceu_lsu_tb_pkg.sv
dv/chk/ceu_lsu_chk.sv
dv/chk/ceu_lsu_miss_chk.sv
dv/chk/ceu_lsu_wtab_chk.sv
dv/chk/ceu_lsu_l1_fifo_chk.sv
dv/chk/ceu_lsu_gatom_chk.sv
dv/chk/ceu_lsu_l1_array_chk.sv
dv/chk/ceu_lsu_agu_chk.sv
dv/chk/ceu_lsu_coal_chk.sv
dv/chk/ceu_lsu_l1_chk.sv
dv/chk/ceu_lsu_slm_chk.sv
dv/chk/ceu_lsu_slm_atom_chk.sv
dv/chk/ceu_lsu_ret_chk.sv
dv/chk/ceu_lsu_axi_chk.sv
dv/unit/lsu/tb_ceu_lsu.sv

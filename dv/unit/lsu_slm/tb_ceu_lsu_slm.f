+incdir+rtl/include
rtl/lib/ceu_ram_sp.v
rtl/fpu/ceu_fpu_add.v
rtl/fpu/ceu_fpu_lzc.v
rtl/lsu/ceu_lsu_atom_alu.v
rtl/lsu/ceu_lsu_slm_atom.v
rtl/lsu/ceu_lsu_slm.v
dv/chk/ceu_lsu_slm_chk.sv
dv/chk/ceu_lsu_slm_atom_chk.sv
dv/unit/lsu_slm/tb_ceu_lsu_slm.sv

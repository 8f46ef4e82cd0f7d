+incdir+rtl/include
rtl/fpu/ceu_fpu_add.v
rtl/fpu/ceu_fpu_lzc.v
rtl/lsu/ceu_lsu_atom_alu.v
dv/unit/lsu_alu/tb_ceu_lsu_atom_alu.sv

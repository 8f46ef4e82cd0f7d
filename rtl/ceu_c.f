+incdir+rtl/include
-f rtl/common.f
rtl/lsu/ceu_lsu_agu.v
rtl/lsu/ceu_lsu_coal.v
rtl/top/ceu_c_top.v
rtl/lsu/ceu_lsu_atom_alu.v
rtl/lsu/ceu_lsu_axi_idq.v
rtl/lsu/ceu_lsu_axi.v
rtl/lsu/ceu_lsu_slm_atom.v
rtl/lsu/ceu_lsu_slm.v

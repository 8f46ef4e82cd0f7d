+incdir+rtl/include
rtl/lsu/ceu_lsu_agu.v
rtl/lsu/ceu_lsu_coal.v
dv/chk/ceu_lsu_agu_chk.sv
dv/chk/ceu_lsu_coal_chk.sv
dv/unit/lsu_front/tb_ceu_lsu_front.sv

+incdir+rtl/include
rtl/lsu/ceu_lsu_axi_idq.v
rtl/lsu/ceu_lsu_axi_front.v
rtl/lsu/ceu_lsu_axi.v
dv/chk/ceu_lsu_axi_chk.sv
dv/unit/lsu_axi/tb_ceu_lsu_axi.sv

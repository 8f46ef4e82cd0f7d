+incdir+rtl/include
rtl/lib/ceu_ram_sp.v
rtl/regfile/ceu_regfile.v
dv/chk/ceu_regfile_chk.sv
dv/unit/ram/tb_ceu_regfile_hold.sv

+incdir+rtl/include
rtl/lib/ceu_ram_sp.v
rtl/lib/ceu_ram_1r1w.v
dv/unit/ram/tb_ceu_ram.sv

+incdir+rtl/include
rtl/lib/ceu_ram_sp.v
-f rtl/decode/decode.f
-f rtl/ifetch/ifetch.f
dv/chk/ceu_decode_chk.sv
dv/chk/ceu_ifetch_chk.sv
dv/unit/ifetch/tb_ceu_ifetch.sv

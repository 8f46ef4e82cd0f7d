rtl/lib/ceu_ram_sp.v
rtl/lib/ceu_ram_1r1w.v
-f rtl/compact/compact.f
-f rtl/fpu/fpu.f
-f rtl/ipu/ipu.f
-f rtl/dispatch/dispatch.f
-f rtl/ctrl/ctrl.f
-f rtl/ifetch/ifetch.f
-f rtl/decode/decode.f
-f rtl/scoreboard/scoreboard.f
-f rtl/arbiter/arbiter.f
-f rtl/simt/simt.f
-f rtl/issue/issue.f
-f rtl/opcoll/opcoll.f
-f rtl/regfile/regfile.f
-f rtl/wb/wb.f
rtl/lsu/ceu_lsu_agu.v
rtl/lsu/ceu_lsu_coal.v
rtl/lsu/ceu_lsu_l1_fifo.v
rtl/lsu/ceu_lsu_l1_array.v
rtl/lsu/ceu_lsu_miss.v
rtl/lsu/ceu_lsu_wtab.v
rtl/lsu/ceu_lsu_fill.v
rtl/lsu/ceu_lsu_gatom.v
rtl/lsu/ceu_lsu_l1.v
rtl/lsu/ceu_lsu_atom_alu.v
rtl/lsu/ceu_lsu_axi_idq.v
rtl/lsu/ceu_lsu_axi.v
rtl/lsu/ceu_lsu_slm_atom.v
rtl/lsu/ceu_lsu_slm.v
rtl/lsu/ceu_lsu_extract.v
rtl/lsu/ceu_lsu_ret.v
rtl/lsu/ceu_lsu.v
rtl/core/ceu_core.v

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
-f rtl/lsu/lsu.f
-f rtl/ctxsave/ctxsave.f
rtl/core/ceu_core.v

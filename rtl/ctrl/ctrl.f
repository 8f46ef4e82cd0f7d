+incdir+rtl/include
rtl/ctrl/ceu_ctrl_window.v
rtl/ctrl/ceu_ctrl_ctx.v
rtl/ctrl/ceu_ctrl.v

+incdir+rtl/include
rtl/ctrl/ceu_ctrl.v

+incdir+rtl/include
rtl/regfile/ceu_regfile.v

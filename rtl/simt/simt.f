+incdir+rtl/include
rtl/simt/ceu_simt_exec.v
rtl/simt/ceu_simt_port.v
rtl/simt/ceu_simt.v

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I @ROOT@/rtl/include @ROOT@/rtl/lib/ceu_ram_1r1w.v @ROOT@/rtl/simt/ceu_simt.v @ROOT@/rtl/simt/ceu_simt_exec.v @ROOT@/rtl/simt/ceu_simt_port.v @GATE@/rtl/lib/ceu_ram_1r1w.v @GATE@/rtl/simt/ceu_simt.v @GATE@/rtl/simt/ceu_simt_exec.v @GATE@/rtl/simt/ceu_simt_port.v @ROOT@/formal/mutants/ceu_simt_miter.sv --top ceu_simt_miter -G LaunchRule=0
prep -top ceu_simt_miter
memory_map
opt -fast

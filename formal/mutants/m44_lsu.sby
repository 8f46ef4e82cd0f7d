[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I @ROOT@/rtl/include @ROOT@/rtl/lib/ceu_ram_1r1w.v @ROOT@/rtl/lsu/ceu_lsu_wtab.v @GATE@/rtl/lib/ceu_ram_1r1w.v @GATE@/rtl/lsu/ceu_lsu_wtab.v @ROOT@/formal/mutants/m44_lsu.sv --top ceu_lsu_wtab_miter
prep -top ceu_lsu_wtab_miter
memory_map
opt -fast

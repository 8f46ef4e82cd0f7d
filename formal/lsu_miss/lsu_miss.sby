[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang ceu_ram_1r1w.v ceu_lsu_miss.v ceu_lsu_miss_formal.sv --top ceu_lsu_miss_formal
prep -top ceu_lsu_miss_formal
memory_map
opt -noff -keepdc -fast

[files]
ceu_defs.vh ../../rtl/include/ceu_defs.vh
../../rtl/lib/ceu_ram_1r1w.v
../../rtl/lsu/ceu_lsu_miss.v
ceu_lsu_miss_formal.sv

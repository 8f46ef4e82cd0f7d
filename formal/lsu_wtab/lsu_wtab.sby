[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang ceu_ram_1r1w.v ceu_lsu_wtab.v ceu_lsu_wtab_formal.sv --top ceu_lsu_wtab_formal
prep -top ceu_lsu_wtab_formal
memory_map
opt -noff -keepdc -fast

[files]
ceu_defs.vh ../../rtl/include/ceu_defs.vh
../../rtl/lib/ceu_ram_1r1w.v
../../rtl/lsu/ceu_lsu_wtab.v
ceu_lsu_wtab_formal.sv

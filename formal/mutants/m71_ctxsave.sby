[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -I @ROOT@/rtl/include @ROOT@/rtl/lib/ceu_ram_1r1w.v @ROOT@/rtl/ctxsave/ceu_ctxsave_fifo.v @ROOT@/rtl/ctxsave/ceu_ctxsave_save.v @GATE@/rtl/lib/ceu_ram_1r1w.v @GATE@/rtl/ctxsave/ceu_ctxsave_fifo.v @GATE@/rtl/ctxsave/ceu_ctxsave_save.v @ROOT@/formal/mutants/m71_ctxsave.sv --top ceu_ctxsave_save_m71_miter
prep -top ceu_ctxsave_save_m71_miter
flatten
memory_map
opt -fast
techmap
opt -fast
setundef -zero -init

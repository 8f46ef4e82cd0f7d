[gold]
read_verilog -sv -I @ROOT@/rtl/include -lib @ROOT@/rtl/lsu/ceu_lsu_l1_array.v @ROOT@/rtl/lsu/ceu_lsu_miss.v @ROOT@/rtl/lsu/ceu_lsu_fill.v @ROOT@/rtl/lsu/ceu_lsu_wtab.v @ROOT@/rtl/lsu/ceu_lsu_gatom.v @ROOT@/rtl/lsu/ceu_lsu_l1_fifo.v @ROOT@/rtl/lsu/ceu_lsu_l1_input.v @ROOT@/rtl/lsu/ceu_lsu_l1_replay.v @ROOT@/rtl/lsu/ceu_lsu_l1_cmd.v @ROOT@/rtl/lsu/ceu_lsu_l1_piece.v
read_verilog -sv -I @ROOT@/rtl/include @ROOT@/rtl/lsu/ceu_lsu_l1.v
prep -top ceu_lsu_l1
memory_map

[gate]
read_verilog -sv -I @ROOT@/rtl/include -lib @ROOT@/rtl/lsu/ceu_lsu_l1_array.v @ROOT@/rtl/lsu/ceu_lsu_miss.v @ROOT@/rtl/lsu/ceu_lsu_fill.v @ROOT@/rtl/lsu/ceu_lsu_wtab.v @ROOT@/rtl/lsu/ceu_lsu_gatom.v @ROOT@/rtl/lsu/ceu_lsu_l1_fifo.v @ROOT@/rtl/lsu/ceu_lsu_l1_input.v @ROOT@/rtl/lsu/ceu_lsu_l1_replay.v @ROOT@/rtl/lsu/ceu_lsu_l1_cmd.v @ROOT@/rtl/lsu/ceu_lsu_l1_piece.v
read_verilog -sv -I @ROOT@/rtl/include @GATE@/rtl/lsu/ceu_lsu_l1.v
prep -top ceu_lsu_l1
memory_map

# look_table_reg is read only where look_valid_reg is set, and both reset
# and load together, so both stay unmatched and are proved in their cones.
# The L1's parts are read as black boxes.
[match ceu_lsu_l1]
gold-nomatch look_table_reg
gate-nomatch look_table_reg
gold-nomatch look_valid_reg
gate-nomatch look_valid_reg

[strategy sat]
use sat
depth 4

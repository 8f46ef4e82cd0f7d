[gold]
read_verilog -sv -I @ROOT@/rtl/include @ROOT@/rtl/lsu/ceu_lsu_extract.v
prep -top ceu_lsu_extract

[gate]
read_verilog -sv -I @ROOT@/rtl/include @GATE@/rtl/lsu/ceu_lsu_extract.v
prep -top ceu_lsu_extract

# Prove the module as one partition, because its 64 output slices each
# share the whole line and take seconds apiece when proved alone
[partition ceu_lsu_extract]
merge *

# The module has no state, so the proof is complete at any depth
[strategy pdr]
use sby
engine abc pdr

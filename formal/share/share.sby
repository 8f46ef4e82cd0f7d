[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 50

# Generalize with the down step and its counterexamples (-n -c), which
# proves the bound in about a minute where the default settings took eight.
# The runner adds the anytime schedule (-l), on which this setting stops at
# an internal assertion of the engine, so a second -l turns it off.
[engines]
prove: abc pdr -n -c -l
bmc: smtbmc bitwuzla

[script]
read_slang ceu_arbiter_share.v ceu_arbiter_share_formal.sv --top ceu_arbiter_share_formal
prep -top ceu_arbiter_share_formal

[files]
ceu_defs.vh ../../rtl/include/ceu_defs.vh
../../rtl/arbiter/ceu_arbiter_share.v
ceu_arbiter_share_formal.sv

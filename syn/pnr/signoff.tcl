# Routed block sign-off figures

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# Count signal nets with pins but no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK"} {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins > 1 && [$net getWire] eq "NULL"} {
        incr unrouted
    }
}
puts "signoff unrouted_nets $unrouted"

# Worst setup and hold slack at each corner
foreach corner {WC BC} {
    foreach {check kind} {max setup min hold} {
        set slack [worst_slack -$check -corner $corner]
        puts [format "signoff %s %s %.2f" $corner $kind $slack]
    }
}

# Timing of a top stitched from its units' netlists

proc usage {} {
    puts stderr "usage: stitch.tcl timing|estimate NAME TOP OUTDIR SDC netlist .."
    exit 2
}

if {[llength $argv] < 6} {
    usage
}
lassign $argv mode name top out_dir sdc_file
set netlists [lrange $argv 5 end]
if {[lsearch -exact {timing estimate} $mode] < 0} {
    usage
}
if {![info exists env(FLOW_HOME)]} {
    puts stderr "stitch.tcl: FLOW_HOME is not set"
    exit 2
}
foreach netlist $netlists {
    if {![file exists $netlist]} {
        puts stderr "stitch.tcl: missing netlist $netlist"
        exit 1
    }
}
file mkdir $out_dir
puts "stitch: $name (top $top, $mode), [llength $netlists] netlists"

# Libraries, cell views and barred cells
source [file join [file dirname [info script]] synth_libs.tcl]
set_thread_count [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 2}]
read_rtl -top $top $netlists

# Time the netlist exactly as stitched, with ideal clocks and wires by fan-out
if {$mode eq "timing"} {
    link_design -as_written $top
    read_sdc $sdc_file
    report_results > $out_dir/results.txt
    report_design_area > $out_dir/area.txt
    report_cell_usage >> $out_dir/area.txt
    report_checks -path_count 20 -as_given > $out_dir/timing.txt
    report_checks -path_count 100000 -slack_max 0 -format end -as_given > $out_dir/endpoints.txt
    report_check_types > $out_dir/design_rules.txt

    set macro_count 0
    foreach macro $macros {
        incr macro_count [llength [get_cells -quiet -hierarchical -filter "ref_name == $macro" *]]
    }
    set channel [open $out_dir/results.txt a]
    puts $channel "macros $macro_count"
    close $channel
    puts "stitch: $name timed, worst setup slack [worst_slack -max -as_given] ps with ideal clocks"
    exit 0
}

# Estimate the layout of the same cells. The units' cells stay as they are,
# and only the buffers that layout would add are put in.
read_sdc $sdc_file
synthesize
report_results > $out_dir/estimate_results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/estimate_area.txt
report_checks -path_count 20 -as_given > $out_dir/estimate_timing.txt
report_checks -path_count 100000 -slack_max 0 -format end -as_given > $out_dir/estimate_endpoints.txt
puts "stitch: $name estimated, worst setup slack [worst_slack -max -as_given] ps with ideal clocks after buffering"

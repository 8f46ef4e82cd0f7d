# Synthesis of one top against ASAP7

proc usage {} {
    puts stderr "usage: synth.tcl NAME TOP OUTDIR SDC \[-G p=v\] \[-D name\] \[-reset port\] \[-stages\] \[-blackbox module\] \[-boxes\] \[-module name\] \[-f list\] \[file ..\]"
    exit 2
}

# Read one file list, in the words that the project's lists use
proc read_file_list {list_file} {
    global sources include_dirs defines
    set channel [open $list_file r]
    set text [read $channel]
    close $channel
    set words {}
    foreach line [split $text "\n"] {
        regsub {//.*$} $line {} line
        regsub {#.*$} $line {} line
        foreach word $line {
            lappend words $word
        }
    }
    for {set i 0} {$i < [llength $words]} {incr i} {
        set word [lindex $words $i]
        if {$word eq "-f"} {
            incr i
            read_file_list [lindex $words $i]
        } elseif {[string match +incdir+* $word]} {
            foreach dir [lrange [split $word +] 2 end] {
                if {$dir ne "" && [lsearch -exact $include_dirs $dir] < 0} {
                    lappend include_dirs $dir
                }
            }
        } elseif {[string match +define+* $word]} {
            foreach name [lrange [split $word +] 2 end] {
                if {$name ne ""} {
                    lappend defines $name
                }
            }
        } elseif {[lsearch -exact $sources $word] < 0} {
            lappend sources $word
        }
    }
}

if {[llength $argv] < 5} {
    usage
}
lassign $argv name top out_dir sdc_file
set sources {}
set include_dirs {}

# RAM wrappers take their macro bodies
set defines {CEU_RAM_MACROS}
set parameters {}
set reset_port ""
set write_stages 0
set blackboxes {}
set boxes_by_parameters 0
set module_name ""

# Take options and sources
set words [lrange $argv 4 end]
for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    switch -- $word {
        -G {incr i; lappend parameters [lindex $words $i]}
        -D {incr i; lappend defines [lindex $words $i]}
        -reset {incr i; set reset_port [lindex $words $i]}
        -stages {set write_stages 1}
        -blackbox {incr i; lappend blackboxes [lindex $words $i]}
        -boxes {set boxes_by_parameters 1}
        -module {incr i; set module_name [lindex $words $i]}
        -f {incr i; read_file_list [lindex $words $i]}
        default {
            if {[string match -* $word]} {
                usage
            }
            if {[lsearch -exact $sources $word] < 0} {
                lappend sources $word
            }
        }
    }
}
if {![info exists env(FLOW_HOME)]} {
    puts stderr "synth.tcl: FLOW_HOME is not set"
    exit 2
}
file mkdir $out_dir
puts "synth: $name (top $top), [llength $sources] sources"

# Libraries, cell views and barred cells
source [file join [file dirname [info script]] synth_libs.tcl]

# Sources
set read_options [list -top $top -ignore_assertions]
foreach dir $include_dirs {
    lappend read_options -include $dir
}
foreach name_value $defines {
    lappend read_options -define $name_value
}
foreach name_value $parameters {
    lappend read_options -parameter $name_value
}

# Units left to their own runs; a box with parameters is named per set
foreach module $blackboxes {
    lappend read_options -blackbox $module
}
if {$boxes_by_parameters} {
    lappend read_options -boxes_by_parameters
}
read_rtl {*}$read_options $sources

# Registers keep their polarity so that the netlist can be proved against
# the RTL, and a synchronous reset clears unknown values at gate level.
set_design_rules -same_polarity
if {$reset_port ne ""} {
    set_reset_inputs $reset_port
}
set_reset_gates
set_thread_count [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 2}]

# Constraints
read_sdc $sdc_file

# Build
if {$write_stages} {
    file delete -force $out_dir/stages
    synthesize -stages $out_dir/stages
} else {
    synthesize
}

# Netlist and reports
write_netlist $out_dir/$name.v

# Give the netlist the name under which the assembly netlist places this unit
if {$module_name ne ""} {
    set channel [open $out_dir/$name.v r]
    set text [read $channel]
    close $channel
    if {![regsub -line "^module $top\\(" $text "module $module_name\(" text]} {
        puts stderr "synth.tcl: no module $top in $out_dir/$name.v"
        exit 1
    }
    set channel [open $out_dir/$name.v w]
    puts -nonewline $channel $text
    close $channel
}
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage >> $out_dir/area.txt
report_memories > $out_dir/memories.txt
report_checks -path_count 20 -as_given > $out_dir/timing.txt
report_checks -path_count 100000 -slack_max 0 -format end -as_given > $out_dir/endpoints.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_check_types > $out_dir/design_rules.txt

# Macro count beside the results
set macro_count 0
foreach macro $macros {
    incr macro_count [llength [get_cells -quiet -filter "ref_name == $macro" *]]
}
set channel [open $out_dir/results.txt a]
puts $channel "macros $macro_count"
close $channel
puts "synth: $name done, worst setup slack [worst_slack -max -as_given] ps with ideal clocks"

# Synthesis of one top against ASAP7

proc usage {} {
    puts stderr "usage: synth.tcl NAME TOP OUTDIR SDC \[-G p=v\] \[-D name\] \[-reset port\] \[-stages\] \[-f list\] \[file ..\]"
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

# Take options and sources
set words [lrange $argv 4 end]
for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    switch -- $word {
        -G {incr i; lappend parameters [lindex $words $i]}
        -D {incr i; lappend defines [lindex $words $i]}
        -reset {incr i; set reset_port [lindex $words $i]}
        -stages {set write_stages 1}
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

# Slow corner libraries, RVT, macros last
set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set cell_libs [list \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macros {fakeram7_256x32 fakeram7_128x64 fakeregfile_128x64 fakeregfile_32x46}
set macro_libs {}
set macro_lefs {}
foreach macro $macros {
    lappend macro_libs $lib_dir/$macro.lib
    lappend macro_lefs $platform/lef/$macro.lef
}
foreach lib [concat $cell_libs $macro_libs] {
    if {![file exists $lib]} {
        puts stderr "synth.tcl: missing library $lib"
        exit 1
    }
}
read_liberty $cell_libs
read_liberty $macro_libs

# Layout figures from the technology and cell views
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $macro_lefs

# Cells the platform bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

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

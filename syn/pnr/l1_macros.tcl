# L1 macro floorplan

# The macros stand in columns of back-to-back pairs in the middle of the
# core. Every macro has its pins on one side edge, so the left macro of a
# pair faces left and the right one is mirrored to face right, and each pin
# edge looks onto a channel of standard cells. The write table's payload and
# the miss payload, both of the shallow shape, share two columns, with half
# of the miss payload on top of each half of the write table, and each
# data-array way has a column of its own.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# Channel between pair columns and gap between pairs, in um
set channel 28.0
set gap 2.0
set group_gap 24.0

# Snap grid, a multiple of the rows and of the M4 and M5 tracks
set snap_x 0.432
set snap_y 2.16

# Collect the macros of one group, ordered by their indices
proc l1_macros {pattern} {
    set found {}
    foreach inst [[ord::get_db_block] getInsts] {
        if {![[$inst getMaster] isBlock]} {
            continue
        }
        set name [string map {\\ {}} [$inst getName]]
        if {[string match $pattern $name]} {
            set key {}
            foreach number [regexp -all -inline {\[([0-9]+)\]} $name] {
                if {[string is integer -strict $number]} {
                    lappend key [format %04d $number]
                }
            }
            lappend found [list [join $key .] $inst]
        }
    }
    set ordered {}
    foreach pair [lsort -index 0 $found] {
        lappend ordered [lindex $pair 1]
    }
    return $ordered
}

proc l1_snap {value grid} {
    return [expr {round($value / $grid) * $grid}]
}

# Place one macro with its lower-left corner at (x, y) um
proc l1_place {inst x y orient} {
    global dbu
    $inst setOrient $orient
    $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
    set box [$inst getBBox]
    set dx [expr {round($x * $dbu) - [$box xMin]}]
    set dy [expr {round($y * $dbu) - [$box yMin]}]
    if {$dx != 0 || $dy != 0} {
        set origin [$inst getLocation]
        $inst setLocation [expr {[lindex $origin 0] + $dx}] [expr {[lindex $origin 1] + $dy}]
    }
    $inst setPlacementStatus FIRM
}

proc l1_width {inst} {
    global dbu
    return [expr {double([[$inst getMaster] getWidth]) / $dbu}]
}

proc l1_height {inst} {
    global dbu
    return [expr {double([[$inst getMaster] getHeight]) / $dbu}]
}

# Group the macros
set write_table [l1_macros "u_wtab.*"]
set miss_table [l1_macros "u_miss.*"]
set ways {}
for {set way 0} {$way < 4} {incr way} {
    lappend ways [l1_macros "u_array.g_way\\\[$way\\\].*"]
}
set placed_count [expr {[llength $write_table] + [llength $miss_table]}]
foreach way_macros $ways {
    incr placed_count [llength $way_macros]
}
set all_count 0
foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock]} {
        incr all_count
    }
}
if {$placed_count != $all_count} {
    error "l1_macros: $placed_count of $all_count macros matched a group"
}

# Split the write table and the miss payload each into two halves, one
# half of each in the two shallow columns
set half [expr {([llength $write_table] / 2 + 1) / 2 * 2}]
set miss_half [expr {([llength $miss_table] / 2 + 1) / 2 * 2}]
set columns [list \
    [list [lrange $write_table 0 [expr {$half - 1}]] [lrange $miss_table 0 [expr {$miss_half - 1}]]] \
    [list [lrange $write_table $half end] [lrange $miss_table $miss_half end]]]
foreach way_macros $ways {
    lappend columns [list $way_macros]
}

# Measure each column: width of a pair, height of its groups
set column_widths {}
set column_heights {}
foreach column $columns {
    set width 0.0
    set height 0.0
    foreach group $column {
        if {[llength $group] == 0} {
            continue
        }
        set macro [lindex $group 0]
        set width [expr {max($width, 2.0 * [l1_width $macro])}]
        set pairs [expr {([llength $group] + 1) / 2}]
        if {$height > 0.0} {
            set height [expr {$height + $group_gap}]
        }
        set height [expr {$height + $pairs * [l1_height $macro] + ($pairs - 1) * $gap}]
    }
    lappend column_widths $width
    lappend column_heights $height
}

# Centre the field of columns in the core
set field_width [expr {([llength $columns] - 1) * $channel}]
foreach width $column_widths {
    set field_width [expr {$field_width + $width}]
}
set field_height 0.0
foreach height $column_heights {
    set field_height [expr {max($field_height, $height)}]
}
set core_left [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]
set margin [expr {($core_width - $field_width) / 2.0}]
if {$margin < $channel} {
    error [format "l1_macros: field of %.1f um leaves %.1f um at the core edges" $field_width $margin]
}
puts [format "l1_macros: %d macros in %d columns, field %.1f x %.1f um in a core of %.1f x %.1f um" \
    $placed_count [llength $columns] $field_width $field_height $core_width $core_height]

# Place every pair, left macro facing left, right macro mirrored
set x [expr {$core_left + $margin}]
set base [l1_snap [expr {$core_bottom + ($core_height - $field_height) / 2.0}] $snap_y]
foreach column $columns width $column_widths {
    set x [l1_snap $x $snap_x]
    set y $base
    foreach group $column {
        if {[llength $group] == 0} {
            continue
        }
        set macro_width [l1_width [lindex $group 0]]
        set macro_height [l1_height [lindex $group 0]]
        for {set index 0} {$index < [llength $group]} {incr index 2} {
            l1_place [lindex $group $index] $x $y R0
            if {$index + 1 < [llength $group]} {
                l1_place [lindex $group [expr {$index + 1}]] [expr {$x + $macro_width}] $y MY
            }
            set y [l1_snap [expr {$y + $macro_height + $gap}] $snap_y]
        }
        set y [l1_snap [expr {$y - $gap + $group_gap}] $snap_y]
    }
    set x [expr {$x + $width + $channel}]
}

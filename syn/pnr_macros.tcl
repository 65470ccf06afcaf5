# Register-file macros in an even array

# The register-file macros carry 150 to 210 signal pins on their left edge, one every 0.11 to
# 0.16 um, and the macro placer packs them about 2 um apart. The router then cannot leave
# those pins, so a unit whose macros are all register files gets them in columns spread
# evenly over the core instead, each turned R0 with its pins facing an open channel.
set array_pattern fakeregfile_*
set min_gap_x 6.0
set min_gap_y 4.0

# Put the pins on M4 tracks, the macro edges on the row grid, and no M5 track over the pins.
# A via dropped on a pin reaches past the pin's inner edge, within 0.072 um of the macro's
# wide M4 blockage, so every pin has to be reached by M4 from outside the macro.
set snap_x 0.432
set offset_x 0.216
set snap_y 2.16

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set macros {}
set others 0
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {![$master isBlock]} {
        continue
    }
    if {[string match $array_pattern [$master getName]]} {
        lappend macros $inst
    } else {
        incr others
    }
}

proc macro_height {inst} {
    return [[$inst getMaster] getHeight]
}

proc by_height {a b} {
    set diff [expr {[macro_height $b] - [macro_height $a]}]
    if {$diff != 0} {
        return $diff
    }
    return [string compare [$a getName] [$b getName]]
}

if {[llength $macros] == 0 || $others > 0} {
    puts "pnr: macros left where the macro placer put them"
} else {
    set core [$block getCoreArea]
    set core_w [expr {[$core xMax] - [$core xMin]}]
    set core_h [expr {[$core yMax] - [$core yMin]}]
    set gap_x [expr {round($min_gap_x * $dbu)}]
    set gap_y [expr {round($min_gap_y * $dbu)}]

    # Fill columns from the tallest macro down
    set columns {}
    set column {}
    set used 0
    foreach inst [lsort -command by_height $macros] {
        set height [macro_height $inst]
        if {[llength $column] > 0 && $used + $height + ([llength $column] + 2) * $gap_y > $core_h} {
            lappend columns $column
            set column {}
            set used 0
        }
        lappend column $inst
        incr used $height
    }
    lappend columns $column

    # Spread the columns and the macros of each column evenly
    set widths 0
    foreach column $columns {
        set width 0
        foreach inst $column {
            set width [expr {max($width, [[$inst getMaster] getWidth])}]
        }
        lappend column_widths $width
        incr widths $width
    }
    set spare_x [expr {$core_w - $widths}]
    set count [llength $columns]
    if {$spare_x < ($count + 1) * $gap_x} {
        puts "pnr: $count macro columns do not fit the core, macros left where the macro placer put them"
    } else {
        set step_x [expr {double($spare_x) / ($count + 1)}]
        set snap_xu [expr {round($snap_x * $dbu)}]
        set offset_xu [expr {round($offset_x * $dbu)}]
        set snap_yu [expr {round($snap_y * $dbu)}]
        set left [expr {[$core xMin] + $step_x}]
        foreach column $columns width $column_widths {
            set heights 0
            foreach inst $column {
                incr heights [macro_height $inst]
            }
            set step_y [expr {double($core_h - $heights) / ([llength $column] + 1)}]
            set bottom [expr {[$core yMin] + $step_y}]
            set x [expr {int(ceil(($left - $offset_xu) / $snap_xu)) * $snap_xu + $offset_xu}]
            foreach inst $column {
                set y [expr {int(ceil($bottom / $snap_yu)) * $snap_yu}]
                set status [$inst getPlacementStatus]
                $inst setPlacementStatus PLACED
                $inst setOrient R0
                $inst setLocation $x $y
                $inst setPlacementStatus $status
                set bottom [expr {$bottom + [macro_height $inst] + $step_y}]
            }
            set left [expr {$left + $width + $step_x}]
        }
        puts [format "pnr: %d register-file macros placed in %d columns, %.1f um apart" \
            [llength $macros] $count [expr {$step_x / $dbu}]]
    }
}

# Sign-off figures of the routed unit

set report_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Report slack per corner
foreach corner $::env(CORNERS) {
    set setup_ws [worst_slack -max -corner $corner]
    set setup_tns [total_negative_slack -max -corner $corner]
    set hold_ws [worst_slack -min -corner $corner]
    set hold_tns [total_negative_slack -min -corner $corner]
    puts $report_file [format "corner %s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f" \
        $corner $setup_ws $setup_tns $hold_ws $hold_tns]
}

# Report the worst setup slack between registers alone, apart from the port budgets
foreach corner $::env(CORNERS) {
    set paths [find_timing_paths -path_delay max -corner $corner \
        -from [all_registers -clock_pins] -to [all_registers -data_pins]]
    if {[llength $paths] == 0} {
        puts $report_file "internal $corner setup_ws none"
    } else {
        puts $report_file [format "internal %s setup_ws %.1f" $corner [get_property [lindex $paths 0] slack]]
    }
}

# Name the worst setup path of each corner, over every path group
foreach corner $::env(CORNERS) {
    set paths [find_timing_paths -path_delay max -corner $corner -sort_by_slack]
    if {[llength $paths] == 0} {
        puts $report_file "path $corner none"
    } else {
        set path [lindex $paths 0]
        puts $report_file [format "path %s slack %.1f from %s to %s" $corner [get_property $path slack] \
            [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
    }
}

# Report the reset's worst recovery slack at the asynchronous pins
foreach corner $::env(CORNERS) {
    set paths [find_timing_paths -path_delay max -corner $corner -from [get_ports rst_ni] \
        -to [all_registers -async_pins]]
    if {[llength $paths] == 0} {
        puts $report_file "reset $corner none"
    } else {
        set path [lindex $paths 0]
        puts $report_file [format "reset %s slack %.1f to %s" $corner [get_property $path slack] \
            [get_full_name [get_property $path endpoint]]]
    }
}

# Count signal nets that join two or more pins and have no wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
        continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
        continue
    }
    incr signal_nets
    if {[$net getWire] eq "NULL"} {
        incr unrouted
    }
}
puts $report_file "nets $signal_nets unrouted $unrouted"

# Count cells, macros and area
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
        continue
    }
    incr cells
    if {[$master isBlock]} {
        incr macros
    }
    set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
puts $report_file [format "cells %d macros %d area %.1f" $cells $macros [expr {$area / $dbu / $dbu}]]
close $report_file
puts "pnr: sign-off figures in $::env(REPORTS_DIR)/6_signoff.rpt"

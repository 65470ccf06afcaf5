# Synthesis of a unit or the whole core
# Words: top, file list, parameter (or -), SDC, output folder, threads, dont-use cells, library files...
lassign $argv top flist param sdc out threads dont_use
set libs [lrange $argv 7 end]

# Read the libraries, bar the dont-use cells and set the threads
foreach lib $libs {
    read_liberty $lib
}
set_dont_use $dont_use
set_thread_count $threads
set_design_rules -same_polarity

# Expand a file list, whose paths count from its own folder
proc read_list {flist} {
    set base [file dirname $flist]
    set list_file [open $flist]
    set lines [split [read $list_file] "\n"]
    close $list_file
    set sources {}
    foreach line $lines {
        set line [string trim $line]
        if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
            continue
        }
        if {[string match "-F *" $line]} {
            lappend sources {*}[read_list [file join $base [string trim [string range $line 3 end]]]]
        } elseif {[string match "+incdir+*" $line]} {
            read_rtl -include [file normalize [file join $base [string range $line 8 end]]]
        } else {
            lappend sources [file normalize [file join $base $line]]
        }
    }
    return $sources
}

# Read the design with the macro models as black boxes
set sources {}
foreach source [read_list $flist] {
    if {$source ni $sources} {
        lappend sources $source
    }
}
read_rtl -include rtl/include
if {$param ne "-"} {
    read_rtl -parameter $param
}
set models [lsort [glob dv/macros/*.v]]
foreach model $models {
    read_rtl -blackbox [file rootname [file tail $model]]
}
read_rtl -top $top {*}$sources {*}$models
read_sdc $sdc

# Write the equivalence reference when asked, from the same read
if {[info exists ::env(SYN_REFERENCE)]} {
    write_reference -findings $::env(SYN_REFERENCE).found $::env(SYN_REFERENCE)
}

# Build, report and write the netlist, with the inner stages when asked
if {[info exists ::env(SYN_STAGES)]} {
    synthesize -stages $::env(SYN_STAGES)
} else {
    synthesize
}
report_estimate -path_count 4 > $out/estimate.txt
report_checks -as_given -path_count 1000 > $out/paths.txt
report_checks -as_given -from [all_inputs] -slack_max 0 -path_count 1000000 > $out/input_paths.txt
report_checks -as_given -to [all_outputs] -slack_max 0 -path_count 1000000 > $out/output_paths.txt
report_cell_usage > $out/stat.txt
write_netlist $out/$top.v

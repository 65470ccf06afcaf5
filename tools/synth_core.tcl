# Whole-core synthesis with the latest paths of the core
# Words: top, file list, parameter, SDC, netlist, estimate report, threads, dont-use cells, library files...
lassign $argv top flist param sdc netlist report threads dont_use
foreach lib [lrange $argv 8 end] {
    read_liberty $lib
}
set_thread_count $threads
# Expand the file list, whose paths count from its own folder
set base [file dirname $flist]
set list_file [open $flist]
set sources {}
foreach line [split [read $list_file] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
        continue
    }
    if {[string match "+incdir+*" $line]} {
        read_rtl -include [file join $base [string range $line 8 end]]
    } else {
        lappend sources [file join $base $line]
    }
}
close $list_file
read_rtl -top $top -parameter $param {*}$sources
foreach model [glob dv/macros/*.v] {
    read_rtl -blackbox [file rootname [file tail $model]] $model
}
read_sdc $sdc
set_dont_use $dont_use
synthesize
report_estimate -path_count 4 > $report
write_netlist $netlist

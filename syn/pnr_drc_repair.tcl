# Reroute nets left with router violations

# Collect the signal nets that the router's last report names
proc jc_drc_nets { report block } {
  set names {}
  if { ![file exists $report] } {
    return $names
  }
  set file [open $report r]
  while { [gets $file line] >= 0 } {
    if { ![regexp {^\s*srcs:} $line] } {
      continue
    }
    foreach token [regexp -all -inline {net:\S+} $line] {
      set name [string map {"\\" ""} [string range $token 4 end]]
      set net [$block findNet $name]
      if { $net == "NULL" || [$net isSpecial] } {
        continue
      }
      if { [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0 } {
        continue
      }
      if { [lsearch -exact $names $name] < 0 } {
        lappend names $name
      }
    }
  }
  close $file
  return $names
}

# Rip up those nets and route them again, at most three times. A layout that the router
# closed has an empty report, so nothing here runs for it.
set block [ord::get_db_block]
set report $::env(REPORTS_DIR)/5_route_drc.rpt
for { set pass 1 } { $pass <= 3 } { incr pass } {
  set names [jc_drc_nets $report $block]
  if { [llength $names] == 0 } {
    break
  }
  puts "pnr: reroute pass $pass of [llength $names] nets: [join $names { }]"
  foreach name $names {
    set wire [[$block findNet $name] getWire]
    if { $wire != "NULL" } {
      odb::dbWire_destroy $wire
    }
  }
  detailed_route {*}$::all_args
}

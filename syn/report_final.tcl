# Routed nets and the worst slack of each corner and clock

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set handle [open $report_file w]

# Count the signal nets with two pins or more, and those without wire
set nets 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    lappend unrouted [$net getName]
  }
}
puts $handle "==routing"
puts $handle "nets $nets"
puts $handle "unrouted [llength $unrouted]"
foreach name $unrouted {
  puts $handle "unrouted_net $name"
}

# List the worst path of each check
puts $handle "==slack"
puts $handle "corner clock check slack startpoint endpoint"
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    foreach {check delay} {setup max hold min} {
      set paths [find_timing_paths -corner $corner -path_delay $delay -to $clock]
      if { [llength $paths] == 0 } {
        puts $handle "$corner $name $check none - -"
        continue
      }

      # Take the worst of the path groups, crossings included
      set path [lindex $paths 0]
      foreach candidate $paths {
        if { [get_property $candidate slack] < [get_property $path slack] } {
          set path $candidate
        }
      }
      set slack [get_property $path slack]
      set start [get_full_name [get_property $path startpoint]]
      set end [get_full_name [get_property $path endpoint]]
      puts $handle "$corner $name $check $slack $start $end"
    }
  }
}
puts $handle "==end"
close $handle

# Append each worst path cell by cell
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    foreach delay {max min} {
      set handle [open $report_file a]
      puts $handle "\n==path $corner [get_name $clock] $delay"
      close $handle
      report_checks -corner $corner -path_delay $delay -to $clock \
        -fields {slew cap fanout} -format full_clock_expanded >> $report_file
    }
  }
}

# Routed nets, hold buffers and the worst slack of each corner and clock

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

# Sort the hold buffers by the worst early path through each: its kind
# (register to register, from an input, to an output) and its clock
set hold_total 0
set hold_buffers [dict create]
set hold_ends [dict create]
set port_buffers [dict create]
set port_bits [dict create]
foreach port [all_outputs] {
  set bus [regsub {\[[0-9]+\]$} [get_name $port] {}]
  dict set port_buffers $bus 0
  dict set port_bits $bus {}
}
foreach kind {register input output} {
  foreach clock [all_clocks] {
    dict set hold_buffers "$kind [get_name $clock]" 0
    dict set hold_ends "$kind [get_name $clock]" {}
  }
}
foreach inst [get_cells -quiet hold*] {
  if { ![regexp {^hold[0-9]+$} [get_name $inst]] } {
    continue
  }
  incr hold_total
  set pin [get_pins -of_objects $inst -filter "direction == output"]
  set paths [find_timing_paths -path_delay min -through $pin]
  if { [llength $paths] == 0 } {
    set key "unconstrained -"
    set end -
  } else {
    set path [lindex $paths 0]
    set start_clock [get_name [get_property $path startpoint_clock]]
    set end_clock [get_name [get_property $path endpoint_clock]]
    set end [get_full_name [get_property $path endpoint]]
    if { [get_property [get_property $path startpoint] is_port] } {
      set key "input $start_clock"
    } elseif { [get_property [get_property $path endpoint] is_port] } {
      set key "output $end_clock"
      set bus [regsub {\[[0-9]+\]$} $end {}]
      dict incr port_buffers $bus
      dict set port_bits $bus $end 1
    } elseif { $start_clock eq $end_clock } {
      set key "register $end_clock"
    } else {
      set key "crossing $start_clock>$end_clock"
    }
  }
  dict incr hold_buffers $key
  dict set hold_ends $key $end 1
}
puts $handle "==hold"
puts $handle "kind clock buffers endpoints"
dict for {key count} $hold_buffers {
  puts $handle "$key $count [dict size [dict get $hold_ends $key]]"
}
puts $handle "total $hold_total"

# Split the hold buffers on outputs by port, each bus as one
puts $handle "==hold_ports"
puts $handle "port buffers bits"
dict for {bus count} $port_buffers {
  puts $handle "$bus $count [dict size [dict get $port_bits $bus]]"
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

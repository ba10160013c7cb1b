# Synthesis of one block

# Take the arguments, Liberty files last
lassign $argv top filelist sdc outdir threads
set libraries [lrange $argv 5 end]

# Read libraries, macros last
set dont_use {}
if {[info exists ::env(SYNTH_DONT_USE)]} {
  set dont_use $::env(SYNTH_DONT_USE)
}
foreach library $libraries {
  read_liberty -dont_use $dont_use $library
}

# Read the file list
set sources {}
set includes {}
set defines {}
if {[info exists ::env(SYNTH_DEFINES)]} {
  foreach define $::env(SYNTH_DEFINES) {
    lappend defines -define $define
  }
}
set handle [open $filelist r]
foreach word [regexp -all -inline {\S+} [read $handle]] {
  if {[string match "+incdir+*" $word]} {
    foreach dir [lrange [split $word +] 2 end] {
      if {$dir ne ""} { lappend includes -include $dir }
    }
  } elseif {[string match "+define+*" $word]} {
    foreach define [lrange [split $word +] 2 end] {
      if {$define ne ""} { lappend defines -define $define }
    }
  } elseif {[string match "-*" $word] || [string match "+*" $word] || [string match "//*" $word]} {
    error "file list option '$word' is not supported here"
  } else {
    lappend sources $word
  }
}
close $handle

if {[info exists ::env(SYNTH_RESET)] && $::env(SYNTH_RESET) ne ""} {
  set_reset_inputs $::env(SYNTH_RESET)
}
set_design_rules -same_polarity
read_rtl -top $top {*}$includes {*}$defines -ignore_assertions {*}$sources
read_sdc $sdc

# Build
set_thread_count $threads
synthesize -stages $outdir/stages

# Report each clock apart
report_results
foreach clock [all_clocks] {
  puts "==clock [get_name $clock]"
  report_checks -to [get_clocks [get_name $clock]] -format end
}
puts "==paths"
report_checks -path_count 10 -format end

# Show the worst path of each clock in full
foreach clock [all_clocks] {
  puts "==full [get_name $clock]"
  report_checks -to [get_clocks [get_name $clock]] -format full
}
puts "==end"
report_cell_usage

write_netlist $outdir/$top.v

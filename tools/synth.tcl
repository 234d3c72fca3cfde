# Synthesis at the slow corner: synth.tcl OUT_DIR THREADS TOP FILE_LIST SDC LIB..
set out [lindex $argv 0]
set threads [lindex $argv 1]
set top [lindex $argv 2]
set file_list [lindex $argv 3]
set sdc [lindex $argv 4]
set libs [lrange $argv 5 end]

# expand a file list
proc list_sources {list} {
  set files {}
  set handle [open $list]
  foreach word [split [read $handle]] {
    if {$word eq "" || [string match "+incdir+*" $word]} {
      continue
    } elseif {$word eq "-f"} {
      set nested 1
    } elseif {[info exists nested]} {
      unset nested
      lappend files {*}[list_sources $word]
    } elseif {[lsearch -exact $files $word] < 0} {
      lappend files $word
    }
  }
  close $handle
  return $files
}

set sources {}
foreach file [list_sources $file_list] {
  if {[lsearch -exact $sources $file] < 0} {
    lappend sources $file
  }
}

set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs
set_design_rules -same_polarity

# For the figures per unit the units named in SYNTH_KEEP_UNITS keep their
# borders but are built in place as one design. The sign-off netlist stays
# flat.
set keep_units {}
if {[info exists ::env(SYNTH_KEEP_UNITS)]} {
  set keep_units $::env(SYNTH_KEEP_UNITS)
}
if {[llength $keep_units] > 0} {
  set_keep_hierarchy -in_place {*}$keep_units
}
read_rtl -top $top -include rtl/include -define SFU_ASAP7_MACROS -ignore_assertions $sources
link_design
read_sdc $sdc

# Synthesis aims at late paths 5% slower than the library says, to leave room
# for what layout loses. Without it the adders were built just fast enough and
# the whole design missed the clock by up to 50 ps from one build to the next.
set_timing_derate -late 1.05

synthesize -stages $out/stages
write_netlist $out/$top.v
report_cell_usage -flat > $out/stat.txt
if {[llength $keep_units] > 0} {
  report_cell_usage > $out/stat_units.txt
}

set report [open $out/timing.txt w]
puts $report "worst setup slack [worst_slack -max]"
puts $report "total negative slack [total_negative_slack -max]"
close $report
report_results >> $out/timing.txt
report_checks -path_count 100000 -slack_max 0 -format end >> $out/timing.txt
report_checks -path_count 50 -format end >> $out/timing.txt
report_checks -path_count 20 >> $out/timing.txt
report_estimate -path_count 4 > $out/estimate.txt

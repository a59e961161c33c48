lassign $argv top file_list sdc out_dir
set liberty_files [lrange $argv 4 end]
file mkdir $out_dir
if {[info exists ::env(NUM_CORES)]} {
  set_thread_count $::env(NUM_CORES)
}

# LIBRARY
# The first Liberty file sets the time unit. Every ASAP7 file is in ps.
foreach lib $liberty_files {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# FILE LIST
# read_rtl takes no file list, so +incdir+, +define+ and -f lines are unpacked here.
proc read_list {path} {
  set channel [open $path]
  set words [regsub -all {//[^\n]*} [read $channel] {}]
  close $channel
  set options {}
  set files {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {[regexp {^\+incdir\+(.+)$} $word -> folders]} {
      foreach folder [split [string trimright $folders +] +] {
        lappend options -include $folder
      }
    } elseif {[regexp {^\+define\+(.+)$} $word -> names]} {
      foreach name [split [string trimright $names +] +] {
        lappend options -define $name
      }
    } elseif {$word eq "-f"} {
      incr index
      lassign [read_list [lindex $words $index]] more_options more_files
      lappend options {*}$more_options
      lappend files {*}$more_files
    } else {
      lappend files $word
    }
  }
  return [list $options $files]
}

# DESIGN
lassign [read_list $file_list] options files
read_rtl -top $top {*}$options {*}$files
set_reset_inputs rst_ni
set_design_rules -same_polarity
read_sdc $sdc

# BUILD
# Synthesis trades all spare time for area against its own estimate of the
# layout, while the reports below time the netlist with ideal clocks and wires
# by fan-out alone, wide nets unbuffered, against the full clock of the SDC.
# It therefore builds for 90% of the period by that estimate, and leaves the
# rest of the period to what the estimate does not see. The SDC is read as
# given, and the reports time against it.
set_layout_estimate -figures {aim 0.9}
synthesize -effort high -stages $out_dir/stages

# REPORTS
# Every report times against the SDC clock, even where a missed clock made
# synthesis aim at a longer period.
set report [open $out_dir/summary.rpt w]
puts $report "worst_setup_slack_ps [format %.1f [worst_slack -max -as_given]]"
puts $report "total_negative_slack_ps [format %.1f [total_negative_slack -max -as_given]]"
close $report
report_results > $out_dir/results.rpt
report_checks -path_count 10 -as_given > $out_dir/worst_paths.rpt
report_checks -path_count 1000 -format end -as_given > $out_dir/endpoints.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt

# NETLIST
write_netlist -flat $out_dir/$top.v

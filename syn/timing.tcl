source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Slew and capacitance repair, as the flow does before placement, so that a
# minimum-size gate driving a wide enable is not counted as logic depth. Without
# placement it only sizes gates and inserts no buffer, so a net with many loads is
# timed unbuffered. The netlist is not written back.
repair_design

set design $::env(DESIGN_NAME)
set report $::env(REPORTS_DIR)/hf_timing.rpt
set summary $::env(REPORTS_DIR)/hf_summary.txt
file delete -force $report $summary

# cell and macro counts
set cell_count 0
set macro_count 0
foreach inst [[ord::get_db_block] getInsts] {
  incr cell_count
  if { [[$inst getMaster] isBlock] } {
    incr macro_count
  }
}
if { $cell_count == 0 } {
  error "$design has no cells"
}

# setup problems make the slack figures meaningless
check_setup -verbose -no_clock -unconstrained_endpoints -loops -no_input_delay -no_output_delay > $report.setup
if { [file size $report.setup] != 0 } {
  error "check_setup reported problems for $design, see $report.setup"
}

# Paths from rst_n are timed with all others. Their worst setup and hold slack per
# corner are also given apart, as the reset columns of the summary row.
set reset_row {}
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    set reset_paths [find_timing_paths -scenes $corner -path_delay $min_max -from [get_ports rst_n]]
    if { [llength $reset_paths] == 0 } {
      error "no timed path from rst_n at $corner"
    }
    lappend reset_row [format %.1f [get_property [lindex $reset_paths 0] slack]]
  }
}

# worst slack and total negative slack per corner, setup then hold
set row [list $design $cell_count $macro_count]
set worst_paths {}
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  if { $scene == "NULL" } {
    error "corner $corner not defined"
  }
  foreach min_max {max min} {
    lappend row [sta::format_time [sta::worst_slack_scene $scene $min_max] 1]
    lappend row [sta::format_time [sta::total_negative_slack_scene_cmd $scene $min_max] 1]

    set channel [open $report a]
    puts $channel "\n$corner $min_max\n"
    close $channel
    report_checks -scenes $corner -path_delay $min_max -group_path_count 3 \
      -format summary >> $report
    report_checks -scenes $corner -path_delay $min_max -format full_clock \
      -fields {fanout input_pin} -digits 1 >> $report
    report_checks -scenes $corner -path_delay $min_max -from [get_ports rst_n] \
      -format full_clock -fields {fanout input_pin} -digits 1 >> $report

    if { $corner == "WC" && $min_max == "max" } {
      foreach path_end [find_timing_paths -scenes $corner -path_delay max -group_path_count 3] {
        lappend worst_paths [list [format %.1f [get_property $path_end slack]] \
          [get_full_name [get_property $path_end startpoint]] \
          [get_full_name [get_property $path_end endpoint]]]
      }
    }
  }
}

# worst setup slack per unit, named by up to three levels of instances
proc unit_of { pin_name } {
  set parts {}
  foreach part [split [regsub {/[^/]*$} $pin_name ""] "/."] {
    if { ![string match "u_*" $part] || [llength $parts] == 3 } {
      break
    }
    lappend parts $part
  }
  if { $parts == {} } {
    return "(top)"
  }
  return [join $parts "/"]
}

set channel [open $::env(REPORTS_DIR)/hf_units.txt w]
puts $channel "unit corner worst_setup_ps failing_endpoints"
foreach corner $::env(CORNERS) {
  set worst [dict create]
  set failing [dict create]
  foreach path_end [find_timing_paths -scenes $corner -path_delay max \
                      -group_path_count 1000000 -endpoint_path_count 1] {
    set unit [unit_of [get_full_name [get_property $path_end endpoint]]]
    set slack [get_property $path_end slack]
    if { ![dict exists $worst $unit] || $slack < [dict get $worst $unit] } {
      dict set worst $unit $slack
    }
    if { $slack < 0 } {
      dict incr failing $unit
    } elseif { ![dict exists $failing $unit] } {
      dict set failing $unit 0
    }
  }
  foreach unit [lsort [dict keys $worst]] {
    puts $channel [format "%s %s %.1f %d" $unit $corner \
      [dict get $worst $unit] [dict get $failing $unit]]
  }
}
close $channel

set channel [open $summary w]
puts $channel [concat $row $reset_row]
foreach path $worst_paths {
  puts $channel "  $path"
}
close $channel
puts "summary: $row"

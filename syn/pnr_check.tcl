source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set design $::env(DESIGN_NAME)
set row_file $::env(REPORTS_DIR)/hf_pnr_row.txt
set report $::env(REPORTS_DIR)/hf_pnr_timing.rpt
file delete -force $row_file $report

# parasitics of the routed wires, as extracted by the final stage
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

# cells of the netlist and macros, without fill, tap and other physical-only cells
set block [ord::get_db_block]
set physical_only [find_physical_only_masters]
set cell_count 0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macro_count
  } elseif { [lsearch -exact $physical_only [$master getName]] < 0 } {
    incr cell_count
  }
}
set die [$block getDieArea]
set units [$block getDbUnitsPerMicron]
set die_size [format "%.0fx%.0f" [expr {double([$die dx]) / $units}] [expr {double([$die dy]) / $units}]]

# every signal net with more than one pin carries wires
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] != "SIGNAL" && [$net getSigType] != "CLOCK" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
if { ![design_is_routed] } {
  puts "design_is_routed reports open nets"
  incr unrouted
}

# violations left by the last pass of the detailed router
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_file] } {
  error "no detailed-route violation report $drc_file"
}
set channel [open $drc_file r]
set drc_count [regexp -all -line {^\s*violation type:} [read $channel]]
close $channel

# worst setup and hold slack per corner
set row [list $design $cell_count $macro_count $die_size]
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  if { $scene == "NULL" } {
    error "corner $corner not defined"
  }
  foreach min_max {max min} {
    set paths [find_timing_paths -scenes $corner -path_delay $min_max]
    if { [llength $paths] == 0 } {
      error "no timed path at $corner $min_max"
    }
    lappend row [format %.1f [get_property [lindex $paths 0] slack]]

    set channel [open $report a]
    puts $channel "\n$corner $min_max\n"
    close $channel
    report_checks -scenes $corner -path_delay $min_max -group_path_count 5 \
      -format summary >> $report
    report_checks -scenes $corner -path_delay $min_max -format full_clock \
      -fields {fanout input_pin} -digits 1 >> $report
  }
}
lappend row $drc_count $unrouted

# worst setup path at WC
set worst [lindex [find_timing_paths -scenes WC -path_delay max] 0]
lappend row [get_full_name [get_property $worst startpoint]] \
  [get_full_name [get_property $worst endpoint]]

set channel [open $row_file w]
puts $channel $row
close $channel
puts "pnr row: $row"

# syn/pnr_sta.tcl: timing and routing figures of one routed unit at one corner (make pnr).
# Run by syn/run_pnr.sh through the stock flow's "run" target, which exports the flow's
# variables; EHN_CORNER (WC or BC) selects the corner's liberty files and EHN_STA_OUT names the
# report. Reads the finished database 6_final.odb, its SDC 6_final.sdc and the parasitics the
# flow extracted from the routed wires (6_final.spef); clocks are propagated through the built
# clock tree. EHN_STA_OUT holds "key value" lines read by syn/pnr_report.py and ends with "end".

foreach var {EHN_CORNER EHN_STA_OUT RESULTS_DIR} {
  if {![info exists ::env($var)]} {
    error "pnr_sta.tcl: $var is not set"
  }
}
set corner $::env(EHN_CORNER)
foreach file {6_final.odb 6_final.sdc 6_final.spef} {
  if {![file exists $::env(RESULTS_DIR)/$file]} {
    error "pnr_sta.tcl: no $::env(RESULTS_DIR)/$file"
  }
}

foreach lib $::env(${corner}_LIB_FILES) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(RESULTS_DIR)/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Slack in ps (the Tcl API returns seconds).
proc ehn_ps {seconds} {
  return [format %.1f [expr {$seconds * 1e12}]]
}

# Signal nets that connect two or more pins and carry no routed wire.
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Cells (standard cells and macros, not fillers or tap cells), their area and the core's
# utilization, in um2.
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match CORE_SPACER* $type] || [string match CORE_WELLTAP* $type] ||
      [string match *ENDCAP* $type]} {
    continue
  }
  incr cells
  if {[string match BLOCK* $type]} {
    incr macros
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]

set fh [open $::env(EHN_STA_OUT) w]
puts $fh "cells $cells"
puts $fh "macros $macros"
puts $fh "cell_area_um2 [format %.1f [expr {$cell_area / $dbu / $dbu}]]"
puts $fh "utilization_pct [format %.1f [expr {100.0 * $cell_area / $core_area}]]"
puts $fh "corner $corner"
puts $fh "setup_wns [ehn_ps [sta::worst_slack_cmd max]]"
puts $fh "setup_tns [ehn_ps [sta::total_negative_slack_cmd max]]"
puts $fh "hold_wns [ehn_ps [sta::worst_slack_cmd min]]"
puts $fh "hold_tns [ehn_ps [sta::total_negative_slack_cmd min]]"
puts $fh "signal_nets $nets"
puts $fh "unrouted_nets $unrouted"
puts $fh "end"
close $fh
report_checks -path_delay max -group_path_count 3 -format full_clock_expanded \
  > $::env(EHN_STA_OUT).txt
report_checks -path_delay min -group_path_count 3 -format full_clock_expanded \
  >> $::env(EHN_STA_OUT).txt

# syn/sta.tcl: timing of the synthesized netlist at one corner, before placement.
# Run by syn/run_synth.sh through the stock flow's "run" target, which exports the flow's
# variables; EHN_CORNER (WC or BC) selects the corner and EHN_STA_OUT names the report.
# Reads the corner's liberty files ($EHN_CORNER_LIB_FILES: standard cells and macros), the
# LEFs, the netlist 1_2_yosys.v and syn/constraints.sdc with ehn_pre_place set (no timing to
# asynchronous set and clear pins: the reset nets are not buffered yet). Clocks are ideal and
# nets have no wire load (nothing is placed): these are gate delays with pin loads only.
# EHN_STA_OUT holds "key value" lines read by syn/report.py and ends with the line "end";
# EHN_STA_OUT.txt holds the full path reports, EHN_STA_OUT.check the check_setup findings.

foreach var {EHN_CORNER EHN_STA_OUT RESULTS_DIR DESIGN_NAME TECH_LEF SC_LEF SDC_FILE} {
  if {![info exists ::env($var)]} {
    error "sta.tcl: $var is not set"
  }
}
set corner $::env(EHN_CORNER)
set out_file $::env(EHN_STA_OUT)
set n_paths 10

if {[info exists ::env(PLATFORM_TCL)] && [file exists $::env(PLATFORM_TCL)]} {
  source $::env(PLATFORM_TCL)
}
foreach lib $::env(${corner}_LIB_FILES) {
  read_liberty $lib
}
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
if {[info exists ::env(ADDITIONAL_LEFS)]} {
  foreach lef $::env(ADDITIONAL_LEFS) {
    read_lef $lef
  }
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)

set ::ehn_pre_place 1
read_sdc $::env(SDC_FILE)

# Slack in ps (the Tcl API returns seconds).
proc ehn_ps {seconds} {
  return [format %.1f [expr {$seconds * 1e12}]]
}

# Combinational cells on a path, buffers included: instance output pins after the launch.
proc ehn_levels {path_end} {
  set points [get_property $path_end points]
  set levels 0
  foreach point $points {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  # A register start point contributes its own clock-to-output arc.
  set first_pin [get_property [lindex $points 0] pin]
  if {![get_property $first_pin is_port]} {
    incr levels -1
  }
  return $levels
}

proc ehn_gcd {a b} {
  while {$b != 0} {
    set t [expr {$a % $b}]
    set a $b
    set b $t
  }
  return $a
}

proc ehn_path_lines {fh kind path_ends count} {
  set rank 0
  foreach path_end $path_ends {
    if {$rank >= $count} {
      break
    }
    incr rank
    set slack [format %.1f [get_property $path_end slack]]
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    puts $fh "path $kind $rank $slack [ehn_levels $path_end] $start $end"
  }
}

set fh [open $out_file.partial w]
puts $fh "corner $corner"
puts $fh "design $::env(DESIGN_NAME)"
set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_name $clock]
}
puts $fh "clocks [lsort $clock_names]"
puts $fh "async_pins_excluded [llength [all_registers -async_pins]]"

# Unclocked flops, unconstrained endpoints, ports without delays, loops: each is listed in
# EHN_STA_OUT.check and counted here (a path that is not timed is not in the slacks).
check_setup -verbose -unconstrained_endpoints -no_clock -no_input_delay -loops \
  -generated_clocks -multiple_clock > $out_file.check
set check_fh [open $out_file.check r]
set check_lines 0
foreach line [split [read $check_fh] "\n"] {
  if {[string trim $line] ne ""} {
    incr check_lines
  }
}
close $check_fh
puts $fh "check_setup_lines $check_lines"

puts $fh "setup_wns [ehn_ps [sta::worst_slack_cmd max]]"
puts $fh "setup_tns [ehn_ps [sta::total_negative_slack_cmd max]]"
puts $fh "hold_wns [ehn_ps [sta::worst_slack_cmd min]]"
puts $fh "hold_tns [ehn_ps [sta::total_negative_slack_cmd min]]"

# Worst setup slack per capture clock (each clock is its own path group).
foreach name [lsort $clock_names] {
  set path_ends [find_timing_paths -path_delay max -path_group $name -group_path_count 1]
  if {[llength $path_ends] == 0} {
    puts $fh "clock_setup_wns $name none"
  } else {
    puts $fh "clock_setup_wns $name [format %.1f [get_property [lindex $path_ends 0] slack]]"
  }
}

# Worst paths, one per endpoint, over all path groups. A find_timing_paths result is only
# valid until the next search, so each is written out at once.
set path_ends [find_timing_paths -path_delay max -group_path_count $n_paths \
  -endpoint_path_count 1 -sort_by_slack]
ehn_path_lines $fh setup $path_ends $n_paths
set path_ends [find_timing_paths -path_delay min -group_path_count $n_paths \
  -endpoint_path_count 1 -sort_by_slack]
ehn_path_lines $fh hold $path_ends $n_paths

# Setup by unit: registers grouped by the top-level instance their flattened name starts with
# (names without a hierarchy prefix go to "(top)"); output ports form "(ports)". Each line
# gives the register count, the worst slack, the failing endpoints (up to 100,000) and the
# worst path.
set unit_cells [dict create]
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  set dot [string first . $name]
  if {$dot < 0} {
    set unit "(top)"
  } else {
    set unit [string range $name 0 [expr {$dot - 1}]]
  }
  dict lappend unit_cells $unit $cell
}
dict set unit_cells "(ports)" [all_outputs]
foreach unit [lsort [dict keys $unit_cells]] {
  set targets [dict get $unit_cells $unit]
  set fails [llength [find_timing_paths -path_delay max -to $targets -slack_max 0 \
    -group_path_count 100000 -endpoint_path_count 1]]
  set path_ends [find_timing_paths -path_delay max -to $targets -group_path_count 1]
  if {[llength $path_ends] == 0} {
    puts $fh "unit_setup $unit [llength $targets] none"
  } else {
    set path_end [lindex $path_ends 0]
    puts $fh "unit_setup $unit [llength $targets] $fails\
      [format %.1f [get_property $path_end slack]] [ehn_levels $path_end]\
      [get_full_name [get_property $path_end startpoint]]\
      [get_full_name [get_property $path_end endpoint]]"
  }
}

# Clock-domain crossings: the SDC bounds each ehn_cdc_rr word path by one destination period
# (set_max_delay) and cuts only the synchronizers' first flops, so every other path
# between the clocks is timed at the clocks' tightest edge pair. Per direction: the number of
# timed paths and the worst one (its slack is against the max-delay bound for a word path).
if {[llength $clock_names] == 2} {
  foreach {src dst} {apb_pclk clk clk apb_pclk} {
    set path_ends [find_timing_paths -from [get_clocks $src] -to [get_clocks $dst] \
      -path_delay max -group_path_count 1000 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $path_ends] == 0} {
      puts $fh "cdc $src $dst 0 none"
    } else {
      set path_end [lindex $path_ends 0]
      puts $fh "cdc $src $dst [llength $path_ends]\
        [format %.1f [get_property $path_end slack]] [ehn_levels $path_end]\
        [get_full_name [get_property $path_end startpoint]]\
        [get_full_name [get_property $path_end endpoint]]"
    }
  }
}

report_checks -path_delay max -group_path_count $n_paths -endpoint_path_count 1 \
  -sort_by_slack -fields {fanout capacitance slew} -digits 1 > $out_file.txt
report_checks -path_delay min -group_path_count $n_paths -endpoint_path_count 1 \
  -sort_by_slack -digits 1 >> $out_file.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $out_file.txt

puts $fh "end"
close $fh
file rename -force $out_file.partial $out_file

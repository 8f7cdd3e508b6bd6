# Ermine-HN timing constraints, ASAP7. Times in ps and loads in fF (the units of the ASAP7
# standard-cell liberty files, which are read first).
# One SDC for every stage and for every top: ehn_top, or one unit synthesized as the top from
# the same settings. Ports named apb_* belong to the APB clock, every other port to the core
# clock. The clock periods are the requirements' figures and are never relaxed: a failing path
# is fixed in the RTL.

# The flow takes the synthesis (ABC) delay target from the first "set clk_period" line.
set clk_period 2000
set apb_period 10000

# -----------------------------------------------------------------------------------------
# Clocks: core 500 MHz, APB 100 MHz. Ideal before clock-tree synthesis.
# -----------------------------------------------------------------------------------------
create_clock -name clk -period $clk_period [get_ports clk]
set ehn_has_apb [llength [get_ports -quiet apb_pclk]]
if {$ehn_has_apb} {
  create_clock -name apb_pclk -period $apb_period [get_ports apb_pclk]
}

# Exception: clk and apb_pclk are asynchronous, so no path between them is timed.
# Reason: every crossing goes through ehn_cdc_hs inside the register block (APB request to
# the core register file, response back). Its request and acknowledge bits cross through
# two-flop synchronizers (ehn_sync), whose first flop is the only flop on those bits that
# samples the other clock; the payload register is held from before its request toggles until
# the acknowledge has returned, so its value is stable for at least one destination cycle
# before the destination uses it. ehn_cdc_hs asks for a bound of one destination period on
# the payload paths: the clock groups cut those paths too, so syn/sta.tcl reports them with
# the groups removed (not a METRIC; see doc/synthesis.rst).
if {$ehn_has_apb} {
  set_clock_groups -asynchronous -name ehn_core_apb \
    -group [get_clocks clk] -group [get_clocks apb_pclk]
}

# -----------------------------------------------------------------------------------------
# Ports: input and output delays, drive and load
# -----------------------------------------------------------------------------------------
# Each port is taken as one end of a link to a neighbouring block on the same clock that
# registers its own end (the interconnect side of a coherent link, an AXI4 slave or master,
# the APB bridge). The neighbour's side of the cycle, clock-to-output and wire for an input,
# wire and setup for an output, is budgeted at 30 percent of the period of the port's clock
# (600 ps at clk, 3,000 ps at apb_pclk); the home node keeps the other 70 percent for its
# logic between the port and its first or last register. The minimum delays are 0: the
# neighbour is assumed to have no hold margin of its own, the pessimistic case for hold.
set io_frac 0.3
set ehn_core_in  {}
set ehn_core_out {}
set ehn_apb_in   {}
set ehn_apb_out  {}
foreach port [all_inputs -no_clocks] {
  if {[string match apb_* [get_full_name $port]] && $ehn_has_apb} {
    lappend ehn_apb_in $port
  } else {
    lappend ehn_core_in $port
  }
}
foreach port [all_outputs] {
  if {[string match apb_* [get_full_name $port]] && $ehn_has_apb} {
    lappend ehn_apb_out $port
  } else {
    lappend ehn_core_out $port
  }
}

if {[llength $ehn_core_in]} {
  set_input_delay -max [expr {$io_frac * $clk_period}] -clock clk $ehn_core_in
  set_input_delay -min 0 -clock clk $ehn_core_in
}
if {[llength $ehn_core_out]} {
  set_output_delay -max [expr {$io_frac * $clk_period}] -clock clk $ehn_core_out
  set_output_delay -min 0 -clock clk $ehn_core_out
}
if {[llength $ehn_apb_in]} {
  set_input_delay -max [expr {$io_frac * $apb_period}] -clock apb_pclk $ehn_apb_in
  set_input_delay -min 0 -clock apb_pclk $ehn_apb_in
}
if {[llength $ehn_apb_out]} {
  set_output_delay -max [expr {$io_frac * $apb_period}] -clock apb_pclk $ehn_apb_out
  set_output_delay -min 0 -clock apb_pclk $ehn_apb_out
}

# Inputs are driven by an X2 buffer; each output drives four X2 buffer inputs (the flow's own
# synthesis load, ABC_LOAD_IN_FF for ASAP7).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]

# -----------------------------------------------------------------------------------------
# Resets
# -----------------------------------------------------------------------------------------
# rst_n and apb_presetn assert asynchronously; ehn_rst_sync releases each synchronously to
# its clock, and every other flop's asynchronous clear is on a synchronized reset. Their
# recovery and removal checks belong to the layout flow, after placement, where the reset
# nets are buffered and have wires.
#
# Exception (before placement only, set by syn/sta.tcl through ehn_pre_place): no timing to
# the asynchronous set and clear pins. Reason: before placement each reset net is one
# unbuffered net driving every flop of its domain (thousands of pins), so its recovery and
# removal figures are those of an unbuffered net, not of the design. Paths to data pins are
# still timed, including any through a reset net.
if {[info exists ::ehn_pre_place] && $::ehn_pre_place} {
  set_false_path -to [all_registers -async_pins]
}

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

# Clock-domain crossings. clk and apb_pclk are asynchronous; the only paths between them are
# those of the register block's request/response crossing (ehn_cdc_rr, instance u_cdc): eight
# levels through two-flop synchronizers (ehn_sync: u_req_sync carries the request and the APB
# side's up flag, phase and toggle into clk, u_ack_sync the acknowledge, the core side's up
# flag, mirror and running flag into apb_pclk; each side decides only from its synchronized
# copies, and no flop is read raw across the domains except the two words) and two words, each
# a register of its source side held while the other side reads it (rr_req_word_q, read by the
# core side; rr_dst_word_q, read by the APB side). No clock-group cut is set, so that any other
# path between the clocks stays timed (and fails) instead of being hidden.
# Exception 1: no timing into the first flop of each synchronizer (sync_meta_q) from the other
# clock. Reason: that flop samples an asynchronous level by design; only its metastability
# settling into the second flop matters, which is a same-clock path and stays timed.
# Exception 2: each word, from its source register to the destination clock's flops, is bounded
# by one destination period as a maximum delay (ehn_cdc_rr asks for it): the word is stable for
# at least one destination cycle before the destination reads it, so the layout must deliver it
# within that period, whatever the phase of the two clocks.
# The cell patterns match the flattened names, of ehn_top (u_regs.u_cdc...) and of ehn_regs
# synthesized as the top (u_cdc...), and the hierarchical ones of the per-unit count
# (u_cdc/...).
# ehn_cdc_cells: the cells of one crossing instance whose names, below that instance, match
# one of the tails given. Synthesis flattens the crossing into names with '.' (the flat
# netlist: u_regs.u_cdc.rr_req_word_q...) or keeps it as a module holding such names (the
# per-unit count: u_cdc/u_req_sync.sync_meta_q...); -hierarchical matches each level's
# own names, so the candidates are taken by tail and kept by their full name.
proc ehn_cdc_cells {xing tails} {
  set cells {}
  foreach tail $tails {
    foreach cell [get_cells -quiet -hierarchical "*$tail*"] {
      set name [get_full_name $cell]
      if {[string match "*$xing.$tail*" $name] || [string match "*$xing/$tail*" $name]} {
        lappend cells $cell
      }
    }
  }
  return $cells
}

if {$ehn_has_apb} {
  set ehn_req_meta [ehn_cdc_cells u_cdc {u_req_sync.sync_meta_q}]
  set ehn_ack_meta [ehn_cdc_cells u_cdc {u_ack_sync.sync_meta_q}]
  # The word flops keep the name of the register or of the output it drives, as synthesis
  # names them.
  set ehn_req_word [ehn_cdc_cells u_cdc {rr_req_word_q dst_req_data_o}]
  set ehn_rsp_word [ehn_cdc_cells u_cdc {rr_dst_word_q}]
  foreach {name cells} [list req_sync $ehn_req_meta ack_sync $ehn_ack_meta \
                          req_word $ehn_req_word rsp_word $ehn_rsp_word] {
    if {[llength $cells] == 0} {
      error "constraints.sdc: no cells found for the crossing's $name"
    }
  }
  set_false_path -from [get_clocks apb_pclk] -to $ehn_req_meta
  set_false_path -from [get_clocks clk] -to $ehn_ack_meta
  set_max_delay $clk_period -from $ehn_req_word -to [get_clocks clk]
  set_max_delay $apb_period -from $ehn_rsp_word -to [get_clocks apb_pclk]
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

# Exceptions for the reset synchronizers (every stage). Each reset synchronizer
# (ehn_rst_sync: rst_meta_q, rst_out_q, both cleared asynchronously by its input, rst_meta_q's D
# tied high; synthesis may name rst_out_q after the output it drives, rst_n_o) takes an asynchronous input on the clear pins of its two flops; the release reaches
# the rest of its domain only through rst_out_q, two edges of its own clock later. A recovery or
# removal check of that input against the synchronizer's clock times an event that the
# synchronizer makes harmless (a probe of the layout found a failing removal check from
# apb_presetn into the APB reset synchronizer, -25 ps at WC). Each exception below is cut only
# to the synchronizer's own flops; the synchronizers' outputs, which drive every other flop's
# clear, stay timed after placement, and so does any other path from the same source.
# Reset exception 1 (ehn_top): rst_n into u_core_rst_sync. Reason: rst_n is the integrator's
# asynchronous core reset; it drives only that synchronizer's clear pins.
# Reset exception 2 (ehn_top): apb_presetn into u_apb_rst_sync, for the same reason on the APB
# clock.
# No reset crosses between the domains: each side of the register block's crossing resets with
# its own domain's reset only, and learns of the other side's reset through the crossing's
# synchronized alive levels (exception 1 above).
# In a unit synthesized as the top without these instances, rst_n drives the unit's flops
# directly and keeps its checks.
if {[llength [get_ports -quiet apb_presetn]] && [llength [get_ports -quiet rst_n]]} {
  set ehn_core_rst_sync [ehn_cdc_cells u_core_rst_sync {rst_meta_q rst_out_q rst_n_o}]
  set ehn_apb_rst_sync [ehn_cdc_cells u_apb_rst_sync {rst_meta_q rst_out_q rst_n_o}]
  foreach {name cells} [list u_core_rst_sync $ehn_core_rst_sync u_apb_rst_sync $ehn_apb_rst_sync] {
    if {[llength $cells] == 0} {
      error "constraints.sdc: no cells found for the reset synchronizer $name"
    }
  }
  set_false_path -from [get_ports rst_n] -to $ehn_core_rst_sync
  set_false_path -from [get_ports apb_presetn] -to $ehn_apb_rst_sync
}

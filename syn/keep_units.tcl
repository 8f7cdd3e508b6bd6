# syn/keep_units.tcl: for the hierarchical cell count of make synth, marks the units of the top
# keep_hierarchy, so that the stock flow's synthesis (flatten) leaves them as modules and its
# statistics give cells and area per unit. Sourced by the flow's canonicalize step through
# SYNTH_CANONICALIZE_TCL, only in the run for that count: the timed netlist stays flat.
# Units: every instance of the top ($DESIGN_NAME), also inside generate blocks, and the deeper
# instances named in EHN_HIER_SUBUNITS (paths below the top, e.g. u_sf.u_store). yosys-slang
# names each instance's module "definition$top.path". Finding no unit, or not finding a named
# sub-unit, is an error.

set top $::env(DESIGN_NAME)
set subunits {}
if {[info exists ::env(EHN_HIER_SUBUNITS)]} {
  set subunits $::env(EHN_HIER_SUBUNITS)
}

set prefix "\$$top."
set kept {}
foreach line [split [tee -q -s result.string ls] "\n"] {
  set name [string trim $line]
  set at [string first $prefix $name]
  if {$at < 0} {
    continue
  }
  set path [string range $name [expr {$at + [string length $prefix]}] end]
  if {[regexp {^(g_[^.]*\.)*u_[^.]+$} $path] || [lsearch -exact $subunits $path] >= 0} {
    # A selection pattern treats brackets as a character class: match them with '?'.
    setattr -mod -set keep_hierarchy 1 [string map {[ ? ] ?} $name]
    lappend kept $path
    puts "keep_units: $path ($name)"
  }
}

if {[llength $kept] == 0} {
  error "keep_units.tcl: no unit instance found under $top"
}
foreach path $subunits {
  if {[lsearch -exact $kept $path] < 0} {
    error "keep_units.tcl: sub-unit $path not found under $top"
  }
}

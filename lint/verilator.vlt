`verilator_config
// Lint waivers of the Verilator run, each with its reason.
//
// UNUSEDPARAM inside rtl/include/ehn_defs.vh and rtl/include/ehn_regmap.vh: every module
// includes the whole file and uses a few of its names. The waiver is written as a
// lint_off/lint_on pair inside those two files, because a -file rule here matches the
// including module's file, which would hide unused parameters of the modules themselves.

// ehn_top collects the signals whose consumers are not built yet (snoop issue and
// collection, I/O bridge, safety manager) into one wire; it is unused until those units
// exist, and each of them removes its signals from it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ehn_top.v" -match "*top_unused_not_built*"

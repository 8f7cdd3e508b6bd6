`verilator_config
// Lint waivers of the Verilator run, each with its reason.
//
// UNUSEDPARAM inside rtl/include/ehn_defs.vh and rtl/include/ehn_regmap.vh: every module
// includes the whole file and uses a few of its names. The waiver is written as a
// lint_off/lint_on pair inside those two files, because a -file rule here matches the
// including module's file, which would hide unused parameters of the modules themselves.

// ehn_top collects into one wire (top_unused_not_built; its name is older than the units,
// which are all built) unit outputs that nothing in ehn_top reads, so that lint still
// reports every other unused signal: the protocol engine's directory-error event
// (flt_dir_*: the safety manager's record stage takes the snoop filter's lookup records
// instead), the ingress's and the RSP intake's fault events ORed over ports
// (ing_flt_parity, ing_flt_illegal, crsp_flt_parity, crsp_flt_illegal: the record stage
// takes the per-port events) and the memory interface's OR of its fault events
// (mi_flt_mem_resp: the record stage takes the per-port R and B events). These outputs are
// to be removed from the units. The wire also holds unit outputs whose receivers are built
// but not yet connected in ehn_top (directory-fault events and status outputs for the fault
// collector and the register block; the comment above the wire lists them): each leaves it
// when ehn_top connects it, and the wire and this waiver go with the last one.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ehn_top.v" -match "*top_unused_not_built*"

#!/usr/bin/env bash
# make pnr: layout of a configuration unit by unit with the stock OpenROAD flow (ASAP7).
# 1. The hierarchical synthesis of make synth (syn/keep_units.tcl keeps every unit of ehn_top a
#    module of its own), always from scratch.
# 2. syn/pnr_split.py writes each unit's netlist; a repeated unit is laid out once; a unit over
#    EHN_PNR_MAX_CELLS cells (default 50,000) is listed and not laid out.
# 3. Each unit as the top, from its netlist, the one flow config (syn/config.mk) and the one SDC:
#    floorplan, placement, clock-tree synthesis, routing and the final reports; then
#    syn/pnr_sta.tcl at WC and BC on the routed database with the extracted parasitics.
# 4. syn/pnr_report.py: the per-unit table and the METRIC lines.
# Usage: bash syn/run_pnr.sh CONFIG   (make pnr runs it for edge-pair, the requirements' choice)
# EHN_PNR_UNITS: names (from build/pnr/CONFIG/units/units.txt) to lay out, in that order; default
# every unit. EHN_PNR_REUSE_SYNTH=1 keeps a hierarchical netlist already there.
# EHN_PNR_JOBS: units laid out at a time (default 1); NUM_CORES: threads of each flow run.
# Everything is written to build/pnr/CONFIG/. Exit status: 0 when every target is met, 1 when a
# target is missed or a unit is not laid out, 2 when a step fails or a report is missing.
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 CONFIG" >&2
  exit 2
fi
config=$1
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/pnr/$config
py=${PYTHON:-$root/build/venv/bin/python}
max_cells=${EHN_PNR_MAX_CELLS:-50000}
jobs=${EHN_PNR_JOBS:-1}

fail() {
  echo "pnr: FAILED: $*" >&2
  exit 2
}

[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set (the OpenROAD flow folder)"
[ -f "$FLOW_HOME/Makefile" ] || fail "no $FLOW_HOME/Makefile"
[ -f "$root/rtl/top/configs/$config.f" ] || fail "no configuration $config"
[ -x "$py" ] || py=$(command -v python3) || fail "no Python"
mkdir -p "$work"

flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$root/syn/config.mk"
  "EHN_CONFIG=$config")
if [ -n "${NUM_CORES:-}" ]; then
  flow+=("NUM_CORES=$NUM_CORES")
fi

netlist=$work/results/asap7/ehn_top/hier/1_2_yosys.v
if [ "${EHN_PNR_REUSE_SYNTH:-0}" = 1 ] && [ -f "$netlist" ]; then
  echo "== pnr $config: reusing the hierarchical netlist $netlist (EHN_PNR_REUSE_SYNTH=1)"
else
  echo "== pnr $config: hierarchical synthesis (log $work/synth_hier.log)"
  hier=("${flow[@]}" "WORK_HOME=$work" FLOW_VARIANT=hier
    "SYNTH_CANONICALIZE_TCL=$root/syn/keep_units.tcl" "EHN_HIER_SUBUNITS=")
  { "${hier[@]}" clean_synth && "${hier[@]}" synth; } > "$work/synth_hier.log" 2>&1 ||
    { tail -n 40 "$work/synth_hier.log" >&2; fail "hierarchical synthesis"; }
fi
[ -f "$netlist" ] || fail "no netlist $netlist"

echo "== pnr $config: units (at most $max_cells cells laid out)"
"$py" "$root/syn/pnr_split.py" --netlist "$netlist" --top ehn_top --out "$work/units" \
  --max-cells "$max_cells" || fail "splitting the netlist into units"

# Per-unit placement settings: syn/pnr_units.txt, "name utilization density", else the defaults.
settings() {
  local name=$1
  local line
  line=$(grep -E "^$name[[:space:]]" "$root/syn/pnr_units.txt" 2>/dev/null || true)
  if [ -n "$line" ]; then
    echo "${line#* }"
  else
    echo "40 0.60"
  fi
}

# One unit through the flow, then the post-route timing at both corners.
layout() {
  local name=$1
  local dir=$work/u/$name
  local util density
  read -r util density <<< "$(settings "$name")"
  mkdir -p "$dir"
  local unit=("${flow[@]}" "WORK_HOME=$dir" "EHN_TOP=$name" FLOW_VARIANT=base
    "SYNTH_NETLIST_FILES=$work/units/$name.v" "CORE_UTILIZATION=$util"
    "PLACE_DENSITY=$density")
  local start
  start=$(date +%s)
  rm -f "$dir"/sta_*.rpt
  if ! { "${unit[@]}" clean_all && "${unit[@]}" finish; } > "$dir/flow.log" 2>&1; then
    echo "unit $name: flow failed after $(( $(date +%s) - start )) s (log $dir/flow.log)"
    return 0
  fi
  for corner in WC BC; do
    "${unit[@]}" run "RUN_SCRIPT=$root/syn/pnr_sta.tcl" "RUN_LOG_NAME_STEM=pnr_sta_$corner" \
      "EHN_CORNER=$corner" "EHN_STA_OUT=$dir/sta_$corner.rpt" > "$dir/sta_$corner.log" 2>&1 ||
      echo "unit $name: timing at $corner failed (log $dir/sta_$corner.log)"
  done
  echo "$(( $(date +%s) - start ))" > "$dir/seconds.txt"
  echo "unit $name: flow done in $(cat "$dir/seconds.txt") s"
}

# The units to lay out: those of EHN_PNR_UNITS in its order, else every unit in the list's order.
selected=()
while read -r name _ _ state; do
  if [ "$state" = layout ] && [ -z "${EHN_PNR_UNITS:-}" ]; then
    selected+=("$name")
  fi
done < "$work/units/units.txt"
for name in ${EHN_PNR_UNITS:-}; do
  grep -qE "^$name [^ ]+ [0-9]+ layout$" "$work/units/units.txt" ||
    fail "EHN_PNR_UNITS names $name, which is not a unit to lay out (see $work/units/units.txt)"
  selected+=("$name")
done
[ ${#selected[@]} -gt 0 ] || fail "no unit selected for layout"

running=0
for name in "${selected[@]}"; do
  echo "== pnr $config: unit $name (log $work/u/$name/flow.log)"
  layout "$name" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n || true
    running=$((running - 1))
  fi
done
wait

echo "== pnr $config: summary"
"$py" "$root/syn/pnr_report.py" --units "$work/units/units.txt" --dir "$work/u" \
  --config "$config" ${EHN_PNR_UNITS:+--only "$EHN_PNR_UNITS"} | tee "$work/summary.txt"
exit "${PIPESTATUS[0]}"

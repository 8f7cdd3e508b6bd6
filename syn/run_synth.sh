#!/usr/bin/env bash
# make synth: synthesis of one configuration with the stock OpenROAD flow (ASAP7), then
# pre-placement timing at the WC and BC corners (syn/sta.tcl) and the summary (syn/report.py).
# Two synthesis runs of the same tree go side by side: the flat one (FLOW_VARIANT base) is timed
# and gives the totals; the hierarchical count (FLOW_VARIANT hier) keeps the top's units as
# modules (syn/keep_units.tcl) and gives cells and area per unit.
# Usage: bash syn/run_synth.sh CONFIG   (CONFIG names rtl/top/configs/CONFIG.f)
# One unit can be run as the top from the same settings and SDC by setting EHN_TOP (module),
# EHN_FLIST (its file list) and EHN_PARAMS_F (a file of -G lines). NUM_CORES, when set, is
# passed to the flow (default: the flow settings' nproc).
# Everything is written to build/syn/CONFIG/. Exit status: 0 when every target is met,
# 1 when a target is missed, 2 when a step fails or a report is missing or unreadable.
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 CONFIG" >&2
  exit 2
fi
config=$1
root=$(cd "$(dirname "$0")/.." && pwd)
top=${EHN_TOP:-ehn_top}
params_f=${EHN_PARAMS_F:-$root/rtl/top/configs/$config.f}
work=$root/build/syn/$config
py=${PYTHON:-$root/build/venv/bin/python}

fail() {
  echo "synth: FAILED: $*" >&2
  exit 2
}

[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set (the OpenROAD flow folder)"
[ -f "$FLOW_HOME/Makefile" ] || fail "no $FLOW_HOME/Makefile"
[ -f "$params_f" ] || fail "no parameter file $params_f"
[ -x "$py" ] || py=$(command -v python3) || fail "no Python"

mkdir -p "$work"
common=(make --no-print-directory -f "$FLOW_HOME/Makefile"
  "DESIGN_CONFIG=$root/syn/config.mk" "WORK_HOME=$work"
  "EHN_CONFIG=$config" "EHN_TOP=$top" "EHN_PARAMS_F=$params_f")
if [ -n "${EHN_FLIST:-}" ]; then
  common+=("EHN_FLIST=$EHN_FLIST")
fi
if [ -n "${NUM_CORES:-}" ]; then
  common+=("NUM_CORES=$NUM_CORES")
fi
flow=("${common[@]}" FLOW_VARIANT=base)
# Hierarchical count. Of ehn_top, the snoop filter's row store is a sub-unit of its own.
subunits=""
if [ "$top" = ehn_top ]; then
  subunits=u_sf.u_store
fi
hier=("${common[@]}" FLOW_VARIANT=hier "SYNTH_CANONICALIZE_TCL=$root/syn/keep_units.tcl"
  "EHN_HIER_SUBUNITS=${EHN_HIER_SUBUNITS-$subunits}")

results=$work/results/asap7/$top/base
reports=$work/reports/asap7/$top/base
logs=$work/logs/asap7/$top/base
hier_reports=$work/reports/asap7/$top/hier

# One synthesis run, always from scratch, so that the figures belong to the tree as it is now.
run_synth() {
  local log=$1
  shift
  "$@" clean_synth > "$log" 2>&1 || return 1
  "$@" synth >> "$log" 2>&1
}

echo "== synth $config ($top): stock flow synthesis, flat (log $work/synth.log) and" \
  "hierarchical count (log $work/synth_hier.log)"
start=$(date +%s)
run_synth "$work/synth.log" "${flow[@]}" &
flat_pid=$!
run_synth "$work/synth_hier.log" "${hier[@]}" &
hier_pid=$!
flat_rc=0
hier_rc=0
wait $flat_pid || flat_rc=$?
wait $hier_pid || hier_rc=$?
for run in "flat $flat_rc $work/synth.log" "hierarchical $hier_rc $work/synth_hier.log"; do
  read -r name rc log <<< "$run"
  if [ "$rc" -ne 0 ]; then
    # The memory check of the flow prints its table and the offending memories.
    grep -B2 -A30 "SYNTH_MEMORY_MAX_BITS" "$log" >&2 || true
    tail -n 40 "$log" >&2
    fail "$name synthesis (see $log and $work/logs/)"
  fi
done
[ -f "$results/1_2_yosys.v" ] || fail "no netlist $results/1_2_yosys.v"
[ -f "$hier_reports/synth_stat.txt" ] || fail "no statistics $hier_reports/synth_stat.txt"
echo "synthesis took $(( $(date +%s) - start )) s"

for corner in WC BC; do
  echo "== timing $corner (before placement), log $work/sta_$corner.log"
  rm -f "$work/sta_$corner.rpt" "$work/sta_$corner.rpt.partial" "$work/sta_$corner.rpt.txt"
  if ! "${flow[@]}" run "RUN_SCRIPT=$root/syn/sta.tcl" "RUN_LOG_NAME_STEM=sta_$corner" \
      "EHN_CORNER=$corner" "EHN_STA_OUT=$work/sta_$corner.rpt" > "$work/sta_$corner.log" 2>&1; then
    tail -n 40 "$work/sta_$corner.log" >&2
    fail "timing at $corner (see $work/sta_$corner.log)"
  fi
done

echo "== summary"
need_apb=()
if [ "$top" = ehn_top ]; then
  need_apb=(--need-apb)
fi
"$py" "$root/syn/report.py" --stat "$reports/synth_stat.txt" \
  --hier-stat "$hier_reports/synth_stat.txt" \
  --wc "$work/sta_WC.rpt" --bc "$work/sta_BC.rpt" "${need_apb[@]}" | tee "$work/summary.txt"

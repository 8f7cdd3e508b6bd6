#!/usr/bin/env bash
# make synth: synthesis of one configuration with the stock OpenROAD flow (ASAP7), then
# pre-placement timing at the WC and BC corners (syn/sta.tcl) and the summary (syn/report.py).
# Usage: bash syn/run_synth.sh CONFIG   (CONFIG names rtl/top/configs/CONFIG.f)
# One unit can be run as the top from the same settings and SDC by setting EHN_TOP (module),
# EHN_FLIST (its file list) and EHN_PARAMS_F (a file of -G lines).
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
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile"
  "DESIGN_CONFIG=$root/syn/config.mk" "WORK_HOME=$work" FLOW_VARIANT=base
  "EHN_CONFIG=$config" "EHN_TOP=$top" "EHN_PARAMS_F=$params_f")
if [ -n "${EHN_FLIST:-}" ]; then
  flow+=("EHN_FLIST=$EHN_FLIST")
fi

results=$work/results/asap7/$top/base
reports=$work/reports/asap7/$top/base
logs=$work/logs/asap7/$top/base

echo "== synth $config ($top): stock flow synthesis, log $work/synth.log"
start=$(date +%s)
# Always from scratch, so that the figures belong to the tree as it is now.
"${flow[@]}" clean_synth > "$work/synth.log" 2>&1 || fail "clean_synth (see $work/synth.log)"
if ! "${flow[@]}" synth >> "$work/synth.log" 2>&1; then
  # The memory check of the flow prints its table and the offending memories.
  grep -B2 -A30 "SYNTH_MEMORY_MAX_BITS" "$work/synth.log" >&2 || true
  tail -n 40 "$work/synth.log" >&2
  fail "synthesis (see $work/synth.log and $logs/)"
fi
[ -f "$results/1_2_yosys.v" ] || fail "no netlist $results/1_2_yosys.v"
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
  --wc "$work/sta_WC.rpt" --bc "$work/sta_BC.rpt" "${need_apb[@]}" | tee "$work/summary.txt"

#!/usr/bin/env bash
# Candidate lines for the deliberate test bugs (mutants): every RTL statement line of the units
# (an assignment or a condition) outside the technology wrappers, comments, reset values,
# reset branches and generate conditions (a parameter choice is not a run-time fault),
# as FILE:LINE:TEXT in file order. The draw (doc/test_plan.rst, "Deliberate test bugs") is
#   dv/mutants/candidates.sh | shuf --random-source=<(openssl enc -aes-256-ctr \
#     -pass pass:ermine-hn-mutants -nosalt </dev/zero 2>/dev/null)
# taken from the top, a row per line, until 15 control and 15 datapath lines are held.
set -euo pipefail
cd "$(dirname "$0")/../.."
find rtl -name '*.v' -not -path 'rtl/common/tech/*' | LC_ALL=C sort | while read -r f; do
  grep -nH -E '(^|[^=!<>])(=|<=)([^=]|$)|\bif \(|\?' "$f" \
    | grep -v -E '^[^:]+:[0-9]+:\s*//' \
    | grep -v -E '\b(localparam|parameter|input|output|inout)\b' \
    | grep -v -E '^[^:]+:[0-9]+:\s*for \(' \
    | grep -v -E "<= *(\{[^}]*\{1'b0\}\}|'0|[0-9]+'[bdh]0+|1'b[01]|\{[A-Z_0-9]+\{1'b0\}\});" \
    | grep -v -E '\$(display|error|fatal|warning|info|test)' \
    | grep -v -E 'begin *: *g_|if \(!rst_n[i]?\)' \
    || true
done

#!/usr/bin/env bash
set -euo pipefail
out=$1
log=$out/synth.log

# RUN CHECKS
# An SDC line that fails is only a warning (SDC-002), so it is made an error here.
if grep -F 'SDC-002' "$log"; then
  echo "synthesis did not apply every constraint"
  exit 1
fi
if grep -qF 'FLOW-042' "$log"; then
  echo "the clock is missed by over 15%, so synthesis aimed at a longer period"
fi
for report in summary.rpt results.rpt endpoints.rpt; do
  [[ -s $out/$report ]] || { echo "synthesis wrote no $report"; exit 1; }
done

# SUMMARY
{
  cat "$out/summary.rpt"
  grep -E '^(cells|registers|area) ' "$out/results.rpt"
  grep -F '[FLOW-040]' "$log" | sed 's/^Note: \[FLOW-040\] /layout estimate: /'
} >"$out/summary.txt"

# WORST PATHS
# One line for each pair of start and end registers, bit indexes dropped:
# slack, the units at both ends, start and end.
awk -F', ' '
  function unit(pin) { return pin ~ /^u_[a-z_]+\./ ? substr(pin, 3, index(pin, ".") - 3) : "top" }
  function word(pin) { gsub(/\[[0-9]+\]/, "", pin); sub(/\$[^\/]*\//, "/", pin); return pin }
  {
    sub(/^Endpoint /, "", $1)
    sub(/^slack /, "", $2)
    sub(/^from /, "", $3)
    pair = word($3) " -> " word($1)
    if (!(pair in seen) && shown < 10) {
      seen[pair] = 1
      shown++
      printf "%10s ps  %s -> %s  %s\n", $2, unit($3), unit($1), pair
    }
  }' "$out/endpoints.rpt" >"$out/worst_paths.txt"
[[ -s $out/worst_paths.txt ]] || { echo "no paths in endpoints.rpt"; exit 1; }
cat "$out/summary.txt" "$out/worst_paths.txt"

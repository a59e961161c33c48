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
# Every figure must be found and parse as a number, or the check fails.
figure() {
  local value
  value=$(awk -v key="$2" '$1 == key { print $2; exit }' "$1")
  [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || { echo "no $2 figure in $1" >&2; return 1; }
  echo "$value"
}
wns=$(figure "$out/summary.rpt" worst_setup_slack_ps) || exit 1
tns=$(figure "$out/summary.rpt" total_negative_slack_ps) || exit 1
for key in cells registers area; do
  figure "$out/results.rpt" $key >/dev/null || exit 1
done
estimate=$(grep -F '[FLOW-040]' "$log" | sed 's/^Note: \[FLOW-040\] /layout estimate: /')
[[ -n $estimate ]] || { echo "no layout estimate (FLOW-040) in $log"; exit 1; }
{
  cat "$out/summary.rpt"
  grep -E '^(cells|registers|area) ' "$out/results.rpt"
  echo "$estimate"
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

# VERDICT
if awk -v w="$wns" -v t="$tns" 'BEGIN { exit !(w < 0 || t < 0) }'; then
  echo "FAIL: negative setup slack, worst $wns ps, total $tns ps"
  exit 1
fi
echo "PASS: worst setup slack $wns ps"

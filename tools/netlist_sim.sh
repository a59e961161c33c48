#!/usr/bin/env bash
set -euo pipefail
out=$1 netlist=$2 start=$3
shift 3
tb=$1 name=$2 top=$3 seed=$4
shift 4
cells=(${NETLIST_CELLS:?the cell models are not set})
list=${NETLIST_LIST:-rtl/hm.f}

# FILE LIST
# The testbench reads the packages of the block's file list and the netlist
# in place of the design's modules.
dir=$out/$name
rm -rf "$dir"
mkdir -p "$dir"
[[ -f $list ]] || { echo "FAIL  $name  no file list $list" | tee "$dir/result"; exit 1; }
packages=$(grep -E '^\+incdir\+|_pkg\.sv$' "$list")
awk -v list="$list" -v packages="$packages" -v netlist="$(realpath "$netlist")" -v cells="${cells[*]}" '
  $1 == "-f" && $2 == list {
    print packages
    print netlist
    gsub(/ /, "\n", cells)
    print cells
    replaced = 1
    next
  }
  { print }
  END { if (!replaced) exit 1 }' "$tb/files.f" >"$dir/files.f" ||
  { echo "FAIL  $name  $tb/files.f does not read $list" | tee "$dir/result"; exit 1; }

# START STATE
# Cell flops are UDP tables. They start unknown, or from values drawn with the seed.
case $start in
  x) init=() ;;
  random) init=(-initreg "random:$seed") ;;
  *) echo "unknown start state $start" >&2; exit 1 ;;
esac

# RUN
# Cells run without their specify blocks, so every edge is at zero delay.
status=0
echo "poppy sim -f $dir/files.f --top $top --seed $seed -nospecify ${init[*]} $*" >"$dir/command"
timeout --kill-after=30 "${TEST_TIMEOUT:-900}" poppy sim -f "$dir/files.f" --top "$top" \
  --seed "$seed" -nospecify "${init[@]}" "$@" </dev/null >"$dir/sim.log" 2>&1 || status=$?

passes=$(grep -c '^TB_RESULT: PASS$' "$dir/sim.log" || true)
fails=$(grep -c '^TB_RESULT: FAIL' "$dir/sim.log" || true)
if [[ $status == 0 && $passes == 1 && $fails == 0 ]]; then
  result=PASS
else
  result=FAIL
fi
printf '%-5s %-24s %-7s exit %s, %s\n' "$result" "$name" "$start" "$status" "$dir/sim.log" | tee "$dir/result"
[[ $result == PASS ]]

#!/usr/bin/env bash
set -euo pipefail

: "${SIM:?the simulator command is not set}"
: "${SIM_INIT:?the random start option is not set}"
: "${SIM_INIT_MODULE:?the random start option is not set}"
ROOT=$(cd "${ROOT:-.}" && pwd)
TEST_TIMEOUT=${TEST_TIMEOUT:-900}
JOBS=${JOBS:-$(nproc)}
KNOWN=${KNOWN:-dv/known_issues.list}
KNOWN=$(realpath -m "$KNOWN")
TEST_LISTS=${TEST_LISTS:-dv/unit/*/tests.list dv/top/*/tests.list}

# ONE TEST
if [[ ${1:-} == --one ]]; then
  out=$2 tb=$3 name=$4 top=$5 seed=$6
  shift 6
  dir=$out/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  cd "$ROOT"

  # RTL modules start from random values, the testbench does not.
  init=${SIM_INIT//\{seed\}/$seed}
  for module in $(sed -n -E 's/^[[:space:]]*module[[:space:]]+([A-Za-z0-9_]+).*/\1/p' rtl/*.sv); do
    init+=" ${SIM_INIT_MODULE//\{module\}/$module}"
  done

  start=$SECONDS
  status=0
  if [[ ! -f $tb/files.f ]]; then
    echo "missing $tb/files.f" >"$dir/sim.log"
    status=2
  else
    echo "$SIM -f $tb/files.f --top $top --seed $seed $init $*" >"$dir/command"
    # shellcheck disable=SC2086
    timeout --kill-after=30 "$TEST_TIMEOUT" $SIM -f "$tb/files.f" --top "$top" \
      --seed "$seed" $init "$@" </dev/null >"$dir/sim.log" 2>&1 || status=$?
  fi
  seconds=$((SECONDS - start))

  passes=$(grep -c '^TB_RESULT: PASS$' "$dir/sim.log" || true)
  fails=$(grep -c '^TB_RESULT: FAIL' "$dir/sim.log" || true)
  if [[ $status == 124 || $status == 137 ]]; then
    result=FAIL detail="timeout after ${TEST_TIMEOUT}s"
  elif [[ $status != 0 ]]; then
    first=$(grep -m1 '^TB_RESULT: FAIL' "$dir/sim.log" || grep -m1 -iE '^[^ ]*(error|fatal|missing)' "$dir/sim.log" || echo 'see sim.log')
    result=FAIL detail="exit $status, $first"
  elif [[ $passes == 1 && $fails == 0 ]]; then
    result=PASS detail=
  elif [[ $passes == 0 && $fails == 0 ]]; then
    result=FAIL detail="no TB_RESULT line"
  elif [[ $passes == 0 && $fails == 1 ]]; then
    result=FAIL detail=$(grep -m1 '^TB_RESULT: FAIL' "$dir/sim.log")
  else
    result=FAIL detail="$passes PASS and $fails FAIL result lines"
  fi

  reason=$(awk -v t="$name" '$1 == t { $1 = ""; sub(/^ /, ""); print; exit }' "$KNOWN" 2>/dev/null || true)
  if [[ -n $reason ]]; then
    [[ $result == FAIL ]] && result=KNOWN detail="$detail; known issue: $reason"
    [[ $result == PASS ]] && detail="listed as a known issue but passes"
  fi
  printf '%-5s %-40s %5ss  %s\n' "$result" "$name" "$seconds" "$detail" | tee "$dir/result"
  exit 0
fi

# JOB LIST
# A job is "<testbench folder> <test> <top> <seed> [+plusarg ...]". Without a
# job file, every line of the lists that TEST_LISTS matches is one.
out=$(realpath -m "$1")
mkdir -p "$out"
jobs_file=$out/jobs.txt
if [[ -n ${2:-} ]]; then
  cp "$2" "$jobs_file"
else
  : >"$jobs_file"
  # shellcheck disable=SC2086
  for list in $(cd "$ROOT" && printf '%s\n' $TEST_LISTS); do
    [[ -f $ROOT/$list ]] || continue
    tb=${list%/tests.list}
    awk -v tb="$tb" 'NF && $1 !~ /^#/ { print tb, $0 }' "$ROOT/$list" >>"$jobs_file"
  done
fi
if [[ ! -s $jobs_file ]]; then
  echo "no tests found" >&2
  exit 1
fi
dups=$(awk '{ print $2 }' "$jobs_file" | sort | uniq -d)
if [[ -n $dups ]]; then
  echo "test names used twice: $dups" >&2
  exit 1
fi
if awk 'NF < 4 || $4 !~ /^[0-9]+$/ { bad = 1 } END { exit !bad }' "$jobs_file"; then
  echo "malformed job lines in $jobs_file" >&2
  exit 1
fi

# RUN
xargs -P "$JOBS" -L 1 "$0" --one "$out" <"$jobs_file"

# SUMMARY
passed=0 failed=0 known=()
while read -r _ name _; do
  read -r result _ <"$out/$name/result" || result=FAIL
  case $result in
    PASS) passed=$((passed + 1)) ;;
    KNOWN) known+=("$name") ;;
    *) failed=$((failed + 1)) ;;
  esac
  grep -h '^TB_METRIC:' "$out/$name/sim.log" 2>/dev/null | sed "s/^/$name /" || true
done <"$jobs_file" >"$out/metrics.txt"
[[ -s $out/metrics.txt ]] && cat "$out/metrics.txt"
((${#known[@]})) && echo "${#known[@]} known issues failed: ${known[*]}"
echo "$passed passed, $failed failed"
((failed == 0))

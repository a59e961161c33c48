#!/usr/bin/env bash
set -euo pipefail

TARGET=90
TEST_TIMEOUT=${TEST_TIMEOUT:-900}
JOBS=${JOBS:-$(nproc)}
KNOWN=${KNOWN:-dv/known_issues.list}
TEST_LISTS=${TEST_LISTS:-dv/unit/*/tests.list dv/top/*/tests.list}
RTL_LIST=${RTL_LIST:-rtl/hm.f}
EXCLUSIONS=rtl/lint/coverage.vlt
COVER_EXCLUSIONS=${COVER_EXCLUSIONS:-dv/cover_exclusions.tsv}

# The C++ of a testbench is compiled without optimization, except for the
# testbenches whose tests run for minutes, which run five to six times faster
# at -O1. At -Os the initial block of tb_top alone compiled for 15 minutes,
# while its tests take seconds at -O0.
OPTIMIZED=${OPTIMIZED:-dv/unit/tb_mod dv/top/tb_plant}

# A testbench whose files.f only includes another testbench's files.f runs
# on that testbench's build.
build_key() {
  local tb=$1 top=$2 line
  line=$(grep -v -E '^[[:space:]]*(#|$)' "$tb/files.f")
  [[ $line =~ ^-f[[:space:]]+(.+)/files\.f$ ]] && tb=${BASH_REMATCH[1]}
  echo "$tb $top ${tb//\//_}_$top"
}

# ONE BUILD
# The C++ compiler joins the job server of the make that runs the jobs, so
# builds and tests share one pool of jobs.
if [[ ${1:-} == --build ]]; then
  out=$2 tb=$3 top=$4
  dir=$out/build/${tb//\//_}_$top
  level=-O0
  [[ " $OPTIMIZED " == *" $tb "* ]] && level=-O1
  extra=()
  [[ -f $EXCLUSIONS ]] && extra+=("$EXCLUSIONS")
  if verilator --binary --timing --assert --coverage-line --coverage-user \
    -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique \
    -MAKEFLAGS "OPT_FAST=$level OPT_SLOW=-O0 OPT_GLOBAL=$level" --top-module "$top" -Mdir "$dir" -o sim "${extra[@]}" \
    -f "$tb/files.f" >"$dir.log" 2>&1; then
    echo "built $tb ($top)"
  else
    echo "BUILD FAILED $tb ($top), see $dir.log"
  fi
  exit 0
fi

# ONE TEST
if [[ ${1:-} == --one ]]; then
  out=$2 tb=$3 name=$4 top=$5 seed=$6
  shift 6
  read -r _ _ key < <(build_key "$tb" "$top")
  sim=$out/build/$key/sim
  log=$out/log/$name.log
  status=0
  if [[ ! -x $sim ]]; then
    echo "no build" >"$log"
    status=2
  else
    # Seed 0 would ask for a random seed, so every seed is moved up by one.
    timeout --kill-after=30 "$TEST_TIMEOUT" "$sim" "+verilator+seed+$((seed + 1))" \
      +verilator+rand+reset+2 "+verilator+coverage+file+$out/data/$name.dat" "$@" \
      </dev/null >"$log" 2>&1 || status=$?
  fi
  passes=$(grep -c '^TB_RESULT: PASS$' "$log" || true)
  fails=$(grep -c '^TB_RESULT: FAIL' "$log" || true)
  if [[ $status == 0 && $passes == 1 && $fails == 0 ]]; then
    result=PASS
  elif awk -v t="$name" '$1 == t { found = 1 } END { exit !found }' "$KNOWN" 2>/dev/null; then
    result=KNOWN
  else
    result=FAIL
  fi
  note=
  if [[ ! -f $out/data/$name.dat ]]; then
    note=", no coverage data"
    [[ $result == PASS ]] && result=FAIL
  fi
  echo "$result $name (exit $status$note)"
  exit 0
fi

out=$(realpath -m "$1")
rm -rf "$out"
mkdir -p "$out"/{build,data,log}

# TESTS
# The optimized testbenches come first, since their tests run longest, then
# the top-level ones, since their builds take longest.
# shellcheck disable=SC2086
for list in $(printf '%s\n' $TEST_LISTS | awk -v optimized=" $OPTIMIZED " '
    { tb = $0; sub(/\/tests\.list$/, "", tb)
      print index(optimized, " " tb " ") ? 0 : /\/top\// ? 1 : 2, $0 }' | sort -s -k1,1n | cut -d' ' -f2); do
  [[ -f $list ]] || continue
  awk -v tb="${list%/tests.list}" 'NF && $1 !~ /^#/ { print tb, $0 }' "$list"
done >"$out/jobs.txt"
if [[ ! -s $out/jobs.txt ]]; then
  echo "coverage: no tests found" >&2
  exit 1
fi
dups=$(awk '{ print $2 }' "$out/jobs.txt" | sort | uniq -d)
if [[ -n $dups ]]; then
  echo "coverage: test names used twice: $dups" >&2
  exit 1
fi

# BUILD AND RUN
# One make runs the builds and the tests in a pool of JOBS jobs. Make takes
# its goals in the order written, each build followed by its tests, so every
# build starts early and a test starts as soon as its build is done.
while read -r tb name top _; do
  build_key "$tb" "$top"
done <"$out/jobs.txt" | awk '!seen[$3]++' >"$out/builds.list"
while read -r tb top key; do
  printf 'all: build-%s\nbuild-%s:\n\t+@%s --build %s %s %s\n' "$key" "$key" "$0" "$out" "$tb" "$top"
  while read -r job; do
    read -r job_tb name job_top _ <<<"$job"
    [[ $(build_key "$job_tb" "$job_top") == "$tb $top $key" ]] || continue
    printf 'all: test-%s\ntest-%s: build-%s\n\t@%s --one %s %s\n' "$name" "$name" "$key" "$0" "$out" "$job"
  done <"$out/jobs.txt"
done <"$out/builds.list" >"$out/jobs.mk"
MAKEFLAGS= make -j"$JOBS" --no-print-directory -f "$out/jobs.mk" all | tee "$out/results.txt"

# SUMMARY
shopt -s nullglob
data=("$out"/data/*.dat)
if ((${#data[@]} == 0)); then
  echo "coverage: no test wrote coverage data" >&2
  exit 1
fi
# Points count once per source line, whichever instance ran them, so the
# instance path is dropped from every key before the merge.
mkdir -p "$out/merged"
for file in "${data[@]}"; do
  sed "s/\x01h\x02[^\x01']*//" "$file" >"$out/merged/${file##*/}"
done
merged=("$out"/merged/*.dat)

# Several points on one line come out of the line data as branches named
# block, so only the branch data gives branches.
verilator_coverage --filter-type line --write-info "$out/line_points.info" "${merged[@]}"
grep -v -E '^(BRDA|BRF|BRH):' "$out/line_points.info" >"$out/line.info"
verilator_coverage --filter-type branch --write-info "$out/branch.info" "${merged[@]}"
lcov -q --rc branch_coverage=1 -a "$out/line.info" -a "$out/branch.info" -o "$out/all.info"
mapfile -t sources < <(grep -E '^rtl/.*\.sv$' "$RTL_LIST")
lcov -q --rc branch_coverage=1 --ignore-errors unused,unused --extract "$out/all.info" "${sources[@]}" -o "$out/rtl.info"
lcov --rc branch_coverage=1 --list "$out/rtl.info" | tee "$out/summary.txt"
lcov --rc branch_coverage=1 --summary "$out/rtl.info" >"$out/totals.txt" 2>&1

status=0
for kind in lines branches; do
  figure=$(awk -v k="$kind" '$1 ~ "^" k "\\.+:$" { print $2; exit }' "$out/totals.txt")
  figure=${figure%\%}
  if [[ ! $figure =~ ^[0-9.]+$ ]]; then
    echo "coverage: no $kind figure in $out/totals.txt"
    status=1
  elif awk -v f="$figure" -v t="$TARGET" 'BEGIN { exit !(f < t) }'; then
    echo "$kind coverage $figure%, target $TARGET%: UNMET"
    status=1
  else
    echo "$kind coverage $figure%, target $TARGET%: met"
  fi
done >>"$out/summary.txt"

# A file with procedural blocks but no coverage data counts as unmet. Files
# with only instances and assigns have no coverage points at all.
uncovered=()
for file in "${sources[@]}"; do
  grep -qx "SF:$file" "$out/rtl.info" || ! grep -qE '^[[:space:]]*always' "$file" || uncovered+=("$file")
done
if ((${#uncovered[@]})); then
  echo "UNMET: no coverage data for ${uncovered[*]}" >>"$out/summary.txt"
  status=1
fi
sed -n '/^lines coverage/,$p' "$out/summary.txt"

# COVER POINTS
# Every HM_COVER of the RTL and every covergroup bin of the testbenches must be
# hit in some test, or be listed with a reason in the exclusion list. A cover
# point of the RTL that left no record in the data counts as missed.
for file in "${sources[@]}"; do
  perl -0777 -ne '($module) = /^module\s+(\w+)/m or next;
    print "$module.$1\n" while /`HM_COVER\(\s*(\w+)/g' "$file"
done | sort -u >"$out/cover_declared.txt"
perl -e '
  my ($declared, $exclusions, @data) = @ARGV;
  my (%count, %where, %excluded);
  for my $file (@data) {
    open my $in, "<", $file or die "cannot read $file\n";
    while (<$in>) {
      next unless /^C \x27(.*)\x27\s+(\d+)$/;
      my ($keys, $hits) = ($1, $2);
      my %key = map { split /\x02/, $_, 2 } grep { length } split /\x01/, $keys;
      my $id;
      if ($key{t} eq "user" && $key{page} =~ m{^v_user/(\w+)$}) {
        my $name = $key{o};
        $name =~ s/.*\.//;
        $id = "$1.$name";
      } elsif ($key{t} eq "covergroup") {
        my @path = split /\./, $key{h} // "";
        $id = join ".", @path > 3 ? @path[-3 .. -1] : @path;
      } else {
        next;
      }
      $count{$id} += $hits;
      $where{$id} //= "$key{f}:$key{l}";
    }
  }
  open my $list, "<", $declared or die "cannot read $declared\n";
  while (<$list>) { chomp; $count{$_} //= 0; $where{$_} //= "no record in the coverage data"; }
  if (open my $ex, "<", $exclusions) {
    while (<$ex>) {
      next if /^\s*(#|$)/;
      chomp;
      my ($id, $reason) = split /\t/, $_, 2;
      $excluded{$id} = $reason // "";
    }
  }
  my $status = 0;
  for my $id (sort keys %count) {
    my $state;
    if (exists $excluded{$id}) {
      $state = $excluded{$id} =~ /\S/ ? "EXCLUDED" : "MISSED";
      $status = 1 unless $excluded{$id} =~ /\S/;
    } elsif ($count{$id} > 0) {
      $state = "hit";
    } else {
      $state = "MISSED";
      $status = 1;
    }
    my $note = $state eq "EXCLUDED" ? "excluded: $excluded{$id}" : $where{$id};
    printf "  %-8s %8d  %-44s %s\n", $state, $count{$id}, $id, $note;
  }
  for my $id (sort keys %excluded) {
    next if exists $count{$id};
    print "  UNKNOWN  exclusion of $id, which is no cover point\n";
    $status = 1;
  }
  exit $status;
' "$out/cover_declared.txt" "$COVER_EXCLUSIONS" "${data[@]}" >"$out/cover_points.txt" || cover_status=$?
echo "cover points, RTL and testbench covergroups:"
cat "$out/cover_points.txt"
if [[ ! -s $out/cover_points.txt ]]; then
  echo "coverage: no cover points found"
  status=1
elif ((${cover_status:-0})); then
  echo "coverage: $(grep -c -E '^ +(MISSED|UNKNOWN) ' "$out/cover_points.txt") cover points missed or wrongly excluded"
  status=1
else
  echo "coverage: every cover point hit or excluded"
fi

failed=$(grep -c -E '^(BUILD FAILED|FAIL)' "$out/results.txt" || true)
if ((failed)); then
  echo "coverage: $failed builds or tests failed or wrote no data"
  status=1
fi
exit "$status"

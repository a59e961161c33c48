#!/usr/bin/env bash
set -euo pipefail

TABLE=${TABLE:-mutants/mutants.tsv}
WAIVERS=${WAIVERS:-mutants/waivers.tsv}
PREFIX=${PREFIX:-hm}
ID=${ID:-M}
TEST_LISTS=${TEST_LISTS:-dv/unit/*/tests.list dv/top/*/tests.list}
KNOWN=${KNOWN:-dv/known_issues.list}
# shellcheck disable=SC2206
UNITS=(${UNITS:-sense ref comp sdq mpm lsb prot regs})
export PREFIX

# CANDIDATE LINES
# Prints unit, file, line, kind and text for every line of logic, leaving out
# blanks, comments, declarations, ports, instance connections, macros, reset
# conditions, simulation-only checks and lines that hold only keywords.
candidates() {
  perl -ne '
    if ($. == 1 || $ARGV ne $file) { $file = $ARGV; ($unit) = $file =~ m{\Q$ENV{PREFIX}\E_([a-z]+)}; $in_comment = $in_checks = 0; }
    chomp;
    if ($in_checks) { $in_checks += /^\s*`if(n)?def\b/ ? 1 : /^\s*`endif\b/ ? -1 : 0; next; }
    if (/^\s*`ifndef\s+SYNTHESIS\b/) { $in_checks = 1; next; }
    if ($in_comment) { $in_comment = 0 if m{\*/}; next; }
    if (m{^\s*/\*}) { $in_comment = 1 unless m{\*/}; next; }
    next if /^\s*$/ || m{^\s*//} || /^\s*`/;
    next if /^\s*(module|endmodule|import|input|output|inout|parameter|localparam|typedef|logic|wire|reg|bit|int|integer|genvar|function|endfunction|task|endtask|generate|endgenerate|always_ff|always_comb|always_latch|always|initial|for|unique|priority|case|return)\b/;
    next if /^\s*(\.|\)|[a-z_]+_[te]\s|[a-z_]+::|hm_[a-z_]+\s)/;
    next if /^\s*(end|else|begin|endcase|default)\b/ && !/\bif\s*\(/;
    next unless /=|\?|\bif\s*\(/;
    next if /\brst_n/;
    my $kind = "data";
    $kind = "control"
      if /\b(if|case)\s*\(|==|!=|&&|\|\||[^<]<[^<=]| > | >= |\?/
      || /\w*(valid|ready|_en|enable|state|start|done|busy|hold|clear|clr|load|fault|boost|shed|apply|strobe|run|evt)\w*(\[[^]]*\])?\s*<?=/;
    s/\s+$//;
    print join("\t", $unit, $file, $., $kind, $_), "\n";
  } continue { close ARGV if eof; ' "$@"
}

# FAULT
# Prints the mutated line, or nothing when no operator applies. The operators
# are tried from the line number onward, so neighbouring lines get different
# kinds of fault.
mutate() {
  perl -e '
    my ($text, $line) = @ARGV;
    my ($code, $comment) = $text =~ m{^(.*?)(\s*//.*)?$};
    $comment //= "";
    my @operators = (
      sub { $_[0] =~ s/ == / != / },
      sub { $_[0] =~ s/ != / == / },
      sub { $_[0] =~ s/ < / <= / },
      sub { $_[0] =~ s/(\(.*) <= /$1 < / },
      sub { $_[0] =~ s/ > / >= / },
      sub { $_[0] =~ s/ >= / > / },
      sub { $_[0] =~ s/ \+ / - / },
      sub { $_[0] =~ s/ - / + / },
      sub { $_[0] =~ s/ && / || / },
      sub { $_[0] =~ s/ \|\| / && / },
      sub { $_[0] =~ s/ & / | / },
      sub { $_[0] =~ s/ \| / & / },
      sub { $_[0] =~ s/ << / >> / },
      sub { $_[0] =~ s/ >>>? / << / },
      sub { $_[0] =~ s/\bif \((.*)\)(\s*begin)?$/if (!($1))$2/ },
      sub { $_[0] =~ s/!(?!=)\s*// },
      sub { $_[0] =~ s/(\d+)\x27d(\d+)/$1 . "\x27d" . ($2 + 1)/e },
      sub { $_[0] =~ s/\x27\((\d+)\)/"\x27(" . ($1 + 1) . ")"/e },
      sub { $_[0] =~ s/\[(\d+)\]/"[" . ($1 ? $1 - 1 : 1) . "]"/e },
      sub { $_[0] =~ s/(<?=) \x27([01]);/"$1 \x27" . (1 - $2) . ";"/e },
      sub { $_[0] =~ s/(<?=) 1\x27b([01]);/"$1 1\x27b" . (1 - $2) . ";"/e },
    );
    for my $step (0 .. $#operators) {
      my $new = $code;
      if ($operators[($line + $step) % @operators]->($new) && $new ne $code) {
        print "$new$comment\n";
        exit 0;
      }
    }
  ' -- "$1" "$2"
}

# The unit's own testbench is the one that names its file, else a top-level
# test, from a list with a test named after the unit where there is one. A
# random test is taken where there is one, else the first, and never a known
# issue.
unit_test() {
  local list lists
  # shellcheck disable=SC2086
  lists=$(printf '%s\n' $TEST_LISTS)
  for list in $(grep "/unit/tb${PREFIX#hm}_$1/" <<<"$lists") $(grep /unit/ <<<"$lists") \
    $(grep /top/ <<<"$lists" | xargs grep -l "^[a-z0-9_]*$1" 2>/dev/null) $(grep /top/ <<<"$lists"); do
    [[ -f $list ]] || continue
    [[ $list == */unit/* ]] && ! grep -qs "rtl/${PREFIX}_$1.sv" "${list%tests.list}files.f" && continue
    awk -v known=" $(awk '{ printf "%s ", $1 }' "$KNOWN" 2>/dev/null) " '
         NF && $1 !~ /^#/ && !index(known, " " $1 " ") { if (!first) first = $1; if (!random && $1 ~ /random/) random = $1 }
         END { if (!first) exit 1; print random ? random : first }' "$list" && return
  done
  echo none
}

# DRAW
if [[ $1 == draw ]]; then
  table=$2 seed=${3:-20261220} count=${4:-30} since=${5:-}
  shopt -s nullglob
  files=()
  for unit in "${UNITS[@]}"; do
    files+=(rtl/"${PREFIX}_$unit".sv rtl/"${PREFIX}_$unit"_*.sv)
  done
  all=$(candidates "${files[@]}")

  # With a commit given, only lines added or changed since that commit are drawn.
  if [[ -n $since ]]; then
    changed=$(git diff -U0 "$since" -- "${files[@]}" | awk '
      /^\+\+\+ b\// { file = substr($0, 7) }
      /^@@/ { split($3, range, ","); start = substr(range[1], 2); n = (range[2] == "") ? 1 : range[2]
              for (i = 0; i < n; i++) print file "\t" start + i }')
    all=$(awk -F'\t' 'NR == FNR { keep[$1 "\t" $2] = 1; next } ($2 "\t" $3) in keep' \
      <(printf '%s\n' "$changed") <(printf '%s\n' "$all"))
  fi

  random_source() {
    openssl enc -aes-256-ctr -md sha256 -pass "pass:$seed" -nosalt </dev/zero 2>/dev/null
  }

  if [[ -f $table ]]; then
    next_id=$(($(tail -n +2 "$table" | cut -f1 | tr -d "$ID" | sort -n | tail -1 | sed 's/^0*//') + 1))
  else
    next_id=1
    printf 'id\tunit\tfile\tline\told\tnew\ttest\n' >"$table"
  fi

  # Each unit in turn gives its next shuffled line, so every unit gets rows.
  for kind in control data; do
    wanted=$((count / 2))
    [[ $kind == control ]] && wanted=$(((count + 1) / 2))
    taken=0
    while IFS=$'\t' read -r unit file line _ text; do
      ((taken < wanted)) || break
      grep -qF "$(printf '\t%s\t%s\t' "$file" "$line")" "$table" && continue
      new=$(mutate "$text" "$line")
      [[ -n $new ]] || continue
      test=$(unit_test "$unit")
      printf '%s%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$ID" "$next_id" "$unit" "$file" "$line" "$text" "$new" "$test" >>"$table"
      next_id=$((next_id + 1))
      taken=$((taken + 1))
    done < <(awk -F'\t' -v k="$kind" '$4 == k' <<<"$all" | shuf --random-source=<(random_source) |
      awk '{ print ++rank[$1] "\t" $0 }' | sort -s -n -k1,1 | cut -f2-)
    echo "$kind: $taken rows"
  done
  exit 0
fi

# ONE MUTANT
if [[ $1 == --one ]]; then
  out=$2
  IFS=$'\t' read -r id unit file line old new test < <(sed -n "$3p" "$out/rows.tsv")
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  ln -s "$PWD/dv" "$dir/dv"
  report() {
    echo "$1" >"$dir/outcome"
    printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$1" "$test"
    exit 0
  }

  # The line may have moved since the draw, so the nearest exact copy counts.
  found=$(OLD=$old awk -v at="$line" '
    $0 == ENVIRON["OLD"] { distance = FNR > at ? FNR - at : at - FNR
                           if (where == "" || distance < best) { best = distance; where = FNR } }
    END { print where }' "$file")
  [[ -n $found ]] || report "line gone"
  NEW=$new awk -v at="$found" 'FNR == at { print ENVIRON["NEW"]; next } { print }' \
    "$file" >"$dir/$file"

  # shellcheck disable=SC2086
  job=$(for list in $TEST_LISTS; do
    [[ -f $list ]] || continue
    awk -v tb="${list%/tests.list}" -v t="$test" '$1 == t { print tb, $0 }' "$list"
  done | head -1)
  [[ -n $job ]] || report "no test"
  if awk -v t="$test" '$1 == t { found = 1 } END { exit !found }' "$KNOWN" 2>/dev/null; then
    report "known issue"
  fi
  read -r tb _ top _ <<<"$job"

  (cd "$dir" && $SIM_ELAB -f "$tb/files.f" --top "$top") >"$dir/build.log" 2>&1 || report "no build"
  echo "$job" >"$dir/job.txt"
  ROOT=$dir KNOWN=/dev/null "$(dirname "$0")"/run_tests.sh "$dir/test" "$dir/job.txt" >"$dir/run.log" 2>&1 || true
  read -r result _ _ detail <"$dir/test/$test/result" || report "no result"
  case $result in
    PASS)
      # A survivor with a committed miter proof is checked for equivalence with
      # the unchanged module, which the proof reads under its own name. Every
      # file of rtl/ is copied, since the module may instantiate others, and
      # every miter, since mutants of one module share its miter.
      proof=mutants/equiv/$id.sby
      [[ -f $proof ]] || report survived
      mkdir -p "$dir/proof"
      cp rtl/*.sv rtl/*.svh mutants/equiv/*_miter.sv "$proof" "$dir/proof/"
      sed -E 's/^module ([A-Za-z0-9_]+)$/module \1_mutant/' "$dir/$file" >"$dir/proof/mutant.sv"
      if (cd "$dir/proof" && timeout "${PROOF_TIMEOUT:-1800}" sby -f "$id.sby") >"$dir/proof.log" 2>&1 &&
        grep -q 'DONE (PASS' "$dir/proof.log"; then
        report "proved equivalent"
      fi
      report survived
      ;;
    FAIL) [[ $detail == timeout* ]] && report timeout || report killed ;;
    *) report "no result" ;;
  esac
fi

# RUN
out=$(realpath -m "$2")
shift 2
units=("$@")
mkdir -p "$out"
[[ -f $TABLE ]] || { echo "mutants: no $TABLE" >&2; exit 1; }

# With no unit given, every row of the table runs.
tail -n +2 "$TABLE" | awk -F'\t' -v units=" ${units[*]} " 'NF && (units == "  " || index(units, " " $2 " "))' >"$out/rows.tsv"
rows=$(wc -l <"$out/rows.tsv")
if ((rows == 0)); then
  echo "mutants: no rows for ${units[*]}" >&2
  exit 1
fi
seq "$rows" | xargs -P "${JOBS:-$(nproc)}" -I{} "$0" --one "$out" {} | sort >"$out/outcomes.tsv"
awk -F'\t' '{ printf "%-5s %-6s %-12s %s\n", $1, $2, $3, $4 }' "$out/outcomes.tsv"

# SUMMARY
status=0
waived=0
while IFS=$'\t' read -r id _ outcome _; do
  [[ $outcome == killed || $outcome == "proved equivalent" ]] && continue
  reason=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$WAIVERS" 2>/dev/null || true)
  if [[ $outcome == survived && -n $reason ]]; then
    echo "$id waived: $reason"
    waived=$((waived + 1))
  else
    status=1
  fi
done <"$out/outcomes.tsv"
if ((waived > 2)); then
  echo "mutants: $waived waivers, at most two are allowed"
  status=1
fi
if (($(wc -l <"$out/outcomes.tsv") != rows)); then
  echo "mutants: $rows rows but $(wc -l <"$out/outcomes.tsv") outcomes"
  status=1
fi
total=$(tail -n +2 "$TABLE" | grep -c .)
echo "mutants: $TABLE, $rows of $total rows run"
awk -F'\t' -v waived="$waived" '{ count[$3]++ }
  END { count["survived"] -= waived; if (waived) count["waived"] = waived
        for (o in count) if (count[o]) printf "%d %s\n", count[o], o }' "$out/outcomes.tsv" | sort -k2
exit "$status"

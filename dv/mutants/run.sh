#!/usr/bin/env bash
# RTL mutant run

set -u -o pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
equivalents=dv/mutants/equivalent.tsv
test_list=dv/tests/cases/tests.txt
unit_list=dv/tests/cases/unit_tests.list
out=build/mutants
jobs=1
rev=HEAD
run_limit=2400
other_test=""

usage() {
  echo "usage: dv/mutants/run.sh [-j JOBS] [--rev COMMIT] [--out DIR] [--test TEST] [ID ...]" >&2
  exit 2
}

while [ $# -gt 0 ]; do
  case "$1" in
    -j) jobs=$2; shift 2 ;;
    --rev) rev=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --test) other_test=$2; shift 2 ;;
    -*) usage ;;
    *) break ;;
  esac
done
[[ "$jobs" =~ ^[1-9][0-9]*$ ]] || usage

# Check the tools and the table
for tool in git verilator make timeout python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool not found"
    exit 1
  fi
done
if [ ! -f "$table" ]; then
  echo "FAIL: $table missing"
  exit 1
fi
if ! commit=$(git rev-parse --verify "$rev^{commit}" 2> /dev/null); then
  echo "FAIL: $rev is not a commit"
  exit 1
fi
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Read the table and the commit each row was drawn from
declare -A file line old new test drawn
ids=()
draw=""
while IFS=$'\t' read -r id _ f n _ o m t extra; do
  if [[ "$id" =~ ^#\ draw\ of\ commit\ ([0-9a-f]+) ]]; then
    draw=${BASH_REMATCH[1]}
    continue
  fi
  case "$id" in ''|'#'*|id) continue ;; esac
  if [ -z "$t" ] || [ -n "$extra" ] || ! [[ "$n" =~ ^[0-9]+$ ]]; then
    echo "FAIL: unparsed table row $id"
    exit 1
  fi
  ids+=("$id")
  file[$id]=$f
  line[$id]=$n
  old[$id]=$o
  new[$id]=$m
  test[$id]=$t
  drawn[$id]=$draw
done < "$table"

# Read the waivers and the mutants shown equivalent
declare -A waived equivalent
if [ -f "$waivers" ]; then
  while IFS=$'\t' read -r id reason; do
    case "$id" in ''|'#'*) continue ;; esac
    if [ -z "$reason" ]; then
      echo "FAIL: waiver of $id has no reason"
      exit 1
    fi
    waived[$id]=$reason
  done < "$waivers"
fi
if [ ${#waived[@]} -gt 2 ]; then
  echo "FAIL: ${#waived[@]} waivers in $waivers, at most 2 are allowed"
  exit 1
fi
if [ -f "$equivalents" ]; then
  while IFS=$'\t' read -r id proof; do
    case "$id" in ''|'#'*) continue ;; esac
    if [ -z "$proof" ]; then
      echo "FAIL: $id is listed as equivalent without its proof"
      exit 1
    fi
    equivalent[$id]=$proof
  done < "$equivalents"
fi

# Pick the rows to run
selected=()
if [ $# -gt 0 ]; then
  for id in "$@"; do
    if [ -z "${file[$id]:-}" ]; then
      echo "FAIL: $id is not in $table"
      exit 1
    fi
    selected+=("$id")
  done
else
  selected=("${ids[@]}")
fi

# Try another test on the selected rows, to find one that kills a survivor
if [ -n "$other_test" ]; then
  for id in "${selected[@]}"; do
    test[$id]=$other_test
  done
  echo "mutants: every row runs $other_test instead of its own test"
fi
echo "mutants: ${#selected[@]} rows against $commit, $jobs at a time"

# Copy the committed tree into a folder
copy_tree() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir"
  git archive "$commit" rtl dv builds.mk | tar -x -C "$dir"
}

# Run one test in a tree and leave "status reason" in its verdict file
run_test() {
  local dir=$1 spec=$2 start=$SECONDS
  local words name build seed
  read -r -a words <<< "$spec"
  if [ "${words[0]}" = unit ]; then
    run_unit_test "$dir" "${words[@]:1}"
    return
  fi
  name=${words[0]} build=${words[1]:-} seed=${words[2]:-}
  if ! grep -qE "^$name +$build +$seed +[0-9]+ *$" "$dir/$test_list"; then
    echo "norun test $spec not in $test_list" > "$dir/verdict"
    return
  fi

  # Run the top-level runner on the one test, without the unit tests
  rm -f "$dir/dv/unit/run_unit_tests.sh"
  timeout "$run_limit" bash "$dir/dv/run_tests.sh" --out "$dir/out" \
    --filter "^$name $build $seed\$" > "$dir/run.log" 2>&1
  local code=$? log=$dir/out/logs/${name}_${build}_${seed}.log
  local verdict=$dir/out/logs/${name}_${build}_${seed}.verdict
  echo "$((SECONDS - start))" > "$dir/seconds"
  if [ $code -eq 124 ]; then
    echo "norun wall-clock time-out after $run_limit s" > "$dir/verdict"
  elif [ ! -x "$dir/out/$build/Vpyr_tb" ]; then
    echo "norun build error, see $dir/out/$build/build.log" > "$dir/verdict"
  elif [ ! -f "$verdict" ]; then
    echo "norun no verdict from dv/run_tests.sh" > "$dir/verdict"
  else
    judge "$verdict" "$log" "FAIL $name $build $seed" > "$dir/verdict"
  fi
}

# Run one unit test: unit, build, test and seed as in the unit test list
run_unit_test() {
  local dir=$1 unit=$2 build=$3 name=$4 seed=$5 start=$SECONDS
  local pattern="^$unit $build $name $seed\$"
  if ! grep -qE "^$unit +$build +$name +$seed *$" "$dir/$unit_list" 2> /dev/null; then
    echo "norun unit test $unit $build $name $seed not in $unit_list" > "$dir/verdict"
    return
  fi
  PYR_JOBS=2 PYR_UNIT_OUT="$dir/unit" timeout "$run_limit" \
    bash "$dir/dv/unit/run_unit_tests.sh" "$pattern" > "$dir/run.log" 2>&1
  local code=$? log=$dir/unit/logs/$unit-$build-$name-$seed.log
  echo "$((SECONDS - start))" > "$dir/seconds"
  if [ $code -eq 124 ]; then
    echo "norun wall-clock time-out after $run_limit s" > "$dir/verdict"
  elif grep -q "(no build)" "$dir/run.log"; then
    echo "norun build error, see $dir/unit/logs/$unit-$build.build.log" > "$dir/verdict"
  elif grep -q "^PASS $unit $build $name $seed" "$dir/run.log"; then
    echo "pass" > "$dir/verdict"
  elif grep -q "timed out" "$dir/run.log"; then
    echo "norun wall-clock time-out" > "$dir/verdict"
  else
    judge /dev/null "$log" "^FAIL" > "$dir/verdict"
  fi
}

# Tell a kill from a crash: only an assertion, a model error or the watchdog counts
judge() {
  local verdict=$1 log=$2 fail_line=$3 status reason evidence
  read -r status reason < "$verdict" 2> /dev/null || status=fail
  if [ "$status" = pass ]; then
    echo pass
    return
  fi
  case "$reason" in
    time-out*) echo "norun wall-clock $reason"; return ;;
  esac
  evidence=$(grep -E 'Assertion failed|\[ref\].*ERROR|error:|^ERROR' "$log" 2> /dev/null |
    grep -v 'pyr_tb_env.svh.*test failed' | head -1 | cut -c1-200)
  if [ -z "$evidence" ] && grep -q -E "$fail_line" "$log" 2> /dev/null; then
    evidence=$(grep -m1 -E "$fail_line" "$log" | cut -c1-200)
  fi
  if [ -n "$evidence" ]; then
    echo "fail $evidence"
  else
    echo "norun crash without a failure report (${reason:-no reason})"
  fi
}

# Put the mutant into the copy, following its line from the draw, or report why not
apply_mutant() {
  local id=$1 dir=$2
  python3 - "$dir" "${file[$id]}" "${line[$id]}" "${old[$id]}" "${new[$id]}" \
    "${drawn[$id]}" "$commit" << 'EOF'
import re
import subprocess
import sys

tree, name, number, old, new, drawn, commit = sys.argv[1:]
number = int(number)

# Shift the line by the edits made to the file since the draw
if drawn and drawn != commit:
    diff = subprocess.run(["git", "diff", "-U0", drawn, commit, "--", name],
                          capture_output=True, text=True, check=True).stdout
    shift = 0
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+\d+(?:,(\d+))? @@", diff, re.M):
        start = int(hunk[1])
        removed = int(hunk[2]) if hunk[2] is not None else 1
        added = int(hunk[3]) if hunk[3] is not None else 1
        if removed == 0:
            shift += added if start < number else 0
        elif start <= number < start + removed:
            sys.exit(f"line {number} was changed after the draw")
        elif start + removed <= number:
            shift += added - removed
    if shift:
        print(f"line {number} is now line {number + shift}")
    number += shift

path = f"{tree}/{name}"
try:
    with open(path) as handle:
        lines = handle.read().split("\n")
except OSError:
    sys.exit("file is gone")
if number > len(lines) or lines[number - 1].strip() != old:
    sys.exit("old text not found at that line")
text = lines[number - 1]
lines[number - 1] = text[:len(text) - len(text.lstrip())] + new
with open(path, "w") as handle:
    handle.write("\n".join(lines))
EOF
}

# Build and run one mutant in its own folder
run_mutant() {
  local id=$1 dir=$out/$1 reason
  copy_tree "$dir"
  if ! reason=$(apply_mutant "$id" "$dir" 2>&1); then
    echo "norun not applied: $reason" > "$dir/verdict"
    return
  fi
  [ -z "$reason" ] || echo "$reason" > "$dir/moved"
  (cd "$out" && git diff --no-index --no-prefix "base/${file[$id]}" "$id/${file[$id]}") \
    > "$dir/mutant.diff"
  run_test "$dir" "${test[$id]}"
}

# Run one test in a fresh copy of the design without mutants
run_baseline() {
  copy_tree "$1"
  run_test "$1" "$2"
}

# Run every test of the selected rows on the design without mutants
specs=()
for id in "${selected[@]}"; do
  key=${test[$id]// /:}
  [[ " ${specs[*]} " == *" $key "* ]] || specs+=("$key")
done
copy_tree "$out/base"
running=0
for key in "${specs[@]}"; do
  echo "baseline ${key//:/ }: start"
  run_baseline "$out/base-${key//:/-}" "${key//:/ }" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait
declare -A baseline
for key in "${specs[@]}"; do
  dir=$out/base-${key//:/-}
  read -r status reason < "$dir/verdict"
  baseline[$key]=$status
  echo "baseline ${key//:/ }: $status${reason:+ ($reason)} in $(cat "$dir/seconds" 2> /dev/null || echo 0) s"
done

# Turn a verdict into an outcome
outcome_of() {
  local id=$1 status reason
  read -r status reason < "$out/$id/verdict"
  case "$status" in
    pass) echo "survived" ;;
    fail) echo "killed $reason" ;;
    blocked) echo "not-run $reason" ;;
    *) echo "no-kill $reason" ;;
  esac
}

results=$out/results.tsv
printf 'id\toutcome\tseconds\ttest\tcommit\tdetail\n' > "$results"
killed=0
survived=0
not_run=0
waived_count=0
equivalent_count=0

# Report the mutants that have finished
pending=()
report_done() {
  local keep=() id outcome detail seconds
  for id in "${pending[@]}"; do
    if [ ! -f "$out/$id/verdict" ]; then
      keep+=("$id")
      continue
    fi
    read -r outcome detail <<< "$(outcome_of "$id")"
    seconds=$(cat "$out/$id/seconds" 2> /dev/null || echo 0)
    case "$outcome" in
      killed) killed=$((killed + 1)) ;;
      survived)
        if [ -n "${equivalent[$id]:-}" ]; then
          outcome=equivalent
          detail=${equivalent[$id]}
          equivalent_count=$((equivalent_count + 1))
        elif [ -n "${waived[$id]:-}" ]; then
          outcome=waived
          detail=${waived[$id]}
          waived_count=$((waived_count + 1))
        else
          survived=$((survived + 1))
        fi
        ;;
      *) not_run=$((not_run + 1)) ;;
    esac
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$outcome" "$seconds" "${test[$id]}" "$commit" \
      "$detail" >> "$results"
    echo "$id $outcome ${file[$id]}:${line[$id]} (${test[$id]}, $seconds s)${detail:+: $detail}"
  done
  pending=("${keep[@]}")
}

# Run the mutants whose test passes without them
running=0
for id in "${selected[@]}"; do
  if [ "${baseline[${test[$id]// /:}]}" != pass ]; then
    mkdir -p "$out/$id"
    echo "blocked the test does not pass without the mutant" > "$out/$id/verdict"
    echo 0 > "$out/$id/seconds"
    pending+=("$id")
    report_done
    continue
  fi
  echo "$id start ${file[$id]}:${line[$id]}"
  rm -f "$out/$id/verdict"
  run_mutant "$id" &
  pending+=("$id")
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
    report_done
  fi
done
wait
report_done

summary="$killed killed, $survived survived, $not_run not run"
[ $equivalent_count -gt 0 ] && summary="$summary, $equivalent_count equivalent"
[ $waived_count -gt 0 ] && summary="$summary, $waived_count waived"
echo "$summary"
echo "results in $results"
[ $survived -eq 0 ] && [ $not_run -eq 0 ]

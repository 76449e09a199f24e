#!/usr/bin/env bash
# RTL mutant run

set -u -o pipefail
cd "$(dirname "$0")/../.."
jobs=$(nproc)
out=build/mutants
other=""
limit=1200

while [ $# -gt 0 ]; do
  case "$1" in
    -j) jobs=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --test) other=$2; shift 2 ;;
    -*) echo "usage: dv/mutants/run.sh [-j JOBS] [--out DIR] [--test TEST] [ID ...]" >&2; exit 2 ;;
    *) break ;;
  esac
done
for tool in git verilator make timeout cmp; do
  command -v "$tool" > /dev/null || { echo "FAIL: $tool not found"; exit 1; }
done
commit=$(git rev-parse HEAD)

# Compile through ccache as CI does, unless OBJCACHE is set already
if [ -z "${OBJCACHE+set}" ] && command -v ccache > /dev/null; then
  export OBJCACHE=ccache
fi
mkdir -p "$out" && out=$(cd "$out" && pwd)
start=$SECONDS

# Read the table, the proofs of equivalence and the waivers
declare -A file line old new test drawn note baseline cost
ids=()
while IFS=$'\t' read -r id _ f n _ o m t extra; do
  case "$id" in "# draw of commit "*) draw=${id#\# draw of commit } ;; esac
  [[ "$id" =~ ^m[0-9]+$ ]] || continue
  [ -n "$t" ] && [ -z "$extra" ] || { echo "FAIL: unparsed row $id"; exit 1; }
  ids+=("$id") file[$id]=$f line[$id]=$n old[$id]=$o new[$id]=$m test[$id]=${other:-$t}
  drawn[$id]=$draw
done < dv/mutants/mutants.tsv
for list in equivalent:equivalent waivers:waived; do
  while IFS=$'\t' read -r id reason; do
    [[ "$id" =~ ^m[0-9]+$ ]] || continue
    [ -n "$reason" ] || { echo "FAIL: $id in ${list%:*}.tsv has no reason"; exit 1; }
    note[$id]="${list#*:} $reason"
  done < "dv/mutants/${list%:*}.tsv"
done
[ "$(grep -c '^m[0-9]' dv/mutants/waivers.tsv)" -le 2 ] || { echo "FAIL: over 2 waivers"; exit 1; }
[ $# -gt 0 ] && ids=("$@")

# Check every test against its list before anything is built
for id in "${ids[@]}"; do
  read -r -a words <<< "${test[$id]:?$id is not in the table}"
  if [ "${words[0]}" = unit ]; then
    grep -qx "${words[*]:1}" dv/tests/cases/unit_tests.list
  else
    grep -qE "^${words[0]} +${words[1]} +${words[2]} +[0-9]+( +\+[^ ]+)* *$" \
      dv/tests/cases/tests.txt
  fi || { echo "FAIL: $id test ${test[$id]} is not listed"; exit 1; }
done

# Build the top-level testbench, from the base objects of the build where they exist
build_top() {
  local tree=$1 build=$2 make_jobs=$3 base=$out/base/obj-$2 options list top checkers extra
  local sources groups
  [ -x "$tree/sim-$build" ] && return
  grep -q "^BUILD_$build :=" "$tree/builds.mk" || return
  read -r -a options <<< "$(printf 'p:\n\t$(info $(BUILD_$(NAME)))\n\t@:\n' |
    make -s --no-print-directory -f "$tree/builds.mk" -f - p NAME="$build" | tr -d '\\')"
  read -r list top checkers extra <<< "$(family_of "$build")"

  # Take the sources of the build's family. A family keeps its own output groups,
  # because the rename testbench's classes then compile in half the time and a mutant
  # still changes only a model file. A build without its bound checkers fails, because
  # its mutants would go without the checkers' kills.
  mapfile -t sources < <(cd "$tree" && family_sources "$build")
  [[ "${sources[*]}" == *_binds.sv* ]] || { echo "build $build: no bound checkers"; return 1; }
  groups=(--output-groups 8)
  if [ "$list" != - ]; then
    groups=()
    sources+=("-I$checkers" $extra)
  fi

  (cd "$tree" && verilator --cc --exe --main --timing --assert -j 1 -fno-dfg \
    --timescale 1ns/1ps --x-initial unique --x-assign unique --top-module "$top" \
    +1364-2005ext+v -Irtl -Idv/env -Idv/tests -Idv/checkers "${options[@]}" "${sources[@]}" \
    "${groups[@]}" --Mdir "gen-$build" -o "../sim-$build") || return

  # Keep the base copy of every file that did not change, so that make skips it
  mkdir -p "$tree/obj-$build"
  [ -d "$base" ] && cp -a "$base/." "$tree/obj-$build"
  for generated in "$tree/gen-$build"/*; do
    cmp -s "$generated" "$tree/obj-$build/${generated##*/}" || cp "$generated" "$tree/obj-$build"
  done
  rm -rf "$tree/gen-$build"
  make -C "$tree/obj-$build" -f "V$top.mk" -j "$make_jobs" OPT_FAST=-O0 OPT_SLOW=-O0 \
    OPT_GLOBAL=-O0
}
export out
export -f build_top

# Build and run one test in a tree, and print its verdict
run_test() {
  local tree=$1 make_jobs=$2 words log pass code cycles plusargs
  read -r -a words <<< "$3"
  if [ "${words[0]}" = unit ]; then
    log=$tree/unit/logs/${words[1]}-${words[2]}-${words[3]}-${words[4]}.log
    pass="^PASS pyr_${words[1]} ${words[3]} ${words[4]}"
    PYR_JOBS=$make_jobs PYR_UNIT_OUT=$tree/unit timeout "$limit" bash \
      "$tree/dv/unit/run_unit_tests.sh" "^${words[*]:1}\$" > "$tree/build.log" 2>&1
    code=$?
    grep -q "(no build)" "$tree/build.log" && { echo "no-kill build error"; return; }
  else
    log=$tree/${words[0]}-${words[1]}-${words[2]}.log
    pass="^PASS ${words[*]}\$"
    read -r _ _ _ cycles plusargs < <(grep -E "^${words[0]} +${words[1]} +${words[2]} " \
      "$tree/dv/tests/cases/tests.txt")
    timeout "$limit" bash -c 'build_top "$@"' build "$tree" "${words[1]}" "$make_jobs" \
      > "$tree/build.log" 2>&1
    [ -x "$tree/sim-${words[1]}" ] || { echo "no-kill build error"; return; }
    timeout "$limit" "$tree/sim-${words[1]}" +test="${words[0]}" +build="${words[1]}" \
      +seed="${words[2]}" +cycles="$cycles" $plusargs +verilator+rand+reset+2 \
      +verilator+seed+"$(seed_hash "${words[2]}")" > "$log" 2>&1
    code=$?
  fi

  # Count an assertion, a model or testbench error and the cycle watchdog as a kill
  if [ "$code" -eq 124 ] || grep -q "timed out after" "$tree/build.log"; then
    echo "no-kill wall-clock time-out"
  elif [ "$code" -eq 0 ] && grep -q "$pass" "$log" && ! grep -q "%Error" "$log"; then
    echo pass
  elif grep -qE "Assertion failed|ERROR|error:|^FAIL" "$log" 2> /dev/null; then
    echo "killed $(grep -m1 -E "Assertion failed|ERROR|error:|^FAIL" "$log" | cut -c1-200)"
  else
    echo "no-kill crash without a failure report, exit code $code"
  fi
}

# Put the mutant into a copy of the tree, following its line through later edits
run_mutant() {
  local id=$1 dir=$out/$1 begin=$SECONDS copied="" number verdict detail
  rm -rf "$dir" && mkdir -p "$dir"
  git archive "$commit" rtl dv builds.mk | tar -x -C "$dir" || copied=no
  number=$(git diff -U0 "${drawn[$id]}" "$commit" -- "${file[$id]}" | awk -v n="${line[$id]}" '
    /^@@/ {
      split(substr($2, 2), a, ","); split(substr($3, 2), b, ",")
      removed = (2 in a) ? a[2] : 1; added = (2 in b) ? b[2] : 1
      if (removed == 0) { if (a[1] < n) shift += added }
      else if (a[1] <= n && n < a[1] + removed) gone = 1
      else if (a[1] + removed <= n) shift += added - removed
    }
    END { print gone ? 0 : n + shift }')
  if [ -n "$copied" ]; then
    verdict="no-kill the copy of the tree failed"
  elif [ "${baseline[${test[$id]}]}" != pass ]; then
    verdict="not-run the test does not pass without the mutant"
  elif ! OLD=${old[$id]} NEW=${new[$id]} awk -v n="$number" '
      FNR == n { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text); found = text == ENVIRON["OLD"]
                 if (found) $0 = substr($0, 1, match($0, /[^ \t]/) - 1) ENVIRON["NEW"] }
      { print } END { exit !found }' "$dir/${file[$id]}" > "$dir/mutated.v"; then
    verdict="no-kill line gone"
  else
    mv "$dir/mutated.v" "$dir/${file[$id]}"
    git diff --no-index "$out/base/${file[$id]}" "$dir/${file[$id]}" > "$dir/mutant.diff"
    verdict=$(run_test "$dir" 1 "${test[$id]}")
    rm -rf "$dir"/obj-* "$dir"/unit/*-*/
  fi
  [ "$verdict" = pass ] && verdict=${note[$id]:-survived}
  echo "$id ${file[$id]}:$number (${test[$id]}, $((SECONDS - begin)) s): $verdict"
  detail=${verdict#"${verdict%% *}"}
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "${verdict%% *}" "$((SECONDS - begin))" \
    "${test[$id]}" "$commit" "${detail# }" > "$dir/result"
}

# Copy the tree for the design without mutants
rm -rf "$out/base" && mkdir -p "$out/base"
git archive "$commit" rtl dv builds.mk | tar -x -C "$out/base" ||
  { echo "FAIL: the copy of the tree in $out/base failed"; exit 1; }

# Take the testbench families of the commit
source "$out/base/dv/families.sh" || { echo "FAIL: no testbench families in $commit"; exit 1; }
export -f family_of family_sources

# Run each test on the design without mutants
for id in "${ids[@]}"; do
  [ -n "${baseline[${test[$id]}]:-}" ] && continue
  cost[${test[$id]}]=$SECONDS
  baseline[${test[$id]}]=$(run_test "$out/base" "$jobs" "${test[$id]}")
  cost[${test[$id]}]=$((SECONDS - cost[${test[$id]}]))
  echo "base ${test[$id]}: ${baseline[${test[$id]}]} after $((SECONDS - start)) s"
done

# Run the mutants side by side, those of the slowest builds first
echo "mutants: ${#ids[@]} rows against $commit, $jobs at a time"
for id in $(for id in "${ids[@]}"; do echo "${cost[${test[$id]}]} $id"; done | sort -rn | cut -d' ' -f2); do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_mutant "$id" &
done
wait
rm -rf "$out"/base/obj-* "$out"/base/unit/*-*/

# Pass only when every row is killed, equivalent or waived
printf 'id\toutcome\tseconds\ttest\tcommit\tdetail\n' > "$out/results.tsv"
for id in "${ids[@]}"; do
  # A missing or empty result, after a full disk for example, is no kill
  grep -s "^$id"$'\t' "$out/$id/result" || printf '%s\tno-kill\t\t\t\tno result written\n' "$id"
done >> "$out/results.tsv"
count() { cut -f2 "$out/results.tsv" | grep -cx "$1"; }
echo "$(count killed) killed, $(count survived) survived, $(count not-run) not run," \
  "$(count equivalent) equivalent, $(count waived) waived, $(count no-kill) no kill" \
  "in $((SECONDS - start)) s with $jobs jobs"
! cut -f2 "$out/results.tsv" | grep -qE '^(survived|no-kill|not-run)$'

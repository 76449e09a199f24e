#!/usr/bin/env bash
# Unit testbench runner

set -uo pipefail

if [[ ${1:-} == -h || ${1:-} == --help ]]; then
  echo "usage: dv/unit/run_unit_tests.sh [pattern]"
  echo "Runs the lines of dv/tests/cases/unit_tests.list that match the grep pattern,"
  echo "PYR_JOBS at a time (default 2), or with the jobs of a calling make."
  echo "A failing line listed in dv/tests/known_failures.txt as 'unit LINE REASON' counts as known."
  exit 0
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${PYR_UNIT_OUT:-$root/build/check/unit}
list=$root/dv/tests/cases/unit_tests.list
known_list=$root/dv/tests/known_failures.txt
jobs=${PYR_JOBS:-2}
timeout_s=${PYR_UNIT_TIMEOUT:-900}
pattern=${1:-.}

cd "$root"
mkdir -p "$out/logs"
out=$(cd "$out" && pwd)

# Read the -G options of a build from builds.mk, without the shell escapes
build_options() {
  make -s --no-print-directory -f builds.mk -f - show BUILD="$1" <<'MAKE' | tr -d '\\'
show:
	$(info $(BUILD_$(BUILD)))
	@:
MAKE
}

# Check the tools before anything else
for tool in verilator make timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# Build one unit and build pair, then compile with the jobs of the calling
# make. The RTL is linted on its own, so warnings do not stop this build. Low
# C++ optimization halves the build and costs these short runs little.
build_unit() {
  local unit=$1 build=$2 dir=$out/$1-$2 log=$out/logs/$1-$2.build.log options sources
  local start=$SECONDS
  read -r -a options <<< "$(build_options "$build")"
  if [[ $unit == ref_model ]]; then
    sources=(--timescale 1ns/1ps -Idv/env -Idv/tb -Idv/tests --top-module ref_model_selftest
             dv/tb/pyr_tb_if.sv dv/env/pyr_tb_pkg.sv dv/unit/ref_model_selftest.sv)
  else
    sources=(-Irtl -Idv/checkers -Idv/unit --top-module "pyr_${unit}_tb"
             -f rtl/pyr.f dv/checkers/pyr_bank_read_chk.sv dv/checkers/pyr_progress_chk.sv
             "dv/unit/pyr_${unit}_tb.sv")
  fi
  echo "build $unit $build"
  rm -rf "$dir"
  if verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-WIDTH \
      --x-initial unique --x-assign unique -Mdir "$dir" -o simv "${options[@]}" "${sources[@]}" \
      > "$log" 2>&1 \
      && make -s --no-print-directory -C "$dir" -f "V$(top_of "$unit").mk" \
        OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-Og >> "$log" 2>&1 \
      && [ -x "$dir/simv" ]; then
    echo "build $unit $build: done in $((SECONDS - start)) s"
    return 0
  fi
  echo "build $unit $build: failed, see $log"
  return 1
}

# Name the top module of a unit testbench
top_of() {
  if [[ $1 == ref_model ]]; then
    echo ref_model_selftest
  else
    echo "pyr_$1_tb"
  fi
}

# Run one test from random initial state and report it
run_unit() {
  local unit=$1 build=$2 test=$3 seed=$4 line="$1 $2 $3 $4"
  local dir=$out/$1-$2 log=$out/logs/$1-$2-$3-$4.log verdict=$out/logs/$1-$2-$3-$4.verdict
  local start=$SECONDS status seconds pass_line reason reason_known
  if [[ ! -x "$dir/simv" ]]; then
    echo "FAIL $line (no build)"
    echo fail > "$verdict"
    return
  fi
  reason_known=$(awk -v key="$line" '$1 == "unit" && $2 " " $3 " " $4 " " $5 == key {
    $1 = $2 = $3 = $4 = $5 = ""; sub(/^ +/, ""); print ($0 == "" ? "no reason given" : $0); exit }' \
    "$known_list" 2> /dev/null)
  timeout "$timeout_s" "$dir/simv" "+test=$test" "+seed=$seed" +verilator+rand+reset+2 \
    > "$log" 2>&1
  status=$?
  seconds=$((SECONDS - start))
  pass_line="^PASS pyr_$unit $test $seed"
  [[ $unit == ref_model ]] && pass_line="PASS ref_model_selftest"
  if [[ $status -eq 0 ]] && grep -q "$pass_line" "$log" \
      && ! grep -q "%Error" "$log"; then
    echo "PASS $line (${seconds} s)"
    [[ -n $reason_known ]] && echo "note: $line passes but is listed in $known_list"
    echo pass > "$verdict"
  elif [[ -n $reason_known ]]; then
    echo "KNOWN $line (${seconds} s): $reason_known"
    echo known > "$verdict"
  else
    reason=$(grep -m1 -E "^ERROR|%Error|^FAIL" "$log" || true)
    [[ $status -eq 124 ]] && reason="timed out after $timeout_s s"
    echo "FAIL $line (${seconds} s): ${reason:-no PASS line}"
    echo fail > "$verdict"
  fi
}

# Pick the lines and their builds
lines=()
pairs=()
while read -r unit build test seed; do
  case "$unit" in ''|'#'*) continue ;; esac
  line="$unit $build $test $seed"
  grep -q -- "$pattern" <<< "$line" || continue
  lines+=("$line")
  [[ " ${pairs[*]} " == *" $unit-$build "* ]] || pairs+=("$unit-$build")
done < "$list"

# Write a makefile in which each test waits for its own build only
plan=$out/plan.mk
{
  echo "SHELL := /bin/bash"
  printf 'all:'
  for line in "${lines[@]}"; do
    read -r unit build test seed <<< "$line"
    printf ' %s' "$out/logs/$unit-$build-$test-$seed.verdict"
  done
  printf '\n'
  for pair in "${pairs[@]}"; do
    unit=${pair%%-*}
    build=${pair#*-}
    if grep -q "^BUILD_$build :=" builds.mk; then
      printf '%s:\n\t+@build_unit %s %s\n' "$out/$pair/simv" "$unit" "$build"
    else
      printf '%s:\n\t@echo "build %s %s: not in builds.mk"; false\n' "$out/$pair/simv" \
        "$unit" "$build"
    fi
  done
  for line in "${lines[@]}"; do
    read -r unit build test seed <<< "$line"
    printf '%s: %s\n\t@run_unit %s %s %s %s\n' "$out/logs/$unit-$build-$test-$seed.verdict" \
      "$out/$unit-$build/simv" "$unit" "$build" "$test" "$seed"
  done
} > "$plan"

# Run the plan; a test whose build failed reports itself after the others
for line in "${lines[@]}"; do
  read -r unit build test seed <<< "$line"
  rm -f "$out/logs/$unit-$build-$test-$seed.verdict"
done
for pair in "${pairs[@]}"; do
  rm -f "$out/$pair/simv"
done
export out timeout_s known_list
export -f build_unit build_options top_of run_unit
make_jobs=(-j "$jobs")
[[ " ${MAKEFLAGS:-} " == *jobserver* ]] && make_jobs=()
make -k -s --no-print-directory "${make_jobs[@]}" -f "$plan" all

passed=0
failed=0
known=0
for line in "${lines[@]}"; do
  read -r unit build test seed <<< "$line"
  verdict=$out/logs/$unit-$build-$test-$seed.verdict
  if [[ ! -f "$verdict" ]]; then
    echo "FAIL $line (no build)"
    failed=$((failed + 1))
  elif [[ $(cat "$verdict") == pass ]]; then
    passed=$((passed + 1))
  elif [[ $(cat "$verdict") == known ]]; then
    known=$((known + 1))
  else
    failed=$((failed + 1))
  fi
done

if [[ $known -gt 0 ]]; then
  echo "$passed passed, $failed failed, $known known"
else
  echo "$passed passed, $failed failed"
fi
[[ $failed -eq 0 && $passed -gt 0 ]]

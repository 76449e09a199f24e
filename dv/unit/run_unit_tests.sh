#!/usr/bin/env bash
# Unit testbench runner

set -uo pipefail

if [[ ${1:-} == -h || ${1:-} == --help ]]; then
  echo "usage: dv/unit/run_unit_tests.sh [pattern]"
  echo "Runs the lines of dv/tests/cases/unit_tests.list that match the grep pattern."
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

passed=0
failed=0
known=0
declare -A built

# Read the known failures, the lines of the known list that start with unit
declare -A known_reason=()
if [[ -f $known_list ]]; then
  while read -r tag unit build test seed reason; do
    [[ $tag == unit ]] || continue
    known_reason["$unit $build $test $seed"]=${reason:-no reason given}
  done < "$known_list"
fi

while read -r unit build test seed; do
  case "$unit" in ''|'#'*) continue ;; esac
  line="$unit $build $test $seed"
  grep -q -- "$pattern" <<< "$line" || continue

  dir=$out/$unit-$build
  log=$out/logs/$unit-$build-$test-$seed.log

  # Build each unit and build pair once
  if [[ -z "${built[$unit-$build]:-}" ]]; then
    if ! grep -q "^BUILD_$build :=" builds.mk; then
      echo "build $unit $build: not in builds.mk"
      built[$unit-$build]=failed
    else
      echo "build $unit $build"
      read -r -a options <<< "$(build_options "$build")"
      if [[ $unit == ref_model ]]; then
        sources=(--timescale 1ns/1ps -Idv/env -Idv/tb -Idv/tests --top-module ref_model_selftest
                 dv/tb/pyr_tb_if.sv dv/env/pyr_tb_pkg.sv dv/unit/ref_model_selftest.sv)
      else
        sources=(-Irtl -Idv/checkers -Idv/unit --top-module "pyr_${unit}_tb"
                 -f rtl/pyr.f dv/checkers/pyr_bank_read_chk.sv dv/checkers/pyr_progress_chk.sv
                 "dv/unit/pyr_${unit}_tb.sv")
      fi
      rm -rf "$dir"
      # The RTL is linted on its own, so warnings do not stop this build. Low
      # C++ optimization halves the build and costs these short runs little.
      if verilator --binary --timing --assert -Wno-fatal -Wno-WIDTH \
          --x-initial unique --x-assign unique -j "$jobs" -CFLAGS -O1 \
          -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
          -Mdir "$dir" -o simv "${options[@]}" "${sources[@]}" \
          > "$out/logs/$unit-$build.build.log" 2>&1; then
        built[$unit-$build]=ok
      else
        echo "build $unit $build: failed, see $out/logs/$unit-$build.build.log"
        built[$unit-$build]=failed
      fi
    fi
  fi

  if [[ "${built[$unit-$build]}" != ok ]]; then
    echo "FAIL $line (no build)"
    failed=$((failed + 1))
    continue
  fi
  reason_known=${known_reason["$line"]:-}

  # Run one test from random initial state
  start=$SECONDS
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
    passed=$((passed + 1))
  elif [[ -n $reason_known ]]; then
    echo "KNOWN $line (${seconds} s): $reason_known"
    known=$((known + 1))
  else
    reason=$(grep -m1 -E "^ERROR|%Error|^FAIL" "$log" || true)
    [[ $status -eq 124 ]] && reason="timed out after $timeout_s s"
    echo "FAIL $line (${seconds} s): ${reason:-no PASS line}"
    failed=$((failed + 1))
  fi
done < "$list"

if [[ $known -gt 0 ]]; then
  echo "$passed passed, $failed failed, $known known"
else
  echo "$passed passed, $failed failed"
fi
[[ $failed -eq 0 && $passed -gt 0 ]]

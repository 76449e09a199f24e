#!/usr/bin/env bash
# Check that every formal property has its concurrent twin in a test build

set -u -o pipefail
cd "$(dirname "$0")/.."

out=build/formal/twins
builds="t1b4 t2b8"
fire=1

# A twin fired on purpose: the fault of run_faults.sh, the twin it must fire
# and its checker instance, and the test, build, seed and cycles that run it
fire_fault="hold_forced kill_write_held u_write_chk random t1b4 cedar 4000"

while [ $# -gt 0 ]; do
  case "$1" in
    --out) out=$2; shift 2 ;;
    --builds) builds=$2; shift 2 ;;
    --no-fire) fire=0; shift ;;
    *) echo "usage: formal/check_twins.sh [--out DIR] [--builds LIST] [--no-fire]" >&2; exit 2 ;;
  esac
done

# Each formal property, the bound checker instance that holds its twin, and
# the formal task that proves it
twins=(
  "read_slot_bank u_bank_read_chk read"
  "read_slot_row u_bank_read_chk read"
  "read_port_shared u_bank_read_chk read"
  "read_bank_limit u_bank_read_chk read"
  "write_bank_limit u_bank_write_chk write"
  "write_tag_once u_bank_write_chk write"
  "cmpl_live u_top_chk cmpl"
  "cmpl_issued u_top_chk cmpl"
  "cmpl_distinct u_top_chk cmpl"
  "result_once u_top_chk cmpl"
  "cmpl_in_time u_top_chk cmpl"
  "kill_write_direct u_write_chk kill"
  "kill_write_held u_write_chk kill"
  "guard_span_exact u_guard_chk guard"
  "guard_kill_apart u_guard_chk guard"
  "guard_leave_gone u_guard_chk guard"
  "guard_oldest_thread u_guard_chk guard"
  "guard_oldest_once u_guard_chk guard"
  "progress_bound u_guard_chk progress"
)

passed=0
failed=0

# Report a result and count it
record() {
  local label=$1 status=$2 detail=$3
  if [ "$status" = pass ]; then
    passed=$((passed + 1))
    echo "PASS  $label ($detail)"
  else
    failed=$((failed + 1))
    echo "FAIL  $label ($detail)"
  fi
}

# Print the -G options of a build, one per line
build_options() {
  printf 'print:\n\t@printf "%%s\\n" "$(origin BUILD_$(NAME))" $(BUILD_$(NAME))\n' |
    make -s --no-print-directory -f builds.mk -f - print NAME="$1" |
    { read -r origin; [ "$origin" != undefined ] || exit 1; cat; }
}

if ! command -v verilator > /dev/null; then
  record "tool verilator" fail "not found on PATH"
  echo "$passed passed, $failed failed"
  exit 1
fi

# Sources as the test runner builds them, checkers and binds included
sources=(-f rtl/pyr.f dv/tb/pyr_tb_if.sv dv/env/pyr_tb_pkg.sv dv/tb/pyr_tb_top.sv)
for file in dv/checkers/*.vlt; do
  sources+=("$file")
done
for file in dv/checkers/*.sv; do
  [ "$file" = dv/checkers/pyr_binds.sv ] || sources+=("$file")
done
sources+=(dv/checkers/pyr_binds.sv)

# Translate each build with assertions on, as the test runner does, and look
# for every twin in the generated model
for build in $builds; do
  dir=$out/$build
  rm -rf "$dir"
  mkdir -p "$dir"
  if ! options=$(build_options "$build"); then
    record "$build" fail "not defined in builds.mk"
    continue
  fi
  mapfile -t gopts <<< "$options"
  [ -n "${gopts[0]:-}" ] || gopts=()
  echo "translate $build"
  if ! verilator --cc --timing --assert --timescale 1ns/1ps --top-module pyr_tb_top \
      +1364-2005ext+v -Irtl -Idv/env -Idv/tests -Idv/checkers "${gopts[@]}" "${sources[@]}" \
      --Mdir "$dir/obj" > "$dir/verilator.log" 2>&1; then
    record "$build" fail "Verilator failed, see $dir/verilator.log"
    continue
  fi
  for twin in "${twins[@]}"; do
    read -r label instance task <<< "$twin"
    count=$(cat "$dir"/obj/*.cpp | grep -o "\"pyr_tb_top\.[^\"]*\.$instance\.[^\"]*\b$label\"" | sort -u |
      wc -l)
    if [ "$count" -gt 0 ]; then
      record "$build $label" pass "$count instances in $instance, proven by task $task"
    else
      record "$build $label" fail "no assertion in $instance"
    fi
  done
done

# Fire one twin in a top-level test on a copy of the RTL with a planted bug
if [ $fire -eq 1 ]; then
  read -r fault label instance test build seed cycles <<< "$fire_fault"
  dir=$out/fire
  rm -rf "$dir"
  mkdir -p "$dir"
  echo "fire $label: fault $fault, test $test $build $seed"
  fault_sources=("+incdir+$dir/rtl")
  while read -r file; do
    case "$file" in ''|+*) continue ;; esac
    fault_sources+=("$dir/rtl/$(basename "$file")")
  done < rtl/pyr.f
  if ! bash formal/run_faults.sh --copy "$dir/rtl" "$fault" > "$dir/fault.log" 2>&1 ||
      ! grep -q "^PASS  fault $fault written" "$dir/fault.log"; then
    record "fire $label" fail "fault $fault not written, see $dir/fault.log"
  elif ! options=$(build_options "$build"); then
    record "fire $label" fail "$build not defined in builds.mk"
  else
    mapfile -t gopts <<< "$options"
    [ -n "${gopts[0]:-}" ] || gopts=()
    if ! verilator --binary --timing --assert -j 2 --timescale 1ns/1ps \
        -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
        --x-initial unique --x-assign unique --top-module pyr_tb_top +1364-2005ext+v \
        -I"$dir/rtl" -Idv/env -Idv/tests -Idv/checkers "${gopts[@]}" "${fault_sources[@]}" \
        "${sources[@]:2}" --Mdir "$dir/obj" -o ../Vpyr_tb > "$dir/verilator.log" 2>&1; then
      record "fire $label" fail "Verilator failed, see $dir/verilator.log"
    else
      timeout 600 "$dir/Vpyr_tb" +test="$test" +build="$build" +seed="$seed" +cycles="$cycles" \
        > "$dir/test.log" 2>&1
      code=$?
      first=$(grep -m1 -E 'Assertion failed|%Error' "$dir/test.log")
      if [ $code -ne 0 ] && grep -q "Assertion failed in [^ ]*\.$instance\.[^ ]*\b$label\b" "$dir/test.log"; then
        record "fire $label" pass "fault $fault, ${first:0:160}"
      else
        record "fire $label" fail "exit code $code, first error: ${first:-none}, see $dir/test.log"
      fi
    fi
  fi
fi

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

#!/usr/bin/env bash
# Check that every formal property has its concurrent twin in a test build

set -u -o pipefail
cd "$(dirname "$0")/.."

out=build/formal/twins
builds="t1b4 t2b8"

while [ $# -gt 0 ]; do
  case "$1" in
    --out) out=$2; shift 2 ;;
    --builds) builds=$2; shift 2 ;;
    *) echo "usage: formal/check_twins.sh [--out DIR] [--builds LIST]" >&2; exit 2 ;;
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

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

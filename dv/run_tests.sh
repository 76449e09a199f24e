#!/usr/bin/env bash
# Top-level test runner

set -u -o pipefail
cd "$(dirname "$0")/.."

out=build/tests
filter=""
jobs=2
cores=$(nproc)
build_jobs=$(( cores / jobs > 2 ? cores / jobs : 2 ))
test_timeout=600

while [ $# -gt 0 ]; do
  case "$1" in
    --out) out=$2; shift 2 ;;
    --filter) filter=$2; shift 2 ;;
    *) echo "usage: dv/run_tests.sh [--out DIR] [--filter REGEX]" >&2; exit 2 ;;
  esac
done

test_list=dv/tests/cases/tests.txt
known_list=dv/tests/known_failures.txt
mkdir -p "$out/logs"

passed=0
failed=0
known=0

# Report a result and count it
record() {
  local label=$1 status=$2 reason=$3
  case "$status" in
    pass) passed=$((passed + 1)); echo "PASS  $label" ;;
    known) known=$((known + 1)); echo "KNOWN $label ($reason)" ;;
    *) failed=$((failed + 1)); echo "FAIL  $label ($reason)" ;;
  esac
}

# Same hash as pyr_seed_hash in the testbench (FNV-1a), cut to the 31 bits
# that +verilator+seed accepts
seed_hash() {
  local name=$1 hash=2166136261 i code
  for ((i = 0; i < ${#name}; i++)); do
    printf -v code '%d' "'${name:i:1}"
    hash=$(( ((hash ^ code) * 16777619) & 0xFFFFFFFF ))
  done
  echo $(( hash & 0x7FFFFFFF ))
}

# Print the -G options of a build, one per line, or fail if it is not defined
build_options() {
  local build=$1
  printf 'print:\n\t@printf "%%s\\n" "$(origin BUILD_$(NAME))" $(BUILD_$(NAME))\n' |
    make -s --no-print-directory -f builds.mk -f - print NAME="$build" |
    { read -r origin; [ "$origin" != undefined ] || exit 1; cat; }
}

# Read the test list
tests=()
if [ ! -f "$test_list" ]; then
  record "test list" fail "$test_list missing"
else
  while read -r name build seed cycles extra; do
    case "$name" in ''|'#'*) continue ;; esac
    if [ -z "$cycles" ] || [ -n "$extra" ] || ! [[ "$cycles" =~ ^[0-9]+$ ]]; then
      record "test list: $name $build $seed $cycles $extra" fail "unparsed line"
      continue
    fi
    if [ -n "$filter" ] && ! [[ "$name $build $seed" =~ $filter ]]; then continue; fi
    tests+=("$name $build $seed $cycles")
  done < "$test_list"
fi

# Read the known failures
declare -A known_reason=()
if [ -f "$known_list" ]; then
  while read -r name build seed reason; do
    case "$name" in ''|'#'*) continue ;; esac
    known_reason["$name $build $seed"]=${reason:-no reason given}
  done < "$known_list"
fi

# Testbench sources, with the bound checkers once their bind file exists
sources=(-f rtl/pyr.f dv/tb/pyr_tb_if.sv dv/env/pyr_tb_pkg.sv dv/tb/pyr_tb_top.sv)
if [ -f dv/checkers/pyr_binds.sv ]; then
  for file in dv/checkers/*.vlt; do
    [ -f "$file" ] && sources+=("$file")
  done
  for file in dv/checkers/*.sv; do
    [ "$file" = dv/checkers/pyr_binds.sv ] || sources+=("$file")
  done
  sources+=(dv/checkers/pyr_binds.sv)
else
  echo "note: dv/checkers/pyr_binds.sv not present, building without bound checkers"
fi

# Build one parameter set
build_one() {
  local build=$1 dir=$out/$1 start=$SECONDS options
  mkdir -p "$dir"
  rm -f "$dir/Vpyr_tb"
  if ! options=$(build_options "$build"); then
    echo "build $build is not defined in builds.mk" > "$dir/build.log"
    return 1
  fi
  mapfile -t gopts <<< "$options"
  [ -n "${gopts[0]:-}" ] || gopts=()
  echo "build $build: start ${gopts[*]}"
  # Compile at -O1, which builds much faster than -O2 and runs as fast here
  if verilator --binary --timing --assert -j "$build_jobs" --timescale 1ns/1ps \
      -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
      --x-initial unique --x-assign unique --top-module pyr_tb_top +1364-2005ext+v \
      -Irtl -Idv/env -Idv/tests -Idv/checkers "${gopts[@]}" "${sources[@]}" \
      --Mdir "$dir/obj" -o ../Vpyr_tb > "$dir/build.log" 2>&1; then
    echo "build $build: done in $((SECONDS - start)) s"
  else
    echo "build $build: FAILED, see $dir/build.log"
    return 1
  fi
}

# Build every parameter set in the list, two at a time
builds=()
for line in "${tests[@]}"; do
  read -r _ build _ _ <<< "$line"
  [[ " ${builds[*]} " == *" $build "* ]] || builds+=("$build")
done
running=0
for build in "${builds[@]}"; do
  build_one "$build" &
  running=$((running + 1))
  if [ $running -ge $jobs ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Run one test and leave its verdict in a file
run_one() {
  local name=$1 build=$2 seed=$3 cycles=$4
  local label="$name $build $seed" log=$out/logs/${name}_${build}_${seed}.log
  local verdict=$out/logs/${name}_${build}_${seed}.verdict code reason
  if [ ! -x "$out/$build/Vpyr_tb" ]; then
    echo "fail build $build missing" > "$verdict"
    return
  fi
  echo "start $label ($cycles cycles)"
  timeout "$test_timeout" "$out/$build/Vpyr_tb" +test="$name" +build="$build" +seed="$seed" \
    +cycles="$cycles" +verilator+rand+reset+2 +verilator+seed+"$(seed_hash "$seed")" \
    > "$log" 2>&1
  code=$?
  if [ $code -eq 124 ]; then
    echo "fail time-out after $test_timeout s" > "$verdict"
  elif [ $code -ne 0 ]; then
    reason=$(grep -m1 -E 'error:|ERROR|^FAIL|%Error' "$log" || tail -n 1 "$log")
    echo "fail exit code $code, ${reason:0:160}" > "$verdict"
  elif ! grep -qx "PASS $label" "$log"; then
    echo "fail no PASS line" > "$verdict"
  else
    echo "pass" > "$verdict"
  fi
}

# Run the tests, two at a time, and report each as it ends
running=0
pending=()
report_done() {
  local keep=() line verdict status reason name build seed
  for line in "${pending[@]}"; do
    read -r name build seed _ <<< "$line"
    verdict=$out/logs/${name}_${build}_${seed}.verdict
    if [ ! -f "$verdict" ]; then
      keep+=("$line")
      continue
    fi
    read -r status reason < "$verdict"
    if [ "$status" != pass ] && [ -n "${known_reason["$name $build $seed"]:-}" ]; then
      status=known
      reason=${known_reason["$name $build $seed"]}
    elif [ "$status" = pass ] && [ -n "${known_reason["$name $build $seed"]:-}" ]; then
      echo "note: $name $build $seed passes but is listed in $known_list"
    fi
    record "$name $build $seed" "$status" "$reason"
  done
  pending=("${keep[@]}")
}
for line in "${tests[@]}"; do
  read -r name build seed cycles <<< "$line"
  rm -f "$out/logs/${name}_${build}_${seed}.verdict"
  run_one "$name" "$build" "$seed" "$cycles" &
  pending+=("$line")
  running=$((running + 1))
  if [ $running -ge $jobs ]; then
    wait -n
    running=$((running - 1))
    report_done
  fi
done
wait
report_done

# Unit testbenches
if [ -f dv/unit/run_unit_tests.sh ]; then
  echo "unit tests: start"
  unit_log=$out/logs/unit.log
  PYR_UNIT_OUT="$(cd "$out" && pwd)/unit" bash dv/unit/run_unit_tests.sh 2>&1 | tee "$unit_log"
  unit_code=${PIPESTATUS[0]}
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$unit_log" | tail -1)
  if [ -z "$summary" ]; then
    record "unit tests" fail "no summary line, exit code $unit_code"
  else
    read -r unit_passed _ unit_failed _ <<< "${summary//,/}"
    passed=$((passed + unit_passed))
    failed=$((failed + unit_failed))
    if [ "$unit_code" -ne 0 ] && [ "$unit_failed" -eq 0 ]; then
      record "unit tests" fail "exit code $unit_code with no failure counted"
    fi
  fi
else
  echo "note: dv/unit/run_unit_tests.sh not present, no unit tests run"
fi

summary="$passed passed, $failed failed"
[ $known -gt 0 ] && summary="$summary, $known known"
echo "$summary"
[ $failed -eq 0 ]

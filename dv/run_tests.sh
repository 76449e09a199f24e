#!/usr/bin/env bash
# Top-level test runner

set -u -o pipefail
cd "$(dirname "$0")/.."
source dv/families.sh || exit 1

out=build/tests
filter=""
jobs=${PYR_JOBS:-2}
coverage=0
unit=1
test_timeout=600

usage() {
  echo "usage: dv/run_tests.sh [--out DIR] [--filter REGEX] [--jobs N] [--coverage] [--no-unit]" >&2
  exit 2
}

while [ $# -gt 0 ]; do
  case "$1" in
    --out) out=$2; shift 2 ;;
    --filter) filter=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --coverage) coverage=1; shift ;;
    --no-unit) unit=0; shift ;;
    -h|--help) usage ;;
    *) usage ;;
  esac
done
[[ "$jobs" =~ ^[1-9][0-9]*$ ]] || usage

test_list=dv/tests/cases/tests.txt
known_list=dv/tests/known_failures.txt
mkdir -p "$out/logs"
out=$(cd "$out" && pwd)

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

# Read the test list
tests=()
if [ ! -f "$test_list" ]; then
  record "test list" fail "$test_list missing"
else
  while read -r name build seed cycles extra; do
    case "$name" in ''|'#'*) continue ;; esac
    if [ -z "$cycles" ] || ! [[ "$cycles" =~ ^[0-9]+$ ]] || ! [[ "$extra" =~ ^(\+[^[:space:]]+( +|$))*$ ]]; then
      record "test list: $name $build $seed $cycles $extra" fail "unparsed line"
      continue
    fi
    if [ -n "$filter" ] && ! [[ "$name $build $seed" =~ $filter ]]; then continue; fi
    tests+=("$name $build $seed $cycles $extra")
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

# Models are verilated once per build and compiled at -Og, split finely and
# then grouped into eight files. Every file parses the model's root header (3
# MB on the default build), and the grouping takes a third off that build's
# processor time. On the default build -Og compiles in 90% of the processor
# time of -O1 and runs as fast, while -O0 compiles in 60% of it but runs ten
# times slower.
verilator_options=(--cc --exe --main --timing --assert --timescale 1ns/1ps
  --x-initial unique --x-assign unique --top-module pyr_tb_top +1364-2005ext+v
  --output-split 20000 --output-groups 8 -Irtl -Idv/env -Idv/tests -Idv/checkers)
compile_options=(OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-Og)
coverage_options=(--coverage-line --coverage-user)

# Pick the builds that carry coverage, COVERAGE_BUILDS and REN_COVERAGE_BUILDS
# of builds.mk
coverage_builds=""
if [ "$coverage" -eq 1 ]; then
  coverage_builds=$(printf 'print:\n\t@echo $(COVERAGE_BUILDS) $(REN_COVERAGE_BUILDS)\n' |
    make -s --no-print-directory -f builds.mk -f - print)
  if [ -z "$coverage_builds" ]; then
    record "coverage builds" fail "COVERAGE_BUILDS is empty or missing in builds.mk"
  fi
  echo "tests: coverage on builds $coverage_builds"
  rm -rf "$out/coverage"
  mkdir -p "$out/coverage"
fi

# Print the -G options of a build, one per line, or fail if it is not defined
build_options() {
  local build=$1
  printf 'print:\n\t@printf "%%s\\n" "$(origin BUILD_$(NAME))" $(BUILD_$(NAME))\n' |
    make -s --no-print-directory -f builds.mk -f - print NAME="$build" |
    { read -r origin; [ "$origin" != undefined ] || exit 1; cat; }
}

# Build one parameter set: verilate, then compile with the jobs of the
# calling make
build_one() {
  local build=$1 dir=$out/$1 start=$SECONDS options verilated TIMEFORMAT='%U %S'
  local sources verilator_options compile_options gopts coverage_options cpu lock=()
  read -r -a verilator_options <<< "$verilator_text"
  read -r -a compile_options <<< "$compile_text"
  if [[ " $coverage_builds " == *" $build "* ]]; then
    read -r -a coverage_options <<< "$coverage_text"
    verilator_options+=("${coverage_options[@]}")
  fi

  # Take the sources, top and options of the build's family
  local list top checkers extra extra_options index
  read -r list top checkers extra <<< "$(family_of "$build")"
  if [ "$list" != - ] && ! [ -f "$list" ]; then
    mkdir -p "$dir"
    echo "source list $list missing" > "$dir/build.log"
    echo "build $build: FAILED, source list $list missing"
    return 1
  fi
  mapfile -t sources < <(family_sources "$build")
  for ((index = 0; index < ${#verilator_options[@]}; index++)); do
    [ "${verilator_options[index]}" = --top-module ] && verilator_options[index + 1]=$top
  done
  if [ "$list" != - ]; then
    verilator_options+=("-I$checkers")
    [ -n "$extra" ] && read -r -a extra_options <<< "$extra" && verilator_options+=("${extra_options[@]}")

    # Drop the archive, which keeps members of an earlier build whose files
    # were grouped differently
    rm -f "$dir/obj/V${top}__ALL.a"
  fi
  mkdir -p "$dir"
  rm -f "$dir/Vpyr_tb"
  if ! options=$(build_options "$build"); then
    echo "build $build is not defined in builds.mk" > "$dir/build.log"
    echo "build $build: FAILED, not defined in builds.mk"
    return 1
  fi
  mapfile -t gopts <<< "$options"
  [ -n "${gopts[0]:-}" ] || gopts=()
  echo "build $build: start ${gopts[*]}${coverage_options:+ with coverage}"
  # Verilate one model at a time on request, because a full-size model needs
  # about 1 GB while Verilator runs. Both steps are timed in processor
  # seconds as well, for the CI estimates.
  [ "${PYR_ONE_VERILATOR:-0}" = 1 ] && lock=(flock "$out/verilator.lock")
  if ! { time "${lock[@]}" verilator "${verilator_options[@]}" "${gopts[@]}" "${sources[@]}" \
      --Mdir "$dir/obj" -o ../Vpyr_tb > "$dir/build.log" 2>&1; } 2> "$dir/verilator.cpu"; then
    echo "build $build: FAILED in verilator, see $dir/build.log"
    return 1
  fi
  verilated=$((SECONDS - start))
  if { time make -s --no-print-directory -C "$dir/obj" -f "V$top.mk" \
      "${compile_options[@]}" >> "$dir/build.log" 2>&1; } 2> "$dir/compile.cpu" \
      && [ -x "$dir/Vpyr_tb" ]; then
    cpu=$(cat "$dir/verilator.cpu" "$dir/compile.cpu" | awk '{ cpu[NR] = $1 + $2 }
      END { printf "%d processor s, %d in verilator", cpu[1] + cpu[2], cpu[1] }')
    echo "build $build: done in $((SECONDS - start)) s ($verilated s verilator), $cpu"
  else
    echo "build $build: FAILED in the C++ compile, see $dir/build.log"
    return 1
  fi
}

# Run one test, leave its verdict in a file and report it
run_one() {
  local name=$1 build=$2 seed=$3 cycles=$4 start=$SECONDS plusargs=("${@:5}")
  local label="$name $build $seed" base=$out/logs/${name}_${build}_${seed}
  local code reason status coverage_file=() known_text
  if [[ " $coverage_builds " == *" $build "* ]]; then
    coverage_file=(+verilator+coverage+file+"$out/coverage/${name}_${build}_${seed}.dat")
    rm -f "$out/coverage/${name}_${build}_${seed}.dat"
  fi
  timeout "$test_timeout" "$out/$build/Vpyr_tb" +test="$name" +build="$build" +seed="$seed" \
    +cycles="$cycles" +verilator+rand+reset+2 +verilator+seed+"$(seed_hash "$seed")" \
    "${plusargs[@]}" "${coverage_file[@]}" > "$base.log" 2>&1
  code=$?
  if [ $code -eq 124 ]; then
    echo "fail time-out after $test_timeout s" > "$base.verdict"
  elif [ $code -ne 0 ]; then
    reason=$(grep -m1 -E 'error:|ERROR|^FAIL|%Error' "$base.log" || tail -n 1 "$base.log")
    echo "fail exit code $code, ${reason:0:160}" > "$base.verdict"
  elif ! grep -qx "PASS $label" "$base.log"; then
    echo "fail no PASS line" > "$base.verdict"
  else
    echo "pass" > "$base.verdict"
  fi
  read -r status reason < "$base.verdict"
  known_text=$(awk -v key="$label" '$1 " " $2 " " $3 == key { $1 = $2 = $3 = ""; sub(/^ +/, ""); print; exit }' \
    "$known_list" 2> /dev/null)
  if [ "$status" = pass ]; then
    echo "PASS  $label ($((SECONDS - start)) s)"
  elif [ -n "$known_text" ]; then
    echo "KNOWN $label ($known_text)"
  else
    echo "FAIL  $label ($reason)"
  fi
}

# Collect the builds, largest first (issue width times registers), so that
# the longest compiles start first and small ones fill the gaps
builds=()
for line in "${tests[@]}"; do
  read -r _ build _ _ <<< "$line"
  [[ " ${builds[*]} " == *" $build "* ]] || builds+=("$build")
done
sized=()
for build in "${builds[@]}"; do
  width=8
  registers=512
  for option in $(build_options "$build" 2> /dev/null); do
    case "$option" in
      -GISSUE_WIDTH=*|-GWIDTH=*) width=${option#*=} ;;
      -GPREGS=*) registers=${option#*=} ;;
    esac
  done
  sized+=("$((width * registers)) ${#sized[@]} $build")
done
mapfile -t builds < <(printf '%s\n' "${sized[@]}" | sort -k1,1nr -k2,2n | awk '{print $3}')
[ -n "${builds[0]:-}" ] || builds=()

# Write a makefile in which every test waits for its own build only, so that
# tests of one build run while others still compile
plan=$out/plan.mk
{
  echo "SHELL := /bin/bash"
  echo ".PHONY: all unit"
  printf 'all:'
  for build in "${builds[@]}"; do
    printf ' %s' "$out/$build/Vpyr_tb"
  done
  for line in "${tests[@]}"; do
    read -r name build seed _ <<< "$line"
    printf ' %s' "$out/logs/${name}_${build}_${seed}.verdict"
  done
  [ "$unit" -eq 1 ] && [ -f dv/unit/run_unit_tests.sh ] && printf ' unit'
  printf '\n'
  for build in "${builds[@]}"; do
    printf '%s:\n\t+@build_one %s\n' "$out/$build/Vpyr_tb" "$build"
  done
  for line in "${tests[@]}"; do
    read -r name build seed cycles extra <<< "$line"
    printf '%s: %s\n\t@run_one %s %s %s %s %s\n' "$out/logs/${name}_${build}_${seed}.verdict" \
      "$out/$build/Vpyr_tb" "$name" "$build" "$seed" "$cycles" "$extra"
  done
  printf 'unit:\n\t+@PYR_UNIT_OUT=%s bash dv/unit/run_unit_tests.sh 2>&1 | tee %s; echo $${PIPESTATUS[0]} > %s\n' \
    "$out/unit" "$out/logs/unit.log" "$out/logs/unit.code"
} > "$plan"

# Run the plan with the jobs of a calling make, or with --jobs of our own
for line in "${tests[@]}"; do
  read -r name build seed _ <<< "$line"
  rm -f "$out/logs/${name}_${build}_${seed}.verdict"
done
rm -f "$out/logs/unit.log" "$out/logs/unit.code"
for build in "${builds[@]}"; do
  rm -f "$out/$build/Vpyr_tb"
done
export out coverage coverage_builds test_timeout known_list
export -f build_one build_options family_of family_sources run_one seed_hash
export verilator_text="${verilator_options[*]}" \
  compile_text="${compile_options[*]}" coverage_text="${coverage_options[*]}"
make_jobs=(-j "$jobs")
if [[ " ${MAKEFLAGS:-} " == *jobserver* ]]; then
  make_jobs=()
  echo "tests: ${#tests[@]} tests on ${#builds[@]} builds, with the jobs of the calling make"
else
  echo "tests: ${#tests[@]} tests on ${#builds[@]} builds, $jobs jobs"
fi
start=$SECONDS
make -k -s --no-print-directory "${make_jobs[@]}" -f "$plan" all
echo "tests: plan finished in $((SECONDS - start)) s"

# Count the verdicts; a test without one did not run
for line in "${tests[@]}"; do
  read -r name build seed _ <<< "$line"
  label="$name $build $seed"
  verdict=$out/logs/${name}_${build}_${seed}.verdict
  if [ ! -f "$verdict" ]; then
    record "$label" fail "not run, build $build failed, see $out/$build/build.log"
    continue
  fi
  read -r status reason < "$verdict"
  if [ "$status" != pass ] && [ -n "${known_reason["$label"]:-}" ]; then
    known=$((known + 1))
  elif [ "$status" = pass ]; then
    passed=$((passed + 1))
    if [ -n "${known_reason["$label"]:-}" ]; then
      echo "note: $label passes but is listed in $known_list"
    fi
  else
    failed=$((failed + 1))
  fi
done

# Add the unit tests
if [ "$unit" -eq 0 ]; then
  echo "note: unit tests left out (--no-unit)"
elif [ -f dv/unit/run_unit_tests.sh ]; then
  unit_log=$out/logs/unit.log
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$unit_log" 2> /dev/null | tail -1)
  if [ -z "$summary" ]; then
    record "unit tests" fail "no summary line in $unit_log"
  else
    read -r unit_passed _ unit_failed _ unit_known _ <<< "${summary//,/}"
    passed=$((passed + unit_passed))
    failed=$((failed + unit_failed))
    known=$((known + ${unit_known:-0}))
    unit_code=$(cat "$out/logs/unit.code" 2> /dev/null || echo missing)
    if [ "$unit_code" != 0 ] && [ "$unit_failed" -eq 0 ]; then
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

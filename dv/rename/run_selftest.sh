#!/usr/bin/env bash
# Rename testbench self-test

set -u -o pipefail
cd "$(dirname "$0")/../.."

out=${1:-build/ren_tb/selftest}
build=ren_t1w2
seed=thistle

# Each case corrupts one output once and names the error it must cause
cases=(
  "src_ready random src0 tag [0-9]+ ready [01], expected"
  "src_tag random src0 tag [0-9]+, expected"
  "dest_tag random destination tag [0-9]+ is not free"
  "rob random shown with ROB id"
  "hide_group random not shown although m_disp_ready"
  "ready_low random_flush still low, flush in cycle"
  "perf_log random stall bit"
)

# Build through the test runner, which also runs the build's random test
echo "selftest: building $build"
if ! bash dv/run_tests.sh --out "$out" --filter "^random $build " --no-unit; then
  echo "FAIL  build or random test of $build, see $out"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
for line in "${cases[@]}"; do
  read -r inject test pattern <<< "$line"
  log=$out/logs/selftest_$inject.log
  timeout 300 "$out/$build/Vpyr_tb" +test="$test" +build="$build" +seed="$seed" +cycles=4000 \
    +inject="$inject" +verilator+rand+reset+2 > "$log" 2>&1
  code=$?
  if ! grep -q "self-test: $inject corrupted" "$log"; then
    echo "FAIL  $inject: the corruption never happened, see $log"
    failed=$((failed + 1))
  elif [ $code -eq 0 ] || grep -q "^PASS" "$log"; then
    echo "FAIL  $inject: the run passed, see $log"
    failed=$((failed + 1))
  elif ! grep -m1 'error:' "$log" | grep -qE "$pattern"; then
    echo "FAIL  $inject: first error is not /$pattern/: $(grep -m1 'error:' "$log")"
    failed=$((failed + 1))
  else
    echo "PASS  $inject caught: $(grep -m1 'error:' "$log" | cut -c1-110)"
    passed=$((passed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

#!/usr/bin/env bash
# Fault runs for the SymbiYosys proofs

set -u -o pipefail
cd "$(dirname "$0")/.."

out=build/formal/faults

# Each fault renames one unit in a copy of the RTL and wraps it in a module of
# the old name that changes one connection. Fields: name, unit, task, the
# property expected to fail, and the connection the wrapper makes in place of
# the plain one.
faults=(
  "bank_busy_lost pyr_arb_read read read_slot_row .bank_busy('0)"
  "hold_lost pyr_byp write write_bank_limit .rd_hold('0)"
  "flush_lost pyr_byp cmpl cmpl_live .s_flush_valid(1'b0)"
  "result_lost pyr_byp cmpl cmpl_in_time .s_result_valid(s_result_valid&~ISSUE_WIDTH'(1))"
  "read_conflict_stuck pyr_repair guard guard_span .rd_conflict_read(rd_valid)"
)

only=${1:-}
passed=0
failed=0

# Write a copy of the RTL with one unit wrapped
make_copy() {
  local dir=$1 unit=$2 connection=$3 file
  rm -rf "$dir"
  mkdir -p "$dir"
  cp rtl/*.v rtl/*.vh rtl/pyr.f "$dir/"
  file=$dir/$unit.v
  {
    # Wrapper: the unit's own header, then the renamed unit
    sed -n '1,/^);/p' "rtl/$unit.v" | sed '1d'
    echo
    echo '  `include "pyr_defs.vh"'
    echo
    echo "  ${unit}_inner #("
    sed -n '/^module/,/^) (/p' "rtl/$unit.v" | grep -o 'parameter [^=]*' |
      awk '{print $NF}' | sed 's/.*/      .&(&),/' | sed '$ s/,$//'
    echo "  ) u_inner ("
    echo "      .*,"
    echo "      $connection"
    echo "  );"
    echo
    echo "endmodule"
    echo
    sed "s/^module $unit #(/module ${unit}_inner #(/" "rtl/$unit.v"
  } > "$file.new"
  mv "$file.new" "$file"
}

for fault in "${faults[@]}"; do
  read -r name unit task property connection <<< "$fault"
  if [ -n "$only" ] && [ "$only" != "$name" ]; then continue; fi
  echo "fault $name: $unit gets $connection, expected to fail $property in task $task"
  make_copy "$out/$name/rtl" "$unit" "$connection"
  bash formal/run_formal.sh --out "$out/$name" --rtl "$out/$name/rtl" --tasks "$task" \
    --expect-fail 2>&1 | tee "$out/$name/run.log" | sed "s/^/  /"
  code=$?
  if [ $code -eq 0 ] && grep -q "failing:.*\b$property\b" "$out/$name/run.log"; then
    passed=$((passed + 1))
    echo "PASS  fault $name caught by $property"
  else
    failed=$((failed + 1))
    echo "FAIL  fault $name not caught by $property"
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

#!/usr/bin/env bash
# Fault runs for the SymbiYosys proofs

set -u -o pipefail
cd "$(dirname "$0")/.."

out=build/formal/faults

# Each fault renames one unit in a copy of the RTL and wraps it in a module of
# the old name that changes one connection. Fields: name, unit, task, the
# connection the wrapper makes in place of the plain one.
faults=(
  "bank_busy_lost pyr_arb_read read .bank_busy('0)"
  "hold_lost pyr_byp write .rd_hold('0)"
  "flush_lost pyr_byp cmpl .s_flush_valid(1'b0)"
  "result_lost pyr_byp cmpl .s_result_valid(s_result_valid&~ISSUE_WIDTH'(1))"
  "read_conflict_stuck pyr_repair guard .rd_conflict_read(rd_valid)"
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
  read -r name unit task connection <<< "$fault"
  if [ -n "$only" ] && [ "$only" != "$name" ]; then continue; fi
  echo "fault $name: $unit gets $connection, expected to fail task $task"
  make_copy "$out/$name/rtl" "$unit" "$connection"
  if bash formal/run_formal.sh --out "$out/$name" --rtl "$out/$name/rtl" --tasks "$task" \
      --expect-fail | sed "s/^/  /"; then
    passed=$((passed + 1))
    echo "PASS  fault $name caught"
  else
    failed=$((failed + 1))
    echo "FAIL  fault $name not caught"
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

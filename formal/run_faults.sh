#!/usr/bin/env bash
# Fault runs for the SymbiYosys proofs

set -u -o pipefail
cd "$(dirname "$0")/.."

out=build/formal/faults

# Each fault changes one line of one unit in a copy of the RTL. With --copy
# DIR the script writes the copy of the fault named to DIR and stops, which
# check_twins.sh uses to fire a twin in simulation. A wrap fault
# renames the unit and wraps it in a module of the old name that makes one
# connection in place of the plain one. An edit fault replaces one line of
# the unit. Each is run as a bounded check from reset to the depth given.
# Fields: name, kind, unit, task, depth, the property expected to fail, then
# the connection, or the line and its replacement split by a bar.
faults=(
  "bank_busy_lost wrap pyr_arb_read read 10 read_slot_row .bank_busy('0)"
  "bank_swapped wrap pyr_arb_read read 10 read_slot_bank .src0_tag(src0_tag^{ISSUE_WIDTH{\$clog2(PREGS)'(1)}})"
  "hold_lost wrap pyr_byp write 12 write_bank_limit .rd_hold('0)"
  "flush_lost wrap pyr_byp cmpl 12 cmpl_live .s_flush_valid(1'b0)"
  "result_lost wrap pyr_byp cmpl 12 cmpl_in_time .s_result_valid(s_result_valid&~ISSUE_WIDTH'(1))"
  "kill_lost wrap pyr_byp kill 12 kill_write_direct .rd_pass(rd_valid&rd_last&~rd_flush)"
  "hold_forced wrap pyr_byp kill 12 kill_write_held .rd_hold(rd_valid)"
  "thread_lost wrap pyr_sched_age guard 12 guard_oldest_once .disp_thread('0)"
  "pass_kept wrap pyr_iq guard 12 guard_leave_gone .rd_pass('0)"
  "read_conflict_stuck wrap pyr_repair guard 24 guard_span_exact .rd_conflict_read(rd_valid)"
  "busy_lost edit pyr_sched cmpl 12 result_once = busy_reg[p*BUSY_BITS+:BUSY_BITS] & ~returned;|= {BUSY_BITS{1'b0}};"
  "kill_spread edit pyr_sched guard 12 guard_kill_apart (ar_entry_reg[p*ENTRY_BITS+:ENTRY_BITS] == ENTRY);|1'b1;"
  "wait_stuck edit pyr_sched_guard progress 60 progress_bound wait_reg[t*WAIT_BITS+:WAIT_BITS] + 1'b1;|wait_reg[t*WAIT_BITS+:WAIT_BITS];"
  "release_lost edit pyr_ren_free ren_tags 9 tag_conserved {rec_push_valid, cmt_push_valid};|{rec_push_valid, {WIDTH{1'b0}}};"
  "row_behind edit pyr_ren_free ren_tags 7 tag_taken {head_row_hot[ROWS-2:0], head_row_hot[ROWS-1]}|{head_row_hot[0], head_row_hot[ROWS-1:1]}"
  "stage_held edit pyr_ren_log ren_tags 9 tag_push_free cmt_valid_reg <= cmt_valid_next;|cmt_valid_reg <= cmt_valid_next | cmt_valid_reg;"
  "walk_doubled edit pyr_ren_log_grant ren_tags 9 tag_push_twice request[j] & one_ahead;|request[j] & none_ahead;"
  "redo_slow edit pyr_ren_log_seq ren_recover 16 recover_late redo_head_reg + WIDTH_ID;|redo_head_reg + ONE_ID;"
)

copy_to=""
while [ $# -gt 0 ]; do
  case "$1" in
    --out) out=$2; shift 2 ;;
    --copy) copy_to=$2; shift 2 ;;
    -*) echo "usage: formal/run_faults.sh [--out DIR] [--copy DIR] [FAULT ...]" >&2; exit 2 ;;
    *) break ;;
  esac
done
only=" ${*:-} "
passed=0
failed=0

# Write a copy of the RTL with one unit wrapped
wrap_unit() {
  local dir=$1 unit=$2 connection=$3 file=$1/$2.v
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

# Write a copy of the RTL with one line of a unit replaced, and fail if the
# line is not there exactly once
edit_unit() {
  local dir=$1 unit=$2 change=$3 file=$1/$2.v line replacement count
  line=${change%%|*}
  replacement=${change#*|}
  count=$(grep -cF -- "$line" "$file")
  if [ "$count" -ne 1 ]; then
    echo "  the line '$line' occurs $count times in $unit.v"
    return 1
  fi
  awk -v line="$line" -v replacement="$replacement" '{
    at = index($0, line)
    if (at > 0) $0 = substr($0, 1, at - 1) replacement substr($0, at + length(line))
    print
  }' "$file" > "$file.new" && mv "$file.new" "$file"
}

for fault in "${faults[@]}"; do
  read -r name kind unit task depth property change <<< "$fault"
  if [ "$only" != "  " ] && [[ "$only" != *" $name "* ]]; then continue; fi
  echo "fault $name: $kind $unit ($change), expected to fail $property in task $task"
  dir=${copy_to:-$out/$name/rtl}
  rm -rf "$dir"
  mkdir -p "$dir"
  cp rtl/*.v rtl/*.vh rtl/pyr.f rtl/pyr_rename.f "$dir/"
  if [ "$kind" = wrap ]; then
    wrap_unit "$dir" "$unit" "$change"
  elif ! edit_unit "$dir" "$unit" "$change"; then
    failed=$((failed + 1))
    echo "FAIL  fault $name could not be applied"
    continue
  fi

  # Stop at the copy when another script runs it
  if [ -n "$copy_to" ]; then
    passed=$((passed + 1))
    echo "PASS  fault $name written to $dir"
    continue
  fi
  bash formal/run_formal.sh --out "$out/$name" --rtl "$dir" --tasks "$task" \
    --expect-fail --fault-depth "$depth" 2>&1 | tee "$out/$name/run.log" | sed "s/^/  /"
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

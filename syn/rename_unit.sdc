# Rename engine unit timing budgets

# Every signal between two units gets one arrival time, as a fraction of the
# clock period. The driving unit must deliver it by then and the receiving
# unit sees it arrive then, so the two halves of a path that crosses units add
# up to one period. Ports named like the engine's own ports (s_*, m_*, perf_*)
# and rst keep the budgets of syn/rename.sdc, which is read first.

set clk_period [get_property [get_clocks clk] period]
array unset ::unit_arrival

proc crossing {fraction names} {
  foreach name $names {
    set ::unit_arrival($name) $fraction
  }
}

# Registered crossings
# A signal from another unit's register arrives after clock-to-Q, a few gates
# of decode and a buffered wire across the engine. Any port not listed below
# is held to this, so an output with more logic behind it fails here.
set registered_arrival 0.20

# Pipeline registers
# These leave their registers with no logic after the flop: the commit stage
# of pyr_ren_log, each thread's oldest id in flight, the restore point held
# for F + 1 in pyr_ren_ckpt, and the source tags of the source-ready stage.
crossing 0.15 {cmt_write_valid cmt_write_thread cmt_write_areg cmt_write_tag cmt_free_tag}
crossing 0.15 {cmt_push_valid cmt_push_tag}
crossing 0.15 {head restore_valid restore_thread restore_ckpt}
crossing 0.15 {stage_src0_tag stage_src1_tag}

# Recovery reads
# The restore map and its first id are a one-hot select of the checkpoint
# picked in F. The redo lanes are a banked read of the log at the registered
# redo index. The release lanes read every walk in the same way, and the
# urgency compare and the lane grant then pick two of them.
crossing 0.30 {restore_first restore_map}
crossing 0.35 {redo_valid redo_areg redo_tag}
crossing 0.45 {rec_push_valid rec_push_tag}

# Group decode
# The group arrives at 0.30 of the period. The slot prefix and the operand
# qualifiers take a few gates, the producer and writer searches one register
# compare more, and the destination rank a count of the destinations below.
# The renaming thread (s_ren_thread, named ren_thread inside the units)
# arrives with the group.
crossing 0.30 {ren_thread}
crossing 0.40 {slot_valid src0_use src1_use dest_use ckpt_req}
crossing 0.45 {src0_prod src1_prod dest_prev dest_last}
crossing 0.50 {dest_rank}

# Rename reads
# The next ROB id and the map snapshot are thread selects of registers. The
# new tags take one select by rank from the window at the free list head, and
# the source and old tags one select between the snapshot and a new tag.
crossing 0.40 {ren_rob}
crossing 0.45 {snapshot}
crossing 0.60 {new_tag}
crossing 0.70 {src0_tag src1_tag old_tag}

# Take decisions
# The flush arrives at 0.30 and takes one compare with each thread's window,
# which counts this cycle's commits, and then the thread select. The keep of
# the group follows it through one gate and then fans out to every write of
# the group.
crossing 0.55 {flush_take}
crossing 0.60 {ren_keep}

# Ready table reads
# pyr_ren_ready reads the table at each registered stage source tag through a
# select of PREGS to 1. The compare with this cycle's lanes, which arrive at
# 0.60, and the AND-OR with their valids are placed in pyr_ren_out next to the
# stage and queue registers, so no lane crosses between the two units.
crossing 0.50 {stage_src0_table stage_src1_table}

# Ready terms
# The free list count after this cycle's pops and pushes, and the queue count
# after this cycle's moves and keep, are each one gate from the ready register
# in pyr_ren_log.
crossing 0.85 {free_room_next out_room_next}

# Apply the budgets
proc unit_budget {port default} {
  set name [get_full_name $port]
  regsub {\[[0-9]+\]$} $name {} base
  if {[regexp {^(s_|m_|perf_)} $base] || $base eq "clk" || $base eq "rst"} {
    return ""
  }
  if {[info exists ::unit_arrival($base)]} {
    return [list $base $::unit_arrival($base)]
  }
  return [list $base $default]
}

array unset ::unit_budget_report
set ::unit_budget_report(default) $registered_arrival
foreach port [all_inputs] {
  set budget [unit_budget $port $registered_arrival]
  if {$budget eq ""} {
    continue
  }
  lassign $budget base fraction
  set_input_delay -max [expr {$clk_period * $fraction}] {*}$::io_clock $port
  set_input_delay -min 0 {*}$::io_clock $port
  set ::unit_budget_report(in,$base) $fraction
}

foreach port [all_outputs] {
  set budget [unit_budget $port $registered_arrival]
  if {$budget eq ""} {
    continue
  }
  lassign $budget base fraction
  set_output_delay -max [expr {$clk_period * (1.0 - $fraction)}] {*}$::io_clock $port
  set_output_delay -min 0 {*}$::io_clock $port
  set ::unit_budget_report(out,$base) $fraction
}

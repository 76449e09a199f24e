# Unit timing budgets

# Every signal between two units gets one arrival time, as a fraction of the
# clock period. The driving unit must deliver it by then and the receiving
# unit sees it arrive then, so the two halves of a path that crosses units add
# up to one period. Ports named like the block's own ports (s_*, m_*, perf_*)
# and rst keep the budgets of the block constraints, which are read first.

set clk_period [get_property [get_clocks clk] period]
array unset ::unit_arrival

proc crossing {fraction names} {
  foreach name $names {
    set ::unit_arrival($name) $fraction
  }
}

# Registered crossings
# A signal from another unit's register arrives after clock-to-Q, a few gates
# of decode and a buffered wire across the block. Any port not listed below is
# held to this, so an output with more logic behind it fails here.
set registered_arrival 0.20

# Pipeline registers
# The issue group leaves pyr_sched straight from its issue-group register, and
# the read stage leaves pyr_arb straight from its read-stage register. Both
# fan out across the block with no logic after the flop, so they arrive after
# clock-to-Q and a buffered wire.
crossing 0.15 {ar_valid ar_entry ar_thread ar_rob ar_opcode ar_class ar_two_beat ar_older}
crossing 0.15 {ar_src0_valid ar_src0_tag ar_src1_valid ar_src1_tag ar_dest_valid ar_dest_tag}
crossing 0.15 {ar_spec ar_spec_self}
crossing 0.15 {rd_valid rd_last rd_entry rd_thread rd_rob rd_opcode rd_class rd_two_beat rd_hold}
crossing 0.15 {rd_src0_valid rd_src0_tag rd_src1_valid rd_src1_tag rd_dest_valid rd_dest_tag}
crossing 0.15 {rd_spec rd_spec_self rd_conflict_read rd_conflict_write rd_conflict_any}
crossing 0.15 {rd_bank_read_en rd_bank_read_row rd_slot_read rd_slot_port}

# Bank read address
# pyr_prf hands each bank its slice of rd_bank_read_row as read_addr with no
# logic between, so a bank run takes the read stage's arrival.
crossing 0.15 {read_addr}

# Repair to the wakeup-select loop
# Kills, withdrawals and resolutions come from registered state through a few
# gates, because each of them gates this cycle's wakeup and select.
crossing 0.25 {rd_kill rd_pass wake_withdraw bcast_cancel spec_hit spec_miss}

# The read-stage register of pyr_arb takes rd_spec_next at the next edge.
# pyr_repair matches it with this cycle's resolutions into its read-stage miss
# register, so that rd_kill and rd_pass start at a flop. With one read port
# per bank the second-beat select waits on rd_flush (0.55). At the default
# the bits leave after the hit clear at about 0.28 in make synth UNIT=pyr_arb,
# and the match ends at about 0.75 in make synth UNIT=pyr_repair.
crossing 0.70 {rd_spec_next}

# The arbitration kill also carries ar_dropped, the flush drop bits of the
# issue-group register after one AND with the group's valid bits. It is held to
# a registered crossing (0.20), and one OR in pyr_repair puts ar_kill at 0.30.
crossing 0.20 {ar_dropped}
crossing 0.30 {ar_kill}

# Flush compares
# The flush arrives at 0.30 and takes one ROB-age compare, which puts ar_flush
# at about 0.44 in make synth UNIT=pyr_repair. The budget leaves the 0.10
# margin on both sides of the crossing.
crossing 0.55 {ar_flush rd_flush entry_flush}

# Fill lane
# The fill broadcast leaves the delay line in pyr_byp gated by the flush, and
# it is one of the wakeup lanes, so it arrives with them.
crossing 0.30 {fill_bcast_valid fill_bcast_tag fill_bcast_thread fill_bcast_rob}
crossing 0.55 {fill_claim_valid fill_claim_thread fill_claim_rob fill_claim_tag fill_claim_data}

# Dispatch
# Entry allocation and port binding work on s_disp_* in its own cycle. The
# queue writes the bound port at the end of that cycle.
crossing 0.55 {disp_write disp_entry}
crossing 0.60 {disp_port disp_two_beat disp_onehot}

# Wakeup and select
# Broadcast lanes are compared against every source, the requests go through
# the age matrix, and the grants are written into the queue and the issue
# group register. The grant order of the group is the last step.
crossing 0.40 {lane_valid lane_tag lane_spec pass_set pass_tag entry_killed entry_leave}
crossing 0.55 {request}
crossing 0.60 {match_ready match_spec match_lane match_age catch_valid catch_spec catch_lane catch_age}
crossing 0.80 {grant port_grant sel_grant oldest_in_thread}
crossing 0.80 {sel_valid sel_tag sel_spec sel_spec_self sel_due sel_late_set sel_thread sel_rob}
crossing 0.90 {group_older}

# Arbitration
# The bypass skip compares every source tag of the issue group with each
# producer due in the read and issue cycles. The compare and its OR tree end
# at about 0.33 in make synth UNIT=pyr_byp, and the read ranking behind the
# flag takes about 0.40 in make synth UNIT=pyr_arb, so the crossing sits where
# both units keep more than the 0.10 margin.
crossing 0.45 {ar_skip}

# Register file
# Write lanes are steered on their registered due bits and tags, so wr_due and
# wr_tag leave pyr_byp's lane registers through at most two gates. Only the
# lane valid and the data come from this cycle's results, the data straight
# from s_result_data (0.50) and the valid through the flush gate. In pyr_prf
# the valid gates only the write enables and the data passes one select, so
# both arrive late. Reads go through the bank mux and the slot crossbar from
# registered rows.
crossing 0.20 {wr_due wr_tag}
crossing 0.65 {wr_valid wr_data}
crossing 0.70 {write_en write_addr write_data}
crossing 0.45 {read_data}
crossing 0.55 {slot_data}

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

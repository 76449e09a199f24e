// Directed top-level tests

`include "pyr_test_directed.svh"
`include "pyr_test_bank_all_sixteen.svh"
`include "pyr_test_tag_twice.svh"
`include "pyr_test_alu_chain_kill.svh"
`include "pyr_test_mul_kill_bcast.svh"
`include "pyr_test_mul_on_missing_load.svh"
`include "pyr_test_write_triple_hold.svh"
`include "pyr_test_write_triple_kill.svh"
`include "pyr_test_load_write_kill.svh"
`include "pyr_test_hold_completion.svh"
`include "pyr_test_progress_collide.svh"
`include "pyr_test_killed_producer_load_miss.svh"
`include "pyr_test_flush_kill_same_cycle.svh"
`include "pyr_test_fill_write_contention.svh"
`include "pyr_test_load_consumer_sweep.svh"
`include "pyr_test_fill_dependents_early.svh"
`include "pyr_test_flush_before_resolution.svh"
`include "pyr_test_flush_at_select.svh"
`include "pyr_test_guard_missing_load.svh"
`include "pyr_test_guard_flush.svh"
`include "pyr_test_kill_dispatch_match.svh"
`include "pyr_test_two_beat_fill.svh"
`include "pyr_test_two_beat_bypass.svh"
`include "pyr_test_reset_first_cycle.svh"
`include "pyr_test_fill_no_dest.svh"
`include "pyr_test_missing_resolution.svh"
`include "pyr_test_miss_kill_count.svh"
`include "pyr_test_guard_unsettled_source.svh"
`include "pyr_test_flush_base.svh"
`include "pyr_test_flush_drop_late_bcast.svh"
`include "pyr_test_flush_drop_reuse_entry.svh"
`include "pyr_test_flush_release_count.svh"
`include "pyr_test_flush_drop_kill.svh"
`include "pyr_test_flush_port_counts.svh"
`include "pyr_test_flush_load_at_select.svh"
`include "pyr_test_flush_perf_counts.svh"
`include "pyr_test_skip_chain.svh"
`include "pyr_test_perf_wide_counts.svh"
`include "pyr_test_write_hold_order.svh"

// Return the directed test of a name, or null for a name not listed here
function automatic pyr_test_base pyr_directed_test(string name, pyr_tb_env env);
  case (name)
    "bank_all_sixteen": begin
      pyr_test_bank_all_sixteen test = new(env);
      return test;
    end
    "tag_twice": begin
      pyr_test_tag_twice test = new(env);
      return test;
    end
    "alu_chain_kill": begin
      pyr_test_alu_chain_kill test = new(env);
      return test;
    end
    "mul_kill_bcast": begin
      pyr_test_mul_kill_bcast test = new(env);
      return test;
    end
    "mul_on_missing_load": begin
      pyr_test_mul_on_missing_load test = new(env);
      return test;
    end
    "write_triple_hold": begin
      pyr_test_write_triple_hold test = new(env);
      return test;
    end
    "write_triple_kill": begin
      pyr_test_write_triple_kill test = new(env);
      return test;
    end
    "load_write_kill": begin
      pyr_test_load_write_kill test = new(env);
      return test;
    end
    "hold_completion": begin
      pyr_test_hold_completion test = new(env);
      return test;
    end
    "progress_collide": begin
      pyr_test_progress_collide test = new(env);
      return test;
    end
    "killed_producer_load_miss": begin
      pyr_test_killed_producer_load_miss test = new(env);
      return test;
    end
    "flush_kill_same_cycle": begin
      pyr_test_flush_kill_same_cycle test = new(env);
      return test;
    end
    "fill_write_contention": begin
      pyr_test_fill_write_contention test = new(env);
      return test;
    end
    "load_consumer_sweep": begin
      pyr_test_load_consumer_sweep test = new(env);
      return test;
    end
    "fill_dependents_early": begin
      pyr_test_fill_dependents_early test = new(env);
      return test;
    end
    "flush_before_resolution": begin
      pyr_test_flush_before_resolution test = new(env);
      return test;
    end
    "flush_at_select": begin
      pyr_test_flush_at_select test = new(env);
      return test;
    end
    "guard_missing_load": begin
      pyr_test_guard_missing_load test = new(env);
      return test;
    end
    "guard_flush": begin
      pyr_test_guard_flush test = new(env);
      return test;
    end
    "kill_dispatch_match": begin
      pyr_test_kill_dispatch_match test = new(env);
      return test;
    end
    "two_beat_fill": begin
      pyr_test_two_beat_fill test = new(env);
      return test;
    end
    "two_beat_bypass": begin
      pyr_test_two_beat_bypass test = new(env);
      return test;
    end
    "reset_first_cycle": begin
      pyr_test_reset_first_cycle test = new(env);
      return test;
    end
    "fill_no_dest": begin
      pyr_test_fill_no_dest test = new(env);
      return test;
    end
    "missing_resolution": begin
      pyr_test_missing_resolution test = new(env);
      return test;
    end
    "miss_kill_count": begin
      pyr_test_miss_kill_count test = new(env);
      return test;
    end
    "guard_unsettled_source": begin
      pyr_test_guard_unsettled_source test = new(env);
      return test;
    end
    "flush_drop_late_bcast": begin
      pyr_test_flush_drop_late_bcast test = new(env);
      return test;
    end
    "flush_drop_reuse_entry": begin
      pyr_test_flush_drop_reuse_entry test = new(env);
      return test;
    end
    "flush_release_count": begin
      pyr_test_flush_release_count test = new(env);
      return test;
    end
    "flush_drop_kill": begin
      pyr_test_flush_drop_kill test = new(env);
      return test;
    end
    "flush_port_counts": begin
      pyr_test_flush_port_counts test = new(env);
      return test;
    end
    "flush_load_at_select": begin
      pyr_test_flush_load_at_select test = new(env);
      return test;
    end
    "flush_perf_counts": begin
      pyr_test_flush_perf_counts test = new(env);
      return test;
    end
    "skip_chain": begin
      pyr_test_skip_chain test = new(env);
      return test;
    end
    "perf_wide_counts": begin
      pyr_test_perf_wide_counts test = new(env);
      return test;
    end
    "write_hold_order": begin
      pyr_test_write_hold_order test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

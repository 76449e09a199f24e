// Random and reset tests

class pyr_ren_test_random extends pyr_ren_test_base;
  int slice = 500;

  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    random_flushes(1, 4);
  endfunction

  // Draw the downstream, front-end, commit and execution behaviour of a slice
  virtual function void shuffle();
    env.down.mode = $urandom_range(2);
    env.front.alternate = 1'($urandom_range(1));
    env.front.full_percent = $urandom_range(100);
    env.front.offer_percent = $urandom_range(100, 60);
    env.rob.commit_percent = $urandom_range(100, 30);
    env.exec.delay_max = $urandom_range(12, 1);
  endfunction

  virtual task run();
    configure();
    traffic(1);
    phase($sformatf("random traffic for %0d cycles", env.run_cycles));
    for (int done = 0; done < env.run_cycles; done += slice) begin
      shuffle();
      apply_overrides();
      wait_cycles((env.run_cycles - done < slice) ? env.run_cycles - done : slice);
      phase($sformatf(
            "%0d renamed, %0d committed, %0d flushes, %0d errors, %s",
            env.model.renamed,
            env.model.committed,
            env.model.flushes,
            env.error_count(),
            env.down.mode_name()
            ));
    end
  endtask
endclass

// Flushes of every kind, often nested
class pyr_ren_test_random_flush extends pyr_ren_test_random;
  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    random_flushes(1, 60);
    env.flusher.nested_percent = 50;
    env.front.ckpt_percent = 20;
  endfunction
endclass

// Reset in mid-traffic, then a flush and writes in the first cycle after it
class pyr_ren_test_reset_traffic extends pyr_ren_test_random;
  int resets = 3;

  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    random_flushes(1, 20);
  endfunction

  virtual task run();
    int part = env.run_cycles / (resets + 1);
    configure();
    traffic(1);
    for (int r = 0; r < resets; r++) begin
      int length = $urandom_range(5, 2);
      int first;
      int flushed = $urandom_range(cfg.threads - 1);
      pyr_ren_flush_req request = new();
      shuffle();
      wait_cycles($urandom_range(part, part / 2));

      // Wait for groups inside the engine and micro-ops in flight
      while (env.model.pending.size() == 0 || env.model.outstanding() < cfg.width) wait_cycles(1);

      // Schedule the accesses of the first cycle after reset
      first = now() + length + 1;
      request.thread = flushed;
      request.rob = cfg.rob_reset_committed();
      request.at_cycle = first;
      env.flusher.requests.push_back(request);
      for (int t = 0; t < cfg.threads && t < cfg.wr_lanes; t++) begin
        pyr_ren_write_req write = new();
        write.tag = cfg.reset_tag(t, $urandom_range(cfg.aregs - 1));
        write.at_cycle = first;
        env.exec.writes.push_back(write);
      end

      phase($sformatf(
            "reset %0d for %0d cycles with %0d micro-ops outstanding, t%0d flushed after it",
            r + 1,
            length,
            env.model.outstanding(),
            flushed
            ));
      env.junk_in_reset = 1;
      reset(length);
      env.junk_in_reset = 0;
      check(now() == first, $sformatf("first cycle after reset is %0d, expected %0d", now(), first
            ));
      check(request.done, "flush of the first cycle after reset was not driven");
      wait_cycles(1);

      // The flushed thread recovers, every other thread is ready at once
      for (int t = 0; t < cfg.threads; t++) begin
        if (t == flushed)
          check(!env.sample.ready[t], $sformatf(
                "s_ren_ready[%0d] high in the cycle after its flush", t));
        else
          check(env.sample.ready[t], $sformatf(
                "s_ren_ready[%0d] low in the second cycle after reset", t));
      end
      phase("traffic resumed");
    end
    wait_cycles(part);
  endtask
endclass

// Directed recovery and flow tests
`include "pyr_ren_test_throughput.svh"
`include "pyr_ren_test_downstream_stall.svh"
`include "pyr_ren_test_recover_bound.svh"
`include "pyr_ren_test_flush_ckpt_edges.svh"
`include "pyr_ren_test_flush_commit_rename.svh"
`include "pyr_ren_test_flush_nested.svh"
`include "pyr_ren_test_flush_all_threads.svh"
`include "pyr_ren_test_reset_busy.svh"

// Directed renaming corner cases and protocol errors
`include "pyr_ren_test_chain_one_reg.svh"
`include "pyr_ren_test_dest_repeat.svh"
`include "pyr_ren_test_src_own_dest.svh"
`include "pyr_ren_test_free_empty_refill.svh"
`include "pyr_ren_test_rob_wrap.svh"
`include "pyr_ren_test_read_before_write.svh"
`include "pyr_ren_test_protocol_errors.svh"

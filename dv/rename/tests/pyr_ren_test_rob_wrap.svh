// ROB ids wrapping, with flushes across the wrap

class pyr_ren_test_rob_wrap extends pyr_ren_test_directed;
  localparam int WRAPS = 4;
  localparam int KINDS = 3;

  int wraps[];
  int wraps_at_flush[];
  int flushes[KINDS];

  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  // Index of the last micro-op before the wrap when the log spans it, else -1
  function int wrap_index(int thread);
    for (int i = 0; i + 1 < env.model.log[thread].size(); i++) begin
      pyr_ren_uop older = env.model.log[thread][i];
      pyr_ren_uop younger = env.model.log[thread][i+1];
      if (younger.rob >= older.rob) continue;
      if (!younger.shown || younger.show_cycle >= now()) return -1;
      return i;
    end
    return -1;
  endfunction

  // Flush before, after or behind the wrap, then take one group at r + 1
  task flush_across(int thread, int index, int kind);
    int rob;
    string where;
    pyr_ren_group next;
    pyr_ren_shown seen;
    case (kind)
      0: begin
        rob = env.model.log[thread][index].rob;
        where = "just before the wrap";
      end
      1: begin
        rob = env.model.log[thread][index+1].rob;
        where = "just after the wrap";
      end
      default: begin
        rob = env.model.last_cmt[thread];
        where = "the last commit, with the window across the wrap";
      end
    endcase
    phase($sformatf("flush t%0d at id %0d, %s", thread, rob, where));

    // Hold commits so that the named id stays in the window
    auto_commit(0);
    flush(thread, rob);
    auto_commit(1, 40);
    next = offer_at(-1, thread, {op(-1, -1, 1), op(1, -1, 2)});
    wait_shown(next);
    seen = shown_of(next);
    if (seen == null) begin
      fail($sformatf("group after the flush of t%0d not shown", thread));
      return;
    end
    expect_that(seen.rob[0] == cfg.rob_add(rob, 1) && seen.rob[1] == cfg.rob_add(rob, 2),
                $sformatf("ids %0d and %0d after a flush at %0d", seen.rob[0], seen.rob[1], rob));
    flushes[kind]++;
    wraps_at_flush[thread] = wraps[thread];
  endtask

  virtual task body();
    int threads = (cfg.threads > 1) ? 2 : 1;
    int kind = 0;
    int limit = now() + 40 * (1 << cfg.rob_bits) + 4000;
    bit done = 0;
    keep_shown();
    wraps = new[cfg.threads];
    wraps_at_flush = new[cfg.threads];
    foreach (wraps_at_flush[t]) wraps_at_flush[t] = -1;

    // Run random groups on the first threads with commits held back a little
    phase($sformatf("traffic on %0d threads with %0d-bit ids", threads, cfg.rob_bits));
    env.front.thread_mask = (1 << threads) - 1;
    env.front.enabled = 1;
    auto_execute(1, 0, 6);
    auto_commit(1, 40);
    while (!done && now() < limit) begin
      wait_cycles(1);

      // Count a wrap each time id 0 is shown
      if (env.shown_group != null) begin
        foreach (env.shown_group.uops[i]) if (env.shown_group.uops[i].rob == 0)
          wraps[env.shown_group.thread]++;
      end

      // Flush each thread once per wrap, kinds in turn
      for (int t = 0; t < threads; t++) begin
        int index;
        if (wraps[t] == wraps_at_flush[t]) continue;
        index = wrap_index(t);
        if (index < 0) continue;
        flush_across(t, index, kind);
        kind = (kind + 1) % KINDS;
      end
      done = 1;
      for (int t = 0; t < threads; t++) done &= wraps[t] >= WRAPS;
      foreach (flushes[k]) done &= flushes[k] >= 2;
    end
    env.front.enabled = 0;
    env.front.thread_mask = -1;
    for (int t = 0; t < threads; t++)
      expect_that(wraps[t] >= WRAPS, $sformatf("ids of t%0d wrapped %0d times", t, wraps[t]));
    expect_that(flushes[0] >= 2 && flushes[1] >= 2 && flushes[2] >= 2, $sformatf(
                "flushes across the wrap: %0d before it, %0d after it, %0d at the last commit",
                flushes[0], flushes[1], flushes[2]));
    wait_idle();
  endtask
endclass

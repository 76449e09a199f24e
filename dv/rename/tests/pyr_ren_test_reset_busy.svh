// Resets with groups due for dispatch

class pyr_ren_test_reset_busy extends pyr_ren_test_directed;
  int resets = 4;

  // Reset under way
  bit armed;
  int number;
  int reset_start;
  int reset_length;
  int first_after;

  // Flush before reset and the last cycle of its walk
  int flush_cycle;
  int walk_last;

  // Threads of the first cycle after reset
  int flushed;
  int stray_group_thread;
  int stray_commit_thread;

  // Probe thread and registers, by write time
  int probe;
  int written_after[$];
  int written_in_reset[$];
  int never_written[$];

  // Totals over the run
  int reset_cycles;
  int groups_due;
  int resets_with_walk;
  int resets_with_ckpt;
  int resets_with_commit;
  int resets_with_lanes;

  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  virtual task run();
    int lengths[$] = '{1, 2, 3, 0};
    int part = env.run_cycles / (resets + 1);
    bit ok;
    require_expected({"ren_unwritten", "ren_not_ready", "cmt_excess"});
    env.keep_samples = 1;
    keep_shown();
    lengths[3] = $urandom_range(8, 4);
    lengths.shuffle();
    env.front.ckpt_percent = 20;

    foreach (lengths[r]) begin
      number = r + 1;
      run_traffic(part);
      prepare(ok);
      if (!ok) return;
      reset_busy(lengths[r]);
      check_reset_outputs();
      check_after_reset();
    end
    run_traffic(part);

    phase($sformatf("%0d reset cycles, %0d groups due in the first ones", reset_cycles,
                    groups_due));
    expect_that(resets_with_walk > 0, $sformatf(
                "a release walk ran into %0d of %0d resets", resets_with_walk, resets));
    expect_that(resets_with_ckpt > 0, $sformatf(
                "checkpoints were held at %0d of %0d resets", resets_with_ckpt, resets));
    expect_that(resets_with_commit > 0 && resets_with_lanes > 0, $sformatf(
                "a commit came in the cycle before %0d resets and a written lane before %0d",
                resets_with_commit, resets_with_lanes));
  endtask

  // Random traffic in slices, each with its own knobs
  task run_traffic(int cycles);
    traffic(1);
    random_flushes(1, 20);
    for (int done = 0; done < cycles; done += 250) begin
      env.down.mode = $urandom_range(2);
      env.front.alternate = 1'($urandom_range(1));
      env.front.full_percent = $urandom_range(100);
      env.front.offer_percent = $urandom_range(100, 60);
      env.rob.commit_percent = $urandom_range(100, 30);
      env.exec.delay_max = $urandom_range(12, 1);
      apply_overrides();
      wait_cycles((cycles - done < 250) ? cycles - done : 250);
    end
    phase($sformatf("%0d renamed, %0d committed, %0d flushes, %0d errors", env.model.renamed,
                    env.model.committed, env.model.flushes, env.error_count()));
  endtask

  // Flush in the next cycle at a shown micro-op W or more entries from the
  // head, because a commit of that cycle must not pass it. The thread of the
  // oldest group inside is spared to keep that group due, and a thread whose
  // last walk may still run is left alone, because a second flush would leave
  // the timing of both walks open.
  function bit flush_next();
    int oldest = (env.model.pending.size() > 0) ? env.model.pending[0].thread : -1;
    int removed = ((cfg.threads == 1) ? 5 : 2) * cfg.width;
    int threads[$];
    if (removed > cfg.in_flight_limit() - 1 - cfg.width)
      removed = cfg.in_flight_limit() - 1 - cfg.width;
    for (int t = 0; t < cfg.threads; t++) begin
      if ((t != oldest || cfg.threads == 1) && env.model.walk_until[t] <= now()) threads.push_back(t);
    end
    threads.shuffle();
    foreach (threads[k]) begin
      int t = threads[k];
      int size = env.model.log[t].size();
      for (int i = cfg.width; i < size - removed; i++) begin
        if (!env.model.log[t][i].shown) continue;
        void'(flush_at(now() + 1, t, env.model.log[t][i].rob));
        flush_cycle = now() + 1;
        walk_last = flush_cycle + 1 + (size - 1 - i + cfg.width - 1) / cfg.width;
        return 1;
      end
    end
    return 0;
  endfunction

  // Group due next cycle, shown micro-ops to commit and write
  function bit busy(bit strict);
    bit due = 0;
    bit shown = 0;
    bit lane = 0;
    foreach (env.model.pending[i]) due |= env.model.pending[i].take_cycle <= now() - 1;
    for (int t = 0; t < cfg.threads; t++) begin
      if (env.model.log[t].size() == 0 || !env.model.log[t][0].shown) continue;
      foreach (env.model.log[t][i])
      shown |= env.model.log[t][i].shown && env.model.log[t][i].dest_tag >= 0;
    end
    for (int l = 0; l < cfg.wr_lanes; l++) lane |= env.lane_valid[l];
    return due && shown && (!strict || (lane && env.commit_count > 0));
  endfunction

  // Commit and write a shown tag in the next cycle
  function void commit_and_write();
    int next = now() + 1;
    int threads[$];
    int tags[$];
    for (int t = 0; t < cfg.threads; t++) threads.push_back(t);
    threads.shuffle();
    foreach (threads[k]) begin
      int count = env.rob.committable(threads[k], next);
      if (count == 0) continue;
      void'(commit_at(next, threads[k], $urandom_range(count, 1)));
      break;
    end
    for (int t = 0; t < cfg.threads; t++) begin
      foreach (env.model.log[t][i]) begin
        if (env.model.log[t][i].shown && env.model.log[t][i].dest_tag >= 0)
          tags.push_back(env.model.log[t][i].dest_tag);
      end
    end
    if (tags.size() > 0) write_at(next, tags[$urandom_range(tags.size() - 1)]);
  endfunction

  // Reset now (1), flush again (-1) or wait (0). Until a reset has met a
  // walk, a reset without a stall must fall inside one. Otherwise a reset
  // waits up to 30 cycles for a commit and a written lane.
  function int choose_reset(int start, bit retry);
    bit in_walk = now() + 1 <= walk_last;
    if (busy(1) && (in_walk || !retry)) return 1;
    if (retry && busy(0) && now() + 1 == walk_last) return 1;
    if (retry && !in_walk) return -1;
    if (busy(0) && now() - start >= 30) return 1;
    return 0;
  endfunction

  // Random flushes stay off here, because a second flush of the thread
  // leaves the timing of its walk open
  task prepare(output bit ok);
    bit hold = number % 2 == 0;
    int limit = now() + 1000;
    int retry_until = now() + 500;
    int choice = -1;
    int start;
    string consumer = "ready";
    random_flushes(0);
    env.down.mode = env.down.ALWAYS;
    env.rob.commit_percent = hold ? 30 : 60;
    env.front.offer_percent = 100;

    // Flush, then wait for the cycle before reset
    while (choice < 0 && now() < limit) begin
      flush_cycle = -10;
      while (!flush_next() && now() < limit) wait_cycles(1);

      // Stall the consumer on every second reset
      if (hold) begin
        for (int t = 0; t < cfg.threads; t++) down_force(t, 0);
        consumer = "stalled";
      end
      wait_cycles(1);
      check(now() == flush_cycle && env.flush_now, $sformatf(
            "reset %0d: the flush before reset was not taken", number));
      wait_cycles(hold ? 5 : 1);

      // Commit and write in every cycle of the wait
      start = now();
      choice = 0;
      while (choice == 0 && now() < limit) begin
        choice = choose_reset(start, !hold && resets_with_walk == 0 && now() < retry_until);
        if (choice != 0) break;
        if (now() == flush_cycle + 20) begin
          for (int t = 0; t < cfg.threads; t++) down_force(t, -1);
          consumer = "stalled for 20 cycles, then ready";
        end
        commit_and_write();
        wait_cycles(1);
      end
    end
    for (int t = 0; t < cfg.threads; t++) down_force(t, -1);

    ok = choice > 0 && busy(0);
    if (!ok) begin
      fail($sformatf("reset %0d: no flush or no group due within 1000 cycles", number));
      return;
    end
    phase($sformatf("reset %0d: flush in cycle %0d, consumer %s until reset", number, flush_cycle,
                    consumer));
  endtask

  // Pick probe registers and threads
  function void plan(int length);
    int lanes = (cfg.wr_lanes < cfg.width) ? cfg.wr_lanes : cfg.width;
    int start = $urandom_range(cfg.aregs - 1);
    int regs[$];
    reset_start = now() + 1;
    reset_length = length;
    first_after = reset_start + length;
    flushed = $urandom_range(cfg.threads - 1);
    probe = (flushed + 1) % cfg.threads;
    stray_group_thread = $urandom_range(cfg.threads - 1);
    stray_commit_thread = $urandom_range(cfg.threads - 1);
    for (int i = 0; i < 2 * cfg.width; i++) regs.push_back((start + i) % cfg.aregs);
    regs.shuffle();
    written_after.delete();
    written_in_reset.delete();
    never_written.delete();
    foreach (regs[i]) begin
      if (i < lanes) written_after.push_back(regs[i]);
      else if (i < 2 * lanes) written_in_reset.push_back(regs[i]);
      else never_written.push_back(regs[i]);
    end
  endfunction

  // Report what is in flight
  function void note_busy();
    bit walk = reset_start >= flush_cycle + 2 && reset_start <= walk_last;
    bit ckpt = 0;
    int lanes = 0;
    string walk_text = "no walk certain";
    string ckpt_text = "no checkpoint held";
    string length_text = $sformatf("%0d cycles", reset_length);
    for (int t = 0; t < cfg.threads; t++) begin
      foreach (env.model.ckpt_groups[t][i])
      ckpt |= env.model.ckpt_state(env.model.ckpt_groups[t][i], reset_start) == 1;
    end
    for (int lane = 0; lane < cfg.wr_lanes; lane++) lanes += env.lane_valid[lane];
    resets_with_walk += walk;
    resets_with_ckpt += ckpt;
    if (lanes > 0) resets_with_lanes++;
    if (env.commit_count > 0) resets_with_commit++;
    if (reset_length == 1) length_text = "one cycle";
    if (walk) walk_text = "a release walk running";
    if (ckpt) ckpt_text = "checkpoints held";
    phase($sformatf(
          "reset %0d of %s: %0d groups inside, %0d micro-ops in flight, %s, %s",
          number,
          length_text,
          env.model.pending.size(),
          env.model.outstanding(),
          walk_text,
          ckpt_text
          ));
    phase($sformatf("reset %0d: %0d lanes and %0d commits in the cycle before", number, lanes,
                    env.commit_count));
  endfunction

  task reset_busy(int length);
    pyr_ren_flush_req flush;
    pyr_ren_write_req writes[$];
    plan(length);
    note_busy();

    // Flush and reset-tag writes after reset
    flush = flush_at(first_after, flushed, cfg.rob_reset_committed());
    foreach (written_after[i]) begin
      pyr_ren_write_req write = new();
      write.tag = cfg.reset_tag(probe, written_after[i]);
      write.at_cycle = first_after;
      env.exec.writes.push_back(write);
      writes.push_back(write);
    end

    armed = 1;
    reset(length);
    armed = 0;
    check(now() == first_after, $sformatf(
          "first cycle after reset is %0d, expected %0d", now(), first_after));
    check(flush.done, "the flush of the first cycle after reset was not driven");
    foreach (writes[i]) check(writes[i].done, "a write of the first cycle after reset was lost");
    phase($sformatf(
          "reset %0d released: t%0d flushed at 0x%0h, %0d reset tags of t%0d written, a group of t%0d and a commit of t%0d offered",
          number,
          flushed,
          cfg.rob_reset_committed(),
          written_after.size(),
          probe,
          stray_group_thread,
          stray_commit_thread
          ));
  endtask

  // Inputs in reset and in the first cycle after it
  virtual function void add_inputs();
    if (!armed) return;
    if (!env.rst_now) begin
      if (now() == first_after) drive_stray();
      return;
    end
    reset_cycles++;
    for (int t = 0; t < cfg.threads; t++)
      check(env.down_ready[t], $sformatf("m_disp_ready[%0d] low in reset cycle %0d", t, now()));
    if (env.reset_cycles == 1) drive_busy(env.reset_left == 0);
    else env.drive_junk();
    if (env.reset_left == 0 && env.reset_cycles > 1) begin
      foreach (written_in_reset[i]) drive_lane(i, cfg.reset_tag(probe, written_in_reset[i]));
    end
  endfunction

  function void drive_lane(int lane, int tag);
    env.vif.wr_valid[lane] = 1;
    env.vif.wr_tag[lane]   = 9'(tag);
  endfunction

  function void drive_commit(int thread, int first_rob, int count);
    env.vif.cmt_thread = 3'(thread);
    for (int p = 0; p < count; p++) begin
      env.vif.cmt_valid[p] = 1;
      env.vif.cmt_rob[p]   = 16'(cfg.rob_add(first_rob, p));
    end
  endfunction

  // Inputs of the first reset cycle, drawn from the model but never applied
  function void drive_busy(bit last);
    pyr_ren_ref_model model = env.model;
    pyr_ren_group g;
    int threads[$];
    int commit_thread = -1;
    int count = 0;
    int flush_threads[$];
    int flush_robs[$];
    int flush_thread;
    int flush_rob;
    int tags[$];
    int lane = 0;
    int due = 0;

    // Count groups that would be shown
    foreach (model.pending[i]) begin
      if (model.pending[i].take_cycle <= now() - 2 && env.down_ready[model.pending[i].thread])
        due++;
    end
    groups_due += due;
    check(due > 0, $sformatf("reset %0d: no group due in the first reset cycle", number));

    // Commit the oldest shown micro-ops of a thread
    for (int t = 0; t < cfg.threads; t++) threads.push_back(t);
    threads.shuffle();
    foreach (threads[k]) begin
      int t = threads[k];
      count = 0;
      while (count < cfg.width && count < model.log[t].size() && model.log[t][count].shown)
        count++;
      if (count == 0) continue;
      commit_thread = t;
      count = $urandom_range(count, 1);
      drive_commit(t, model.log[t][0].rob, count);
      break;
    end

    // Flush at a shown micro-op the commit leaves or ends at
    foreach (threads[k]) begin
      int t = threads[k];
      int from = (t == commit_thread) ? count - 1 : 0;
      foreach (model.log[t][i]) begin
        if (i < from || !model.log[t][i].shown) continue;
        flush_threads.push_back(t);
        flush_robs.push_back(model.log[t][i].rob);
      end
    end
    if (flush_threads.size() > 0) begin
      int pick = $urandom_range(flush_threads.size() - 1);
      flush_thread = flush_threads[pick];
      flush_rob = flush_robs[pick];
    end else begin
      flush_thread = $urandom_range(cfg.threads - 1);
      flush_rob = model.last_cmt[flush_thread];
    end
    env.vif.flush_valid = 1;
    env.vif.flush_thread = 3'(flush_thread);
    env.vif.flush_rob = 16'(flush_rob);

    // Write probe tags in a one-cycle reset, then tags in flight
    if (last) begin
      foreach (written_in_reset[i]) drive_lane(lane++, cfg.reset_tag(probe, written_in_reset[i]));
    end
    for (int t = 0; t < cfg.threads; t++) begin
      foreach (model.log[t][i]) begin
        if (model.log[t][i].shown && model.log[t][i].dest_tag >= 0)
          tags.push_back(model.log[t][i].dest_tag);
      end
    end
    tags.shuffle();
    foreach (tags[i]) if (lane < cfg.wr_lanes) drive_lane(lane++, tags[i]);

    // Offer a group to any thread
    g = env.front.make_group($urandom_range(cfg.threads - 1), now());
    env.drive_group(g);

    phase($sformatf(
          "reset %0d first cycle with %0d due for dispatch: commit of %0d micro-ops of t%0d, flush of t%0d at 0x%0h, %0d lanes, a group of %0d to t%0d",
          number,
          due,
          count,
          commit_thread,
          flush_thread,
          flush_rob,
          lane,
          g.uops.size(),
          g.thread
          ));
  endfunction

  // Group and commit that find no thread ready and nothing in flight
  function void drive_stray();
    pyr_ren_group g;
    check(env.offered == null, "the front end offered a group in the first cycle after reset");
    g = env.front.make_group(stray_group_thread, now());
    env.drive_group(g);
    drive_commit(stray_commit_thread, 0, cfg.width);
  endfunction

  // Outputs through the first cycle after reset
  function void check_reset_outputs();
    int shown = 0;
    int ready = 0;
    int perf = 0;
    bit any;
    for (int c = reset_start; c <= first_after; c++) begin
      pyr_ren_sample s = sample_at(c);
      if (s == null) begin
        fail($sformatf("no sample kept for cycle %0d", c));
        continue;
      end
      if (c < first_after) shown += s.shown;
      for (int t = 0; t < cfg.threads; t++) ready += s.ready[t];
      if (c == reset_start) continue;
      any = s.perf_renamed != 0 || s.perf_ckpt_miss;
      for (int t = 0; t < cfg.threads; t++) begin
        any |= s.perf_stall_free[t] | s.perf_stall_log[t] | s.perf_stall_recover[t] |
            s.perf_stall_down[t] | s.perf_walk[t];
      end
      if (any) perf++;
    end
    expect_that(shown == 0, $sformatf(
                "reset %0d: m_disp_valid low in every reset cycle with m_disp_ready high, %0d slots shown",
                number, shown));
    expect_that(ready == 0, $sformatf(
                "reset %0d: s_ren_ready low until the second cycle after reset, %0d bits high",
                number, ready));
    expect_that(perf == 0, $sformatf(
                "reset %0d: perf_ outputs low from the second reset cycle on, set in %0d cycles", number,
                perf));
  endfunction

  // Ready bits, probe reads and a fill
  task check_after_reset();
    pyr_ren_group reader;
    pyr_ren_uop uops[$];
    int reads[$];
    int missing = 0;
    int taken = 0;
    int rise;

    // Keep other groups out until the reader is taken
    env.front.enabled = 0;
    random_flushes(0);
    env.down.mode = env.down.ALWAYS;
    env.rob.commit_percent = 100;
    foreach (written_after[i]) reads.push_back(written_after[i]);
    foreach (written_in_reset[i]) reads.push_back(written_in_reset[i]);
    foreach (never_written[i]) reads.push_back(never_written[i]);
    reads.shuffle();
    for (int i = 0; i < cfg.width; i++) uops.push_back(op(reads[2*i], reads[2*i+1]));
    reader = offer_at(-1, probe, uops);

    // Ready in the second cycle after reset, the flushed thread by F + 3
    wait_until(first_after + 3);
    for (int t = 0; t < cfg.threads; t++)
      if (t != flushed && !ready_in(first_after + 1, t)) missing++;
    expect_that(missing == 0, $sformatf(
                "reset %0d: every unflushed thread ready in the second cycle after reset, %0d not",
                number, missing));
    rise = ready_rise(flushed, first_after + 1);
    expect_that(rise > first_after + 1 && rise <= first_after + 3, $sformatf(
                "reset %0d: t%0d flushed in the first cycle after reset, ready again in F + %0d",
                number, flushed, rise - first_after));

    // Check reset tags and ready bits
    wait_shown(reader);
    check_reader(reader);
    wait_idle();

    // Fill the reset free list
    env.fill_check();
    for (int t = 0; t < cfg.threads; t++) begin
      foreach (env.model.log[t][i]) taken += env.model.log[t][i].dest_valid;
    end
    expect_that(taken == fill_expected(), $sformatf(
                "reset %0d: a fill after reset took %0d tags, expected %0d", number, taken,
                fill_expected()));
  endtask

  function void check_reader(pyr_ren_group reader);
    pyr_ren_shown seen = shown_of(reader);
    int wrong = 0;
    if (seen == null) begin
      fail($sformatf("reset %0d: the probe reader of t%0d was not shown", number, probe));
      return;
    end
    expect_that(seen.rob[0] == 0, $sformatf(
                "reset %0d: first group of t%0d after reset shown with ROB id 0x%0h", number,
                probe, seen.rob[0]));
    foreach (reader.uops[i]) begin
      for (int s = 0; s < 2; s++) begin
        int areg = reader.uops[i].src_areg[s];
        int tag = cfg.reset_tag(probe, areg);
        bit ready = 0;
        foreach (written_after[k]) ready |= written_after[k] == areg;
        if (seen.src_tag[i][s] == tag && seen.src_ready[i][s] == ready) continue;
        wrong++;
        fail($sformatf("reset %0d: t%0d r%0d shown with tag %0d ready %0d, expected %0d ready %0d",
                       number, probe, areg, seen.src_tag[i][s], seen.src_ready[i][s], tag, ready));
      end
    end
    expect_that(wrong == 0, $sformatf(
                "reset %0d: %0d reads of t%0d show reset tags, ready for the %0d written after reset",
                number, 2 * cfg.width, probe, written_after.size()));
  endfunction
endclass

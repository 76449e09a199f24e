// Protocol errors the engine survives

class pyr_ren_test_protocol_errors extends pyr_ren_test_directed;
  bit wide_thread;
  bit wide_areg;

  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  // A flush at the last commit is taken and the next id follows it
  task confirm_window(int thread, string what);
    int last = env.model.last_cmt[thread];
    int flush_cycle = now() + 1;
    pyr_ren_group next;
    pyr_ren_shown seen;
    flush(thread, last);
    wait_cycles(1);
    expect_that(!ready_in(flush_cycle + 1, thread), $sformatf(
                "%s: flush of t%0d at the last commit %0d taken", what, thread, last));
    next = offer_at(-1, thread, {op(-1, -1, 1)});
    wait_shown(next);
    seen = shown_of(next);
    if (seen == null) begin
      fail($sformatf("%s: group after the flush not shown", what));
      return;
    end
    expect_that(seen.rob[0] == cfg.rob_add(last, 1), $sformatf(
                "%s: next id %0d, expected %0d", what, seen.rob[0], cfg.rob_add(last, 1)));
  endtask

  // Wait until every micro-op of the thread has been written
  task wait_written(int thread);
    auto_execute(1, 0, 1);
    for (int c = 0; c < 200; c++) begin
      bit all = 1;
      foreach (env.model.log[thread][i]) all &= env.model.log[thread][i].done_before(now());
      if (all) break;
      wait_cycles(1);
    end
    auto_execute(0);
  endtask

  // Offer a group in an exact cycle and check that nothing is taken
  task expect_refused(int cycle, int thread, string what);
    pyr_ren_group g = offer_at(cycle, thread, {op(-1, -1, 3)});
    pyr_ren_sample s;
    wait_until(cycle + 1);
    s = sample_at(cycle + 1);
    expect_that(!g.taken && s != null && s.perf_renamed == 0, $sformatf(
                "%s: group for t%0d in cycle %0d taken nothing", what, thread, cycle));
  endtask

  task slot_gap();
    pyr_ren_group g;
    pyr_ren_group reader;
    pyr_ren_shown seen;
    int extra = cfg.width - 1;
    phase($sformatf("slot gap: slot 0 valid, slot 1 empty, slot %0d valid", extra));
    offer(0, {op(1, -1, 2)}, g);
    env.vif.ren_valid[extra] = 1;
    env.vif.ren_src_valid[extra][0] = 0;
    env.vif.ren_src_valid[extra][1] = 0;
    env.vif.ren_dest_valid[extra] = 1;
    env.vif.ren_dest_areg[extra] = 2;
    env.vif.ren_ckpt[extra] = 0;
    wait_shown(g);
    reader = offer_at(-1, 0, {op(2, -1, -1)});
    wait_shown(reader);
    seen = shown_of(reader);
    if (seen == null) begin
      fail("slot gap: reader not shown");
      return;
    end
    expect_that(seen.src_tag[0][0] == g.uops[0].dest_tag, $sformatf(
                "slot gap: r2 maps to slot 0 (tag %0d), expected %0d",
                seen.src_tag[0][0], g.uops[0].dest_tag));
    expect_that(seen.rob[0] == cfg.rob_add(g.uops[0].rob, 1), $sformatf(
                "slot gap: one id given, reader has id %0d", seen.rob[0]));
  endtask

  task not_ready();
    int flush_cycle;
    phase("group for a thread whose ready bit is low");
    flush_cycle = now() + 2;
    void'(flush_at(flush_cycle, 0, env.model.last_cmt[0]));
    expect_refused(flush_cycle + 1, 0, "recovering thread");
    expect_that(!ready_in(flush_cycle + 1, 0), "s_ren_ready[0] low in F + 1");
    if (wide_thread) begin
      phase("groups for thread numbers of T and above");
      expect_refused(now() + 2, cfg.threads, "thread T");
      expect_refused(now() + 2, (1 << cfg.thread_bits()) - 1, "highest thread number");
    end
    wait_cycles(4);
    for (int t = 0; t < cfg.threads; t++)
      expect_that(env.sample.ready[t], $sformatf("s_ren_ready[%0d] high afterwards", t));
  endtask

  task areg_range();
    pyr_ren_group g;
    pyr_ren_shown seen;
    phase($sformatf("register %0d, the first out of range, in slot 0", cfg.aregs));
    offer(0, {op(-1, 1, -1), op(1, -1, 4)}, g);
    env.vif.ren_src_valid[0][0] = 1;
    env.vif.ren_src_areg[0][0] = 6'(cfg.aregs);
    env.vif.ren_dest_valid[0] = 1;
    env.vif.ren_dest_areg[0] = 6'(cfg.aregs);
    wait_shown(g);
    seen = shown_of(g);
    if (seen == null) begin
      fail("register out of range: group not shown");
      return;
    end
    expect_that(!seen.src_valid[0][0] && !seen.src_ready[0][0] && !seen.dest_valid[0],
                "register out of range: source and destination shown not valid");
  endtask

  task commit_errors();
    pyr_ren_group g;
    pyr_ren_commit_req request;
    int count;
    phase("commit with a slot gap, then with a wrong id");
    offer(0, {op(-1, -1, 1), op(-1, -1, 2), op(-1, -1, 3)}, g);
    wait_shown(g);
    wait_written(0);
    request = commit_at(-1, 0, 1);
    while (!request.done) @(env.cycle_end);
    env.vif.cmt_valid[2] = 1;
    env.vif.cmt_rob[2] = 16'(g.uops[2].rob);
    request = commit_at(-1, 0, 1);
    while (!request.done) @(env.cycle_end);
    env.vif.cmt_rob[0] = 16'(cfg.rob_add(g.uops[1].rob, 5));
    confirm_window(0, "after the commit errors");

    // Commit more slots than micro-ops in flight
    phase("commit past the micro-ops in flight");
    wait_written(0);
    count = env.model.in_flight(0);
    request = commit_at(-1, 0, count);
    while (!request.done) @(env.cycle_end);
    for (int p = count; p < cfg.width && p < count + 2; p++) begin
      env.vif.cmt_valid[p] = 1;
      env.vif.cmt_rob[p] = 16'(cfg.rob_add(env.model.last_cmt[0], p - count + 1));
    end
    confirm_window(0, "after the excess commit");

    if (wide_thread) begin
      phase("commit for thread T");
      wait_written(0);
      wait_cycles(1);
      env.vif.cmt_valid[0] = 1;
      env.vif.cmt_thread = 3'(cfg.threads);
      env.vif.cmt_rob[0] = 16'(cfg.rob_add(env.model.last_cmt[0], 1));
      wait_cycles(1);
      confirm_window(0, "after the commit for thread T");
    end
  endtask

  task flush_errors();
    int flush_cycle;
    phase("flushes outside the window");
    flush_cycle = now() + 1;
    flush(0, cfg.rob_add(env.model.next_rob[0], 2));
    wait_cycles(1);
    expect_that(ready_in(flush_cycle + 1, 0), "flush at an id not yet given ignored");
    flush_cycle = now() + 1;
    flush(0, cfg.rob_add(env.model.last_cmt[0], -1));
    wait_cycles(1);
    expect_that(ready_in(flush_cycle + 1, 0), "flush older than the last commit ignored");
    if (wide_thread) begin
      flush_cycle = now();
      env.vif.flush_valid = 1;
      env.vif.flush_thread = 3'(cfg.threads);
      env.vif.flush_rob = 16'(env.model.last_cmt[0]);
      wait_cycles(2);
      for (int t = 0; t < cfg.threads; t++)
        expect_that(ready_in(flush_cycle + 1, t), $sformatf(
                    "flush of thread T ignored, s_ren_ready[%0d] high", t));
    end
    confirm_window(0, "after the ignored flushes");
  endtask

  // Let every micro-op of the thread commit and every walk end
  task quiet();
    auto_execute(1);
    auto_commit(1);
    wait_idle();
    auto_commit(0);
    auto_execute(0);
  endtask

  // Number of micro-ops shown from one cycle to another
  function int shown_between(int from, int to);
    int count = 0;
    for (int c = from; c <= to; c++) begin
      pyr_ren_sample s = sample_at(c);
      if (s != null) count += s.shown;
    end
    return count;
  endfunction

  task flush_inside();
    pyr_ren_group g;
    pyr_ren_group younger;
    pyr_ren_group reader;
    pyr_ren_uop writers[];
    int flush_cycle;
    int named;
    quiet();

    // Hold two groups in the engine and flush inside the older one
    phase("flush naming a micro-op still inside the engine");
    down_force(0, 0);
    offer(0, {op(-1, -1, 1), op(-1, -1, 2), op(-1, -1, 3)}, g);
    offer(0, {op(-1, -1, 4)}, younger);
    wait_cycles(2);
    named = g.uops[1].rob;
    flush_cycle = now() + 1;
    flush(0, named);
    down_force(0, -1);
    wait_cycles(12);
    expect_that(g.taken && younger.taken && g.show_cycle < 0 && younger.show_cycle < 0 &&
                shown_between(flush_cycle, now()) == 0, $sformatf(
                "flush at id %0d inside the engine: neither group shown after it", named));
    expect_that(env.model.in_flight(0) == 2, $sformatf(
                "two micro-ops stay in flight, never shown (model holds %0d)",
                env.model.in_flight(0)));

    // Remove them with a flush at the last commit, then read the mappings
    // from before the two groups
    confirm_window(0, "after the flush inside the engine");
    map_before(0, writers);
    reader = offer_at(-1, 0, {op(1, 2, -1), op(3, 4, -1)});
    wait_shown(reader);
    expect_sources(reader, writers, "after the flush inside the engine");
  endtask

  task commit_inside();
    pyr_ren_group g;
    pyr_ren_group reader;
    pyr_ren_shown seen;
    int first;
    quiet();

    // Commit both micro-ops of a group held in the engine, one in its
    // source-ready stage and one in the output queue
    phase("commit of micro-ops not yet shown");
    down_force(0, 0);
    offer(0, {op(-1, -1, 5), op(-1, -1, 6)}, g);
    first = g.take_cycle + 1;
    env.model.allow_unshown_commit = 1;
    void'(commit_at(first, 0, 1));
    void'(commit_at(first + 2, 0, 1));
    wait_until(first + 3);
    env.model.allow_unshown_commit = 0;
    expect_that(g.uops[0].committed && g.uops[1].committed && g.show_cycle < 0,
                "both micro-ops committed while the group is inside the engine");
    down_force(0, -1);
    wait_shown(g);
    expect_that(g.show_cycle > first + 2, $sformatf(
                "group shown in cycle %0d after its commits", g.show_cycle));

    // The committed map now holds the group's tags
    quiet();
    confirm_window(0, "after the commit before the show");
    reader = offer_at(-1, 0, {op(5, 6, -1)});
    wait_shown(reader);
    seen = shown_of(reader);
    if (seen == null) begin
      fail("commit before the show: reader not shown");
      return;
    end
    expect_that(seen.src_tag[0][0] == g.uops[0].dest_tag &&
                seen.src_tag[0][1] == g.uops[1].dest_tag, $sformatf(
                "r5 and r6 read tags %0d and %0d, committed before the show as %0d and %0d",
                seen.src_tag[0][0], seen.src_tag[0][1], g.uops[0].dest_tag, g.uops[1].dest_tag));
  endtask

  task write_free();
    int tags[$];
    int hits[$];
    int first;
    pyr_ren_group writer;
    pyr_ren_group reader;
    pyr_ren_shown seen;
    auto_execute(1);
    auto_commit(1);
    wait_idle();
    auto_commit(0);
    auto_execute(0);

    // Write every free tag, so the next destination is one of them
    foreach (env.model.tag_state[tag]) begin
      if (env.model.tag_state[tag] == env.model.FREE && env.model.certain_from[tag] <= now())
        tags.push_back(tag);
    end
    phase($sformatf("write all %0d free tags", tags.size()));
    first = now() + 1;
    foreach (tags[i]) write_at(first + i / cfg.wr_lanes, tags[i]);
    wait_until(first + (tags.size() - 1) / cfg.wr_lanes);

    // Check that the taken tag stays not ready until written again
    offer(0, {op(-1, -1, 6)}, writer);
    offer(0, {op(6, -1, 7)}, reader);
    wait_shown(reader);
    seen = shown_of(reader);
    if (seen == null) begin
      fail("written free tag: reader not shown");
      return;
    end
    hits = tags.find_first_index(x) with (x == writer.uops[0].dest_tag);
    expect_that(hits.size() > 0, $sformatf(
                "destination tag %0d was written while free", writer.uops[0].dest_tag));
    expect_that(seen.src_tag[0][0] == writer.uops[0].dest_tag && !seen.src_ready[0][0], $sformatf(
                "reader of tag %0d, written while free, shows ready %0d",
                writer.uops[0].dest_tag, seen.src_ready[0][0]));
  endtask

  virtual task body();
    string rules[$] = '{"ren_gap", "ren_not_ready", "cmt_gap", "cmt_order", "cmt_unshown",
                        "cmt_excess", "flush_window", "flush_unshown", "wr_free"};
    wide_thread = (1 << cfg.thread_bits()) > cfg.threads;
    wide_areg = (1 << cfg.areg_bits()) > cfg.aregs;
    if (wide_areg) rules.push_back("ren_areg");
    require_expected(rules);
    keep_shown();
    phase("boot thread 0");
    boot(0);

    slot_gap();
    not_ready();
    if (wide_areg) areg_range();
    commit_errors();
    flush_errors();
    flush_inside();
    commit_inside();
    write_free();

    // Check that legal random traffic still passes
    phase("random traffic after the errors");
    auto_execute(1);
    auto_commit(1);
    wait_idle();
    traffic(1);
    random_flushes(1, 10);
    wait_cycles(1500);
    random_flushes(0);
  endtask
endclass

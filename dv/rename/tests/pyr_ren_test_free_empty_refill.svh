// Free list drained to empty and refilled

class pyr_ren_test_free_empty_refill extends pyr_ren_test_directed;
  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  function bit seen_in(int from, int to, int kind, int thread);
    for (int c = from; c <= to; c++) begin
      pyr_ren_sample s = sample_at(c);
      if (s == null) continue;
      case (kind)
        0: if (s.perf_stall_free[thread]) return 1;
        1: if (s.perf_stall_log[thread]) return 1;
        default: if (s.perf_walk[thread]) return 1;
      endcase
    end
    return 0;
  endfunction

  virtual task body();
    pyr_ren_group taken[$];
    int tags[$];
    int start;
    int flush_cycle;
    int rise;
    int flushed = (cfg.threads > 1) ? 1 : 0;
    pyr_ren_group again;
    pyr_ren_group refill;
    keep_shown();

    // Check that the free list runs out before the logs do
    if (fill_expected() != cfg.free_depth()) begin
      fail($sformatf("build holds %0d tags in its logs, fewer than its %0d free tags",
                     fill_expected(), cfg.free_depth()));
      return;
    end

    // Offer destination-only groups until no thread is ready
    phase($sformatf("take all %0d free tags", cfg.free_depth()));
    start = now();
    fill_groups(taken);
    group_tags(taken, tags);
    expect_that(tags.size() == cfg.free_depth() && tags.unique().size() == tags.size(),
                $sformatf("%0d distinct tags taken of %0d", tags.unique().size(), tags.size()));
    for (int t = 0; t < cfg.threads; t++) begin
      expect_that(!env.sample.ready[t], $sformatf("s_ren_ready[%0d] low with no free tags", t));
      expect_that(seen_in(start, now(), 0, t), $sformatf("perf_stall_free[%0d] seen", t));
      expect_that(!seen_in(start, now(), 1, t), $sformatf("perf_stall_log[%0d] never set", t));
    end

    // Overlap commit releases with the first walk releases of a flush
    phase("refill with commits of t0 and a flush of every micro-op of t1");
    auto_execute(1, 0, 2);
    for (int c = 0; c < 200 && !env.model.log[0][3 * cfg.width - 1].executed; c++)
      wait_cycles(1);
    expect_that(env.model.log[0][3 * cfg.width - 1].executed, "oldest micro-ops of t0 written");
    flush_cycle = now() + 2;
    for (int k = 0; k < 3; k++) void'(commit_at(flush_cycle + k, 0, cfg.width));
    if (flushed != 0) void'(flush_at(flush_cycle, flushed, env.model.last_cmt[flushed]));
    wait_until(flush_cycle + 4 + cfg.free_depth() / cfg.width / cfg.threads);

    // Check the ready bits, as the old tags of a commit in F are free at the end of F + 1
    expect_that(!ready_in(flush_cycle + 1, 0), "s_ren_ready[0] low in F + 1");
    expect_that(ready_in(flush_cycle + 2, 0), "s_ren_ready[0] high in F + 2");
    if (flushed != 0) begin
      expect_that(!ready_in(flush_cycle + 1, flushed), "flushed thread low in F + 1");
      expect_that(seen_in(flush_cycle + 1, now(), 2, flushed), "perf_walk of the flushed thread");
      rise = ready_rise(flushed, flush_cycle + 1);
      expect_that(rise > flush_cycle + 1 && rise <= flush_cycle + 3, $sformatf(
                  "flushed thread high again in F + %0d, bound F + 3", rise - flush_cycle));
    end

    // Rename again from the refilled list
    phase("rename again");
    refill = offer_at(-1, 0, {op(0, 1, 2), op(2, 3, 4), op(4, -1, 5)});
    if (flushed != 0) begin
      again = offer_at(-1, flushed, {op(-1, -1, 0), op(0, -1, 1)});
      wait_shown(again);
      expect_that(again.show_cycle > 0, "flushed thread renames again");
    end
    wait_shown(refill);
    expect_that(refill.show_cycle > 0, "t0 renames again");
    auto_commit(1);
    wait_idle();
  endtask
endclass

// Reset with a missed load outstanding

class pyr_test_reset_first_cycle extends pyr_test_directed;
  pyr_load_op removed_fill;
  bit watching;

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Check ready outputs around reset and that the removed fill never returns
  task watch();
    int after_rst = 3;
    bit reset_seen;
    while (watching) begin
      @(env.cycle_end);
      reset_seen |= env.rst_now;
      if (reset_seen && env.loads.offered == removed_fill)
        fail("the fill of a load removed by reset is offered");
      // Read the outputs as they stand now, since both are gated by rst
      if (env.rst_now) begin
        bit busy = env.vif.fill_ready;
        after_rst = 0;
        for (int t = 0; t < cfg.threads; t++) busy |= env.vif.disp_ready[t];
        if (busy)
          fail($sformatf("s_disp_ready or s_fill_ready high in reset cycle %0d", env.reset_cycles));
      end else if (after_rst < 2) begin
        bit all_ready = env.fill_ready;
        bit any_ready = env.fill_ready;
        after_rst++;
        for (int t = 0; t < cfg.threads; t++) begin
          all_ready &= env.ready[t];
          any_ready |= env.ready[t];
        end
        if (after_rst == 1 && any_ready)
          fail("a ready output is high in the first cycle after reset");
        if (after_rst == 2 && !all_ready)
          fail("a ready output is low in the second cycle after reset");
      end
    end
  endtask

  virtual task body();
    int length = 3;
    int first;
    pyr_uop slow;
    pyr_uop next;

    // Run traffic and leave one miss waiting for its fill
    phase("random traffic");
    env.loads.hit_percent = 80;
    traffic(1);
    wait_cycles(200);
    slow = make_load(0, -1, -1, ANY_BANK, 0, 80);
    dispatch({slow});
    while (!slow.issued || now() < slow.issue_cycle + cfg.lat_load) wait_cycles(1);
    foreach (env.loads.fills[i])
      if (env.loads.fills[i].uop == slow) removed_fill = env.loads.fills[i];
    reached(removed_fill != null && !slow.completed, $sformatf(
            "missed load %s waits for its fill", where(slow)));

    // Reset, then dispatch in the first ready cycle
    watching = 1;
    fork
      watch();
    join_none
    phase($sformatf(
          "reset for %0d cycles with %0d micro-ops outstanding", length, env.rename.outstanding()));
    reset(length);
    first = now();
    reached(env.after_reset == 1, $sformatf("first cycle after reset at %0d", first));
    next = make(0, ALU);
    dispatch_at(first + 1, {next});
    phase("traffic after reset");
    wait_cycles(300);
    traffic(0);
    settle("reset_first_cycle");
    watching = 0;

    expect_that(next.issued && next.issue_cycle == first + 5 && next.completed, $sformatf(
                "micro-op dispatched in the first ready cycle: %s", where(next)));
    expect_that(!slow.completed, "load removed by reset never completes");
  endtask
endclass

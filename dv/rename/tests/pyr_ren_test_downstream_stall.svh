// Consumer stalls of one and of many cycles while groups flow

class pyr_ren_test_downstream_stall extends pyr_ren_test_directed;
  localparam int QUEUE_GROUPS = 3;

  int stall_start;
  int stall_end;
  int taken_in_stall;
  bit watching;

  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  // Check every cycle that no ready bit is high while the queue lacks room
  task watch_ready();
    int held = 0;
    while (watching) begin
      @(env.cycle_end);
      for (int t = 0; t < cfg.threads; t++) begin
        if (env.sample.ready[t] && held + 1 > QUEUE_GROUPS)
          fail($sformatf("s_ren_ready[%0d] high with %0d groups inside the engine", t, held));
      end
      if (env.offered != null && env.offered.taken && now() >= stall_start && now() <= stall_end)
        taken_in_stall++;
      held = env.model.pending.size();
    end
  endtask

  virtual task body();
    pyr_ren_group groups[$];
    int users = (cfg.threads > 1) ? 2 : 1;
    int start;
    int last_show = -1;
    int taken = 0;
    for (int t = 0; t < users; t++) begin
      phase($sformatf("boot thread %0d", t));
      boot(t);
    end
    auto_execute(1, 0, 3);
    auto_commit(1);

    // Queue full groups, threads in turn
    phase("stream of groups");
    for (int n = 0; n < 150; n++) groups.push_back(offer_writes(-1, n % users, 3 * n));
    start = now();
    stall_start = start + 60;
    stall_end = start + 99;
    watching = 1;
    fork
      watch_ready();
    join_none

    // Drop the consumer's ready for one cycle, then for many
    down_low(0, start + 20, start + 20);
    wait_until(start + 30);
    phase("consumer stalls for 40 cycles");
    down_low(0, stall_start, stall_end);
    wait_until(stall_end + 1);
    phase($sformatf("%0d groups taken during the long stall", taken_in_stall));
    expect_that(taken_in_stall <= QUEUE_GROUPS, $sformatf(
                "%0d groups taken while the consumer stalled, queue of %0d",
                taken_in_stall,
                QUEUE_GROUPS
                ));
    if (users > 1) begin
      phase("thread 1 stalls for one cycle and then for 12");
      down_low(1, now() + 5, now() + 5);
      wait_cycles(10);
      down_low(1, now() + 5, now() + 16);
    end
    wait_shown(groups[$], 1000);
    watching = 0;
    wait_idle();

    // Check that every taken group was shown once, in the order taken
    foreach (groups[i]) begin
      if (!groups[i].taken) continue;
      taken++;
      if (groups[i].show_cycle <= last_show) begin
        fail($sformatf("group %s shown in cycle %0d, after a later group in %0d",
                       groups[i].describe(), groups[i].show_cycle, last_show));
        break;
      end
      last_show = groups[i].show_cycle;
    end
    expect_that(taken == groups.size(), $sformatf("%0d of %0d groups taken and shown in order",
                                                  taken, groups.size()));
  endtask
endclass

// Random, reset and throughput tests

class pyr_test_random extends pyr_test_base;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Random destinations meet in banks far more often than rotating ones
  virtual function void configure();
    random_flushes(1, 4);
    env.rename.random_dest = 1;
  endfunction

  virtual task run();
    configure();
    apply_overrides();
    traffic(1);
    phase($sformatf("random traffic for %0d cycles", env.run_cycles));
    for (int done = 0; done < env.run_cycles; done += 1000) begin
      wait_cycles((env.run_cycles - done < 1000) ? env.run_cycles - done : 1000);
      phase($sformatf(
            "%0d dispatched, %0d flushes, %0d errors",
            env.rename.next_id,
            env.flushes,
            env.error_count()
            ));
    end
  endtask
endclass

class pyr_test_random_flush extends pyr_test_random;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // More loads and misses, and flushes aimed at fills on offer
  virtual function void configure();
    random_flushes(1, 40);
    env.flush_fill_percent  = 50;
    env.loads.hit_percent   = 70;
    env.traffic.weight_load = 3;
  endfunction
endclass

// Destinations and so sources crowd into two banks
class pyr_test_random_hot extends pyr_test_random;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    random_flushes(1, 4);
    env.rename.hot_banks = 2;
    env.traffic.source_percent = 90;
  endfunction
endclass

class pyr_test_reset_traffic extends pyr_test_random;
  int resets = 3;

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    random_flushes(1, 20);
    env.loads.hit_percent  = 70;
    env.rename.random_dest = 1;
  endfunction

  virtual task run();
    int slice = env.run_cycles / (resets + 1);
    configure();
    apply_overrides();
    traffic(1);
    for (int r = 0; r < resets; r++) begin
      int length = $urandom_range(5, 2);
      wait_cycles($urandom_range(slice, slice / 2));

      // Wait for a fill on offer and micro-ops in flight
      while (env.loads.fills.size() == 0 || env.rename.outstanding() < cfg.issue_width) begin
        wait_cycles(1);
      end
      phase($sformatf(
            "reset %0d for %0d cycles with %0d micro-ops and %0d loads outstanding",
            r + 1,
            length,
            env.rename.outstanding(),
            env.loads.pending()
            ));
      reset(length);
      wait_cycles(1);
      check(env.first_dispatch_offset == 2, $sformatf(
            "first dispatch %0d cycles after reset, expected 2", env.first_dispatch_offset));
      phase("traffic resumed");
    end
    wait_cycles(slice);
  endtask
endclass

class pyr_test_throughput extends pyr_test_base;
  int warmup = 500;
  bit check_targets = 1;

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.rename.random_dest = 0;
  endfunction

  virtual task run();
    pyr_perf_model model;
    real measured;
    real expected;
    real gap;
    real read;
    real write;
    real group;
    string policy = "bank-rotating";
    configure();
    if (env.rename.random_dest) policy = "random";

    // Independent micro-ops, every source committed, full groups
    env.traffic.committed_sources = 1;
    env.traffic.dispatch_percent = 100;
    env.traffic.full_percent = 100;
    env.traffic.weight_alu = 5;
    env.traffic.weight_mul = 1;
    env.traffic.weight_load = 2;
    env.loads.hit_percent = 90;
    random_flushes(0);
    phase($sformatf(
          "throughput workload, %s destinations, %0d warm-up and %0d measured cycles",
          policy,
          warmup,
          env.run_cycles
          ));
    traffic(1);
    wait_cycles(warmup);
    env.open_window();
    wait_cycles(env.run_cycles);
    env.close_window();
    traffic(0);
    env.window.print("measured window");

    phase("running the unlimited-port model");
    model = new(cfg);
    model.warmup_cycles = warmup;
    model.hit_percent = env.loads.hit_percent;
    model.fill_delay_max = env.loads.fill_delay_max;
    expected = model.run_throughput(env.run_cycles, env.seed);
    measured = env.window.per_cycle();
    gap = (expected > 0.0) ? 100.0 * (expected - measured) / expected : 100.0;
    $display("[test] completed per cycle %0.3f, unlimited-port model %0.3f, gap %0.2f%%", measured,
             expected, gap);
    read  = env.window.share(env.window.kill_read);
    write = env.window.share(env.window.kill_write);
    group = env.window.share(env.window.kill_group);
    $display("[test] bank-conflict kills %0.2f%% (read %0.2f%%, write %0.2f%%, group %0.2f%%)",
             env.window.bank_share(), read, write, group);
    if (!check_targets) return;
    check(measured >= 7.0, $sformatf("%0.3f completed per cycle, target at least 7.0", measured));
    check(env.window.bank_share() <= 4.0, $sformatf(
          "bank-conflict kills %0.2f%% of selected, target at most 4%%", env.window.bank_share()));
    check(gap <= 3.0, $sformatf("%0.2f%% below the unlimited-port model, target within 3%%", gap));
  endtask
endclass

// Reported for comparison only, so it asserts nothing but correctness
class pyr_test_throughput_random_dest extends pyr_test_throughput;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.rename.random_dest = 1;
    check_targets = 0;
  endfunction
endclass

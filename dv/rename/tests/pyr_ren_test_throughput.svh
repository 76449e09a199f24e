// Steady-state rename and dispatch rate

class pyr_ren_test_throughput extends pyr_ren_test_directed;
  int warmup = 100;
  int window = 1000;

  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  // Count takes and shown micro-ops over the window after a warm-up
  task measure(string what);
    longint renamed_start;
    int renamed;
    int shown = 0;
    real rate;
    real shown_rate;
    wait_cycles(warmup);
    renamed_start = env.model.renamed;
    for (int c = 0; c < window; c++) begin
      @(env.cycle_end);
      shown += env.sample.shown;
    end
    renamed = int'(env.model.renamed - renamed_start);
    rate = real'(renamed) / real'(window);
    shown_rate = real'(shown) / real'(window);
    phase($sformatf("%s: %0.3f renamed and %0.3f shown per cycle over %0d cycles, W = %0d", what,
                    rate, shown_rate, window, cfg.width));
    expect_that(rate >= 0.99 * cfg.width, $sformatf("%s: rename rate %0.3f of %0d", what, rate,
                                                    cfg.width));
    expect_that(shown_rate >= 0.99 * cfg.width, $sformatf("%s: dispatch rate %0.3f of %0d", what,
                                                          shown_rate, cfg.width));
  endtask

  virtual task body();
    for (int t = 0; t < cfg.threads; t++) begin
      phase($sformatf("boot thread %0d", t));
      boot(t);
    end

    // Offer full groups with few dependences, so that execution and commit keep pace
    auto_execute(1, 0, 1);
    auto_commit(1);
    env.rob.full_percent = 100;
    env.front.offer_percent = 100;
    env.front.full_percent = 100;
    env.front.near_percent = 0;
    env.front.src_percent = '{50, 0};

    phase("one thread back to back");
    env.front.thread_mask = 1;
    env.front.enabled = 1;
    measure("one thread");

    phase("threads in turn");
    env.front.thread_mask = -1;
    env.front.alternate = 1;
    measure($sformatf("threads in turn (%0d)", cfg.threads));

    env.front.enabled = 0;
    wait_idle();
  endtask
endclass

// Test base class and directed-test API

class pyr_test_base;
  pyr_tb_env env;
  pyr_tb_cfg cfg;

  function new(pyr_tb_env env);
    this.env = env;
    this.cfg = env.cfg;
  endfunction

  virtual task run();
  endtask

  // Time
  function int now();
    return env.cycle;
  endfunction

  task wait_cycles(int count);
    env.wait_cycles(count);
  endtask

  // Return at the end of the given cycle
  task wait_until(int target);
    while (env.cycle < target) @(env.cycle_end);
  endtask

  // Micro-ops from architectural registers, -1 for none
  function pyr_uop uop(int thread, int cls, int src0 = -1, int src1 = -1, int dest = -1,
                       int opcode = -1);
    pyr_uop u;
    if (!env.rename.can_allocate(thread, dest >= 0)) begin
      fail($sformatf("no ROB id or free tag left for thread %0d", thread));
      return null;
    end
    u = env.rename.create(thread, cls, (opcode < 0) ? $urandom() : opcode);
    if (src0 >= 0) env.rename.set_source_arch(u, 0, src0);
    if (src1 >= 0) env.rename.set_source_arch(u, 1, src1);
    if (dest >= 0) void'(env.rename.set_dest(u, dest));
    env.rename.append(u);
    return u;
  endfunction

  // Micro-ops from explicit tags; dest_tag -1 takes the next free tag
  function pyr_uop uop_tags(int thread, int cls, int src0_tag = -1, int src1_tag = -1,
                            int dest_arch = -1, int dest_tag = -1, int opcode = -1);
    pyr_uop u;
    if (!env.rename.can_allocate(thread, dest_arch >= 0)) begin
      fail($sformatf("no ROB id or free tag left for thread %0d", thread));
      return null;
    end
    u = env.rename.create(thread, cls, (opcode < 0) ? $urandom() : opcode);
    if (src0_tag >= 0) env.rename.set_source_tag(u, 0, src0_tag);
    if (src1_tag >= 0) env.rename.set_source_tag(u, 1, src1_tag);
    if (dest_arch >= 0 && !env.rename.set_dest(u, dest_arch, dest_tag))
      fail($sformatf("tag %0d is not free", dest_tag));
    env.rename.append(u);
    return u;
  endfunction

  // Tag an architectural register maps to now
  function int tag_of(int thread, int arch);
    return env.rename.map[thread][arch];
  endfunction

  // A free tag in a bank, -1 when the bank has none
  function int free_tag(int bank);
    return env.rename.free_in_bank(bank);
  endfunction

  // Dispatch a group in the first cycle all its threads are ready
  task dispatch(pyr_uop group[$]);
    pyr_dispatch_group request = new();
    request.uops = group;
    env.groups.push_back(request);
    while (!request.done) @(env.cycle_end);
  endtask

  // Dispatch a group in an exact cycle; a thread not ready then is an error
  task dispatch_at(int cycle, pyr_uop group[$]);
    pyr_dispatch_group request = new();
    request.uops = group;
    request.at_cycle = cycle;
    env.groups.push_back(request);
    while (!request.done) @(env.cycle_end);
  endtask

  // Force the outcome of loads: thread or rob -1 matches any, count 0 never expires
  function void force_load(int thread, int rob, bit hit, int fill_delay = -1, int count = 1);
    env.loads.force_outcome(thread, rob, hit, fill_delay, count);
  endfunction

  // Present a flush in the next cycle, or in an exact cycle
  task flush(int thread, int rob);
    flush_at(-1, thread, rob);
  endtask

  task flush_at(int cycle, int thread, int rob);
    pyr_flush_request request = new();
    request.thread = thread;
    request.rob = rob;
    request.at_cycle = cycle;
    env.flush_requests.push_back(request);
    while (!request.done) @(env.cycle_end);
  endtask

  // Assert reset for a number of cycles; return in the first cycle after it
  task reset(int cycles);
    env.request_reset(cycles);
    do @(env.cycle_end); while (env.after_reset != 1);
  endtask

  // Performance events
  function pyr_perf_counts perf_total();
    return env.total;
  endfunction

  function pyr_perf_sample perf_at(int cycle);
    pyr_perf_sample none;
    if (env.perf_log.exists(cycle)) return env.perf_log[cycle];
    return none;
  endfunction

  // Wait until every micro-op has completed and committed
  task wait_idle();
    env.wait_idle();
  endtask

  // Stop random traffic and flushes, then wait until idle
  task drain();
    traffic(0);
    random_flushes(0);
    env.wait_idle();
  endtask

  // Random traffic and flushes
  function void traffic(bit enabled);
    env.traffic.enabled = enabled;
  endfunction

  function void random_flushes(bit enabled, int per_mille = 20);
    env.flush_enabled   = enabled;
    env.flush_per_mille = per_mille;
  endfunction

  // Let the command line override the traffic knobs of a test
  function void apply_overrides();
    int value;
    if ($value$plusargs("hide_ready=%d", value)) env.traffic.hide_ready_percent = value;
    if ($value$plusargs("flush_rate=%d", value)) env.flush_per_mille = value;
    if ($value$plusargs("hit=%d", value)) env.loads.hit_percent = value;
    if ($value$plusargs("fill_delay=%d", value)) env.loads.fill_delay_max = value;
    if ($value$plusargs("hot_banks=%d", value)) env.rename.hot_banks = value;
  endfunction

  // Outcome
  function void fail(string text);
    env.error($sformatf("%s: %s", env.test_name, text));
  endfunction

  function void check(bit condition, string text);
    if (!condition) fail(text);
  endfunction

  function void phase(string text);
    $display("[test] cycle %0d: %s", env.cycle, text);
  endfunction
endclass

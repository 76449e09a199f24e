// Test base class

class pyr_ren_test_base;
  pyr_ren_env env;
  pyr_ren_cfg cfg;

  function new(pyr_ren_env env);
    this.env = env;
    this.cfg = env.cfg;
  endfunction

  virtual task run();
  endtask

  // Called in every cycle once the environment has driven its inputs, and in
  // reset before the models are emptied. A test can add inputs here that the
  // reference model must not apply.
  virtual function void add_inputs();
  endfunction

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

  // Random traffic on every model
  function void traffic(bit enabled);
    env.front.enabled = enabled;
    env.rob.enabled   = enabled;
    env.exec.enabled  = enabled;
  endfunction

  function void random_flushes(bit enabled, int per_mille = 5);
    env.flusher.enabled   = enabled;
    env.flusher.per_mille = per_mille;
  endfunction

  // Let the command line override the traffic knobs of a test
  function void apply_overrides();
    int value;
    if ($value$plusargs("flush_rate=%d", value)) env.flusher.per_mille = value;
    if ($value$plusargs("commit_rate=%d", value)) env.rob.commit_percent = value;
    if ($value$plusargs("ckpt_rate=%d", value)) env.front.ckpt_percent = value;
    if ($value$plusargs("down_mode=%d", value)) env.down.mode = value;
  endfunction

  // Assert reset for a number of cycles; return in the first cycle after it
  task reset(int cycles);
    env.request_reset(cycles);
    do @(env.cycle_end); while (env.after_reset != 1);
  endtask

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

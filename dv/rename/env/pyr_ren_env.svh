// Rename testbench environment

typedef class pyr_ren_test_base;

// Fixed hash of a seed name (FNV-1a, 32 bits)
function automatic int unsigned pyr_ren_seed_hash(string name);
  int unsigned hash = 32'h811C_9DC5;
  for (int i = 0; i < name.len(); i++) begin
    hash = hash ^ int'(name[i]);
    hash = hash * 32'h0100_0193;
  end
  return hash;
endfunction

class pyr_ren_env;
  pyr_ren_cfg cfg;
  virtual pyr_ren_tb_if vif;

  pyr_ren_ref_model model;
  pyr_ren_front front;
  pyr_ren_exec exec;
  pyr_ren_rob rob;
  pyr_ren_flush flusher;
  pyr_ren_down down;

  // Run identity
  string test_name = "random";
  string build_name = "ren_default";
  string seed_name = "acacia";
  int unsigned seed;
  int run_cycles = 5000;

  int cycle;
  int errors;
  int error_limit = 20;
  event cycle_end;

  // Watchdog
  int hang_limit = 1500;
  int cycle_limit;
  int last_progress;

  // Reset sequencing
  int reset_left = 4;
  int reset_cycles;
  int after_reset;
  bit rst_now = 1;
  int resets;
  int last_reset_cycle = -1;

  // Drive random valid bits on every input while rst is high
  bit junk_in_reset;

  // Port values of this cycle
  pyr_ren_sample sample;
  pyr_ren_shown shown;
  bit down_ready[8];
  pyr_ren_group offered;
  pyr_ren_group shown_group;
  bit flush_now;
  int flush_thread;
  int flush_rob;
  int commit_thread;
  int commit_count;
  bit lane_valid[17];
  int lane_tag[17];

  // Testbench self-test: corrupt one sampled output after this cycle
  string inject = "";
  int inject_after = 1000;
  bit injected;

  // Samples by cycle, kept when a directed test asks for them
  bit keep_samples;
  pyr_ren_sample samples[int];

  bit trace;
  bit finished;

  // Test that presents inputs of its own
  pyr_ren_test_base test;

  function new(pyr_ren_cfg cfg, virtual pyr_ren_tb_if vif);
    this.cfg = cfg;
    this.vif = vif;
    model = new(cfg);
    front = new(cfg, model);
    exec = new(cfg, model);
    rob = new(cfg, model);
    flusher = new(cfg, model);
    down = new(cfg);
    shown = new();

    // Read the run identity
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("build=%s", build_name));
    void'($value$plusargs("seed=%s", seed_name));
    void'($value$plusargs("cycles=%d", run_cycles));
    trace = $test$plusargs("trace");
    model.trace = trace;
    void'($value$plusargs("inject=%s", inject));
    void'($value$plusargs("inject_after=%d", inject_after));
    seed = pyr_ren_seed_hash(seed_name);
    cycle_limit = 3 * run_cycles + 20000;
  endfunction

  function string run_label();
    return $sformatf("%s %s %s", test_name, build_name, seed_name);
  endfunction

  function void error(string text);
    errors++;
    $display("[env] cycle %0d: error: %s", cycle, text);
  endfunction

  function int error_count();
    return errors + model.errors + front.errors + exec.errors + rob.errors + flusher.errors;
  endfunction

  // Idle values on every input, random where the valid bit is low
  function void drive_idle();
    vif.ren_thread = 3'($urandom_range(cfg.threads - 1));
    vif.cmt_thread = 3'($urandom_range(cfg.threads - 1));
    vif.flush_valid = 0;
    vif.flush_thread = 3'($urandom());
    vif.flush_rob = 16'($urandom());
    for (int p = 0; p < 8; p++) begin
      vif.ren_valid[p]  = 0;
      vif.ren_opcode[p] = $urandom();
      vif.ren_class[p]  = 2'($urandom());
      vif.ren_ckpt[p]   = 1'($urandom());
      for (int s = 0; s < 2; s++) begin
        vif.ren_src_valid[p][s] = 1'($urandom());
        vif.ren_src_areg[p][s]  = 6'($urandom());
      end
      vif.ren_dest_valid[p] = 1'($urandom());
      vif.ren_dest_areg[p] = 6'($urandom());
      vif.cmt_valid[p] = 0;
      vif.cmt_rob[p] = 16'($urandom());
    end
    for (int lane = 0; lane < 17; lane++) begin
      vif.wr_valid[lane] = 0;
      vif.wr_tag[lane] = 9'($urandom());
      lane_valid[lane] = 0;
      lane_tag[lane] = 0;
    end
  endfunction

  // Random valid bits too, which the engine must ignore in reset
  function void drive_junk();
    vif.flush_valid = 1'($urandom());
    for (int p = 0; p < 8; p++) begin
      vif.ren_valid[p] = 1'($urandom());
      vif.cmt_valid[p] = 1'($urandom());
    end
    for (int lane = 0; lane < 17; lane++) vif.wr_valid[lane] = 1'($urandom());
  endfunction

  function void sample_outputs();
    sample = new();
    sample.cycle = cycle;
    sample.rst = rst_now;
    for (int t = 0; t < 8; t++) begin
      sample.ready[t] = (t < cfg.threads) ? vif.ren_ready[t] : 0;
      sample.down_ready[t] = down_ready[t];
      sample.perf_stall_free[t] = vif.perf_stall_free[t];
      sample.perf_stall_log[t] = vif.perf_stall_log[t];
      sample.perf_stall_recover[t] = vif.perf_stall_recover[t];
      sample.perf_stall_down[t] = vif.perf_stall_down[t];
      sample.perf_walk[t] = vif.perf_walk[t];
    end
    sample.perf_renamed   = int'(vif.perf_renamed);
    sample.perf_ckpt_miss = vif.perf_ckpt_miss;
    for (int p = 0; p < 8; p++) begin
      shown.valid[p] = (p < cfg.width) ? vif.disp_valid[p] : 0;
      shown.thread[p] = int'(vif.disp_thread[p]);
      shown.rob[p] = int'(vif.disp_rob[p]);
      shown.opcode[p] = int'(vif.disp_opcode[p]);
      shown.cls[p] = int'(vif.disp_class[p]);
      for (int s = 0; s < 2; s++) begin
        shown.src_valid[p][s] = vif.disp_src_valid[p][s];
        shown.src_tag[p][s]   = int'(vif.disp_src_tag[p][s]);
        shown.src_ready[p][s] = vif.disp_src_ready[p][s];
      end
      shown.dest_valid[p] = vif.disp_dest_valid[p];
      shown.dest_tag[p]   = int'(vif.disp_dest_tag[p]);
      sample.shown += shown.valid[p];
    end
    if (inject != "" && !injected && cycle > inject_after && !rst_now) corrupt();
    if (keep_samples) samples[cycle] = sample;
  endfunction

  // Make the engine look wrong once, to show that the checks catch it
  function void corrupt();
    int slot = -1;
    for (int p = 0; p < cfg.width; p++) if (shown.valid[p]) slot = p;
    case (inject)
      "src_ready": begin
        if (slot < 0 || !shown.src_valid[slot][0]) return;
        shown.src_ready[slot][0] = !shown.src_ready[slot][0];
      end
      "src_tag": begin
        if (slot < 0 || !shown.src_valid[slot][0]) return;
        shown.src_tag[slot][0] = (shown.src_tag[slot][0] + 1) % cfg.pregs;
      end
      "dest_tag": begin
        if (slot < 0 || !shown.dest_valid[slot] || model.cmap[0][0] == null) return;
        shown.dest_tag[slot] = model.cmap[0][0].dest_tag;
      end
      "rob": begin
        if (slot < 0) return;
        shown.rob[slot] = cfg.rob_add(shown.rob[slot], 1);
      end
      "hide_group": begin
        if (slot < 0) return;
        for (int p = 0; p < 8; p++) shown.valid[p] = 0;
        sample.shown = 0;
      end
      "ready_low": begin
        int t = $urandom_range(cfg.threads - 1);
        if (!sample.ready[t] || model.flush_cycle[t] < 0 || model.risen[t] ||
            cycle != model.bound_cycle[t])
          return;
        sample.ready[t] = 0;
      end
      "perf_log": begin
        int t = $urandom_range(cfg.threads - 1);
        sample.perf_stall_log[t] = !sample.perf_stall_log[t];
      end
      default: return;
    endcase
    injected = 1;
    $display("[env] cycle %0d: self-test: %s corrupted", cycle, inject);
  endfunction

  // Reset gates s_ren_ready and m_disp_valid
  function void check_quiet();
    for (int t = 0; t < cfg.threads; t++) begin
      if (sample.ready[t]) error($sformatf("s_ren_ready[%0d] high while rst is high", t));
    end
    for (int p = 0; p < cfg.width; p++) begin
      if (!shown.valid[p]) continue;
      error($sformatf("m_disp_valid[%0d] high while rst is high, t%0d rob 0x%0h, m_disp_ready %0d",
                      p, shown.thread[p], shown.rob[p], down_ready[shown.thread[p]]));
      break;
    end
  endfunction

  function void drive_group(pyr_ren_group g);
    vif.ren_thread = 3'(g.thread);
    foreach (g.uops[p]) begin
      pyr_ren_uop u = g.uops[p];
      vif.ren_valid[p]  = 1;
      vif.ren_opcode[p] = u.opcode;
      vif.ren_class[p]  = 2'(u.cls);
      vif.ren_ckpt[p]   = u.ckpt;
      for (int s = 0; s < 2; s++) begin
        vif.ren_src_valid[p][s] = u.src_valid[s];
        if (u.src_valid[s]) vif.ren_src_areg[p][s] = 6'(u.src_areg[s]);
      end
      vif.ren_dest_valid[p] = u.dest_valid;
      if (u.dest_valid) vif.ren_dest_areg[p] = 6'(u.dest_areg);
    end
  endfunction

  // One clock cycle
  task step();
    bit progress;
    @(negedge vif.clk);
    cycle++;
    model.cycle = cycle;

    // Sequence reset
    if (reset_left > 0) begin
      rst_now = 1;
      reset_left--;
      reset_cycles++;
      after_reset = 0;
    end else begin
      if (rst_now) after_reset = 1;
      else if (after_reset > 0 && after_reset < 3) after_reset++;
      rst_now = 0;
      reset_cycles = 0;
    end
    vif.rst = rst_now;
    drive_idle();

    // Downstream first, since m_disp_valid depends on it
    down.choose(cycle, down_ready);
    for (int t = 0; t < 8; t++) vif.disp_ready[t] = down_ready[t];
    #0.2ns;
    sample_outputs();

    // Check the outputs against the state after the previous cycle
    model.check_perf(sample);
    model.check_ready(sample);
    offered = null;
    shown_group = null;
    flush_now = 0;
    commit_count = 0;
    if (rst_now) begin
      check_quiet();
      if (junk_in_reset) drive_junk();
    end else begin
      shown_group = model.show(shown, down_ready, cycle);
      if (shown_group != null) foreach (shown_group.uops[i]) exec.shown(shown_group.uops[i], cycle);

      // Commit, then flush, then written lanes, then rename
      commit_count = rob.choose(cycle, commit_thread);
      if (commit_count > 0) begin
        vif.cmt_thread = 3'(commit_thread);
        for (int p = 0; p < commit_count && p < cfg.width; p++) begin
          vif.cmt_valid[p] = 1;
          if (p < model.log[commit_thread].size())
            vif.cmt_rob[p] = 16'(model.log[commit_thread][p].rob);
        end
        model.commit(commit_thread, commit_count, cycle);
      end
      if (flusher.choose(cycle, flush_thread, flush_rob)) begin
        vif.flush_valid = 1;
        vif.flush_thread = 3'(flush_thread);
        vif.flush_rob = 16'(flush_rob);
        flush_now = model.flush(flush_thread, flush_rob, cycle);
      end
      exec.choose(cycle, lane_valid, lane_tag);
      for (int lane = 0; lane < cfg.wr_lanes; lane++) begin
        if (!lane_valid[lane]) continue;
        vif.wr_valid[lane] = 1;
        vif.wr_tag[lane]   = 9'(lane_tag[lane]);
        model.write(lane_tag[lane], cycle);
      end
      offered = front.choose(cycle, sample.ready);
      if (offered != null) begin
        drive_group(offered);
        if (flush_now && flush_thread == offered.thread) begin
          offered.dropped = 1;
          model.note_dropped_offer();
        end else if (sample.ready[offered.thread]) begin
          model.take(offered, cycle);
        end
        offered.done = 1;
      end
    end

    // Inputs the test adds, which the models never see
    if (test != null) test.add_inputs();
    if (trace) show_cycle();

    // Empty the models at the end of every reset cycle
    if (rst_now) begin
      if (reset_cycles == 1) $display("[env] cycle %0d: reset asserted", cycle);
      model.reset(cycle);
      front.reset(cycle);
      exec.reset(cycle);
      rob.reset(cycle);
      flusher.reset(cycle);
      last_reset_cycle = cycle;
    end

    // Watchdog
    progress = (offered != null && offered.taken) || shown_group != null || commit_count > 0 ||
        flush_now || rst_now;
    if (progress || (model.outstanding() == 0 && exec.idle() && !wants_rename()))
      last_progress = cycle;
    if (cycle - last_progress > hang_limit) begin
      show_outstanding();
      fail_now($sformatf(
               "nothing renamed, shown or committed for %0d cycles, %0d micro-ops outstanding",
               hang_limit,
               model.outstanding()
               ));
    end
    if (cycle > cycle_limit) fail_now($sformatf("cycle limit %0d reached", cycle_limit));
    if (error_count() >= error_limit) fail_now($sformatf("%0d errors", error_count()));

    ->cycle_end;
  endtask

  function bit wants_rename();
    return front.enabled || front.requests.size() > 0;
  endfunction

  // Event trace of one cycle
  function void show_cycle();
    string text = "";
    for (int t = 0; t < cfg.threads; t++) text = {text, sample.ready[t] ? "1" : "0"};
    $display("[trace] %0d rst %0d ready %s", cycle, rst_now, text);
    if (shown_group != null) $display("[trace] %0d show %s", cycle, shown_group.describe());
    if (commit_count > 0)
      $display("[trace] %0d commit t%0d %0d uops", cycle, commit_thread, commit_count);
    if (flush_now) $display("[trace] %0d flush t%0d rob 0x%0h", cycle, flush_thread, flush_rob);
    for (int lane = 0; lane < cfg.wr_lanes; lane++) begin
      if (lane_valid[lane])
        $display("[trace] %0d write lane %0d tag %0d", cycle, lane, lane_tag[lane]);
    end
    if (offered != null)
      $display(
          "[trace] %0d offer %s%s", cycle, offered.describe(), offered.taken ? "" : ", not taken"
      );
  endfunction

  // List the oldest micro-ops of each thread
  function void show_outstanding();
    $display("[env] waiting: %0d to execute, %0d writes, %0d groups, %0d commits, %0d flushes",
             exec.waiting.size(), exec.writes.size(), front.requests.size(), rob.requests.size(),
             flusher.requests.size());
    foreach (model.pending[i]) begin
      if (i == 4) break;
      $display("[env] inside: group %s", model.pending[i].describe());
    end
    for (int t = 0; t < cfg.threads; t++) begin
      foreach (model.log[t][i]) begin
        pyr_ren_uop u = model.log[t][i];
        if (i == 3) break;
        $display("[env] in flight: %s shown %0d executed %0d (due %0d)", u.describe(),
                 u.show_cycle, u.exec_cycle, u.exec_due);
      end
    end
  endfunction

  function void fail_now(string text);
    error(text);
    finish();
  endfunction

  function void start();
    drive_idle();
    vif.rst = 1;
    for (int t = 0; t < 8; t++) vif.disp_ready[t] = 1;
    fork
      forever step();
    join_none
  endfunction

  // Assert reset for a number of cycles, starting with the next one
  function void request_reset(int cycles);
    reset_left = cycles;
    resets++;
  endfunction

  task wait_cycles(int count);
    repeat (count) @(cycle_end);
  endtask

  task wait_reset_done();
    do @(cycle_end); while (rst_now || after_reset < 2);
  endtask

  // Wait until nothing is in flight and every walk has ended
  task wait_idle();
    do
      @(cycle_end);
    while (rst_now || after_reset < 2 || model.outstanding() > 0 || !exec.idle() ||
           front.requests.size() > 0 || rob.requests.size() > 0 || flusher.requests.size() > 0);
    while (cycle <= model.walk_busy_until + 2) @(cycle_end);
  endtask

  // Fill every log or the free list, so that a lost tag shows as a low ready bit
  task fill_check();
    int quiet = 0;
    int start = cycle;
    $display("[env] cycle %0d: filling the engine without commits", cycle);
    rob.enabled = 0;
    front.dest_only = 1;
    front.offer_percent = 100;
    front.full_percent = 100;
    front.enabled = 1;
    while (quiet < 20) begin
      bit any = 0;
      @(cycle_end);
      for (int t = 0; t < cfg.threads; t++) any |= sample.ready[t];
      quiet = any ? 0 : quiet + 1;
      if (cycle - start > 4 * cfg.pregs + 200) begin
        error("the engine still takes groups after the free list and logs should be full");
        break;
      end
    end
    $display("[env] cycle %0d: full with %0d micro-ops in flight, %0d free tags at most", cycle,
             model.outstanding(), model.possible_free(cycle));
    front.enabled = 0;
    front.dest_only = 0;
    rob.enabled = 1;
  endtask

  // Stop traffic, let everything commit, fill and drain again, then check
  task drain();
    front.enabled = 0;
    flusher.enabled = 0;
    down.mode = down.ALWAYS;
    rob.enabled = 1;
    rob.commit_percent = 100;
    exec.enabled = 1;
    exec.long_percent = 0;
    $display("[env] cycle %0d: draining %0d micro-ops", cycle, model.outstanding());
    wait_idle();
    fill_check();
    wait_idle();
    model.final_check();
    $display("[env] cycle %0d: drained", cycle);
  endtask

  function void finish();
    if (finished) return;
    finished = 1;
    model.report();
    $display("[env] %0d cycles, %0d groups offered, %0d lanes written, %0d resets", cycle,
             front.offered, exec.written, resets);
    $display(
        "[env] flush kinds: %0d at checkpoints, %0d at other branches, %0d before checkpoints, %0d at others, %0d at the last commit",
        flusher.kinds[0], flusher.kinds[1], flusher.kinds[2], flusher.kinds[3], flusher.kinds[4]);
    if (error_count() == 0) begin
      $display("PASS %s", run_label());
      $finish;
      return;
    end
    $display("FAIL %s (%0d errors)", run_label(), error_count());
    $fatal(1, "test failed");
  endfunction

  task run_test(pyr_ren_test_base test);
    void'($urandom(seed));
    $display("[env] test %s, build %s, seed %s (%0d)", test_name, build_name, seed_name, seed);
    $display("[env] %s", cfg.describe());
    if (test == null) begin
      error($sformatf("no test named %s", test_name));
      finish();
      return;
    end
    this.test = test;
    start();
    wait_reset_done();
    $display("[env] cycle %0d: reset done", cycle);
    test.run();
    drain();
    finish();
  endtask
endclass

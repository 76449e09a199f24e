// Top-level testbench environment

typedef class pyr_test_base;

typedef struct {
  int selected;
  int kill_read;
  int kill_write;
  int kill_group;
  int kill_miss;
  int guard;
  int completed;
} pyr_perf_sample;

class pyr_perf_counts;
  longint cycles;
  longint selected;
  longint kill_read;
  longint kill_write;
  longint kill_group;
  longint kill_miss;
  longint guard;
  longint completed;

  function void add(pyr_perf_sample sample);
    cycles++;
    selected += longint'(sample.selected);
    kill_read += longint'(sample.kill_read);
    kill_write += longint'(sample.kill_write);
    kill_group += longint'(sample.kill_group);
    kill_miss += longint'(sample.kill_miss);
    guard += longint'(sample.guard);
    completed += longint'(sample.completed);
  endfunction

  function real per_cycle();
    return (cycles > 0) ? real'(completed) / real'(cycles) : 0.0;
  endfunction

  // Share of selected micro-ops, in percent
  function real share(longint count);
    return (selected > 0) ? 100.0 * real'(count) / real'(selected) : 0.0;
  endfunction

  function real bank_share();
    return share(kill_read + kill_write + kill_group);
  endfunction

  function void print(string label);
    real read = share(kill_read);
    real write = share(kill_write);
    real group = share(kill_group);
    real miss = share(kill_miss);
    $display("[perf] %s: %0d cycles, %0d completed (%0.3f per cycle), %0d selected", label, cycles,
             completed, per_cycle(), selected);
    $display("[perf] %s: kills read %0d (%0.2f%%), write %0d (%0.2f%%), group %0d (%0.2f%%)",
             label, kill_read, read, kill_write, write, kill_group, group);
    $display("[perf] %s: kills miss %0d (%0.2f%%), guard cycles %0d", label, kill_miss, miss,
             guard);
    $display("[perf] %s: bank-conflict kills %0.2f%% of selected", label, bank_share());
  endfunction
endclass

// Micro-ops dispatched together, in slot order
class pyr_dispatch_group;
  pyr_uop uops[$];
  int at_cycle = -1;
  int dispatch_cycle = -1;
  bit done;
endclass

class pyr_flush_request;
  int thread;
  int rob;
  int at_cycle = -1;
  bit done;
endclass

// Fixed hash of a seed name (FNV-1a, 32 bits)
function automatic int unsigned pyr_seed_hash(string name);
  int unsigned hash = 32'h811C_9DC5;
  for (int i = 0; i < name.len(); i++) begin
    hash = hash ^ int'(name[i]);
    hash = hash * 32'h0100_0193;
  end
  return hash;
endfunction

class pyr_tb_env;
  pyr_tb_cfg cfg;
  virtual pyr_tb_if vif;

  pyr_rename rename;
  pyr_traffic traffic;
  pyr_exec_unit exec;
  pyr_load_unit loads;
  pyr_ref_model ref_model;

  // Run identity
  string test_name = "random";
  string build_name = "default";
  string seed_name = "amber";
  int unsigned seed;
  int run_cycles = 20000;

  int cycle;
  int errors;
  int error_limit = 20;
  event cycle_end;

  // Flush generator
  bit flush_enabled;
  int flush_per_mille = 20;
  int flush_fill_percent = 30;
  int flush_thread_mask = -1;
  int flushes;

  // Watchdog
  int hang_limit = 2000;
  int cycle_limit;
  int last_progress;

  // Reset sequencing
  int reset_left = 4;
  int reset_cycles;
  int after_reset;
  bit rst_now = 1;
  bit rst_before = 1;
  bit powered;
  int resets;

  // Cycles after reset of the first dispatch since it (2 is the earliest)
  int first_dispatch_offset = -1;

  // Directed requests
  pyr_dispatch_group groups[$];
  pyr_flush_request flush_requests[$];

  // Port samples of the current cycle
  bit ready[8];
  bit fill_ready;
  bit issue_valid[8];
  int issue_thread[8];
  int issue_rob[8];
  int issue_opcode[8];
  int issue_class[8];
  bit issue_dest_valid[8];
  int issue_dest_tag[8];
  bit [63:0] issue_operand[8][2];
  bit cmpl_valid[17];
  int cmpl_thread[17];
  int cmpl_rob[17];
  pyr_perf_sample perf_now;

  // Register file writes of the previous cycle and the monitor's clock count
  pyr_write_seen writes[$];
  int write_edges;

  // Performance totals
  pyr_perf_counts total;
  pyr_perf_counts window;
  bit window_open;
  pyr_perf_sample perf_log[int];

  bit finished;

  // Print every event when +trace is given
  bit trace;

  function new(pyr_tb_cfg cfg, virtual pyr_tb_if vif);
    this.cfg = cfg;
    this.vif = vif;
    rename = new(cfg);
    traffic = new(cfg, rename);
    exec = new(cfg);
    loads = new(cfg, exec);
    ref_model = new(cfg);
    total = new();
    window = new();

    // Read the run identity
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("build=%s", build_name));
    void'($value$plusargs("seed=%s", seed_name));
    void'($value$plusargs("cycles=%d", run_cycles));
    trace = $test$plusargs("trace");
    seed = pyr_seed_hash(seed_name);
    cycle_limit = 4 * run_cycles + 20000;
  endfunction

  function string run_label();
    return $sformatf("%s %s %s", test_name, build_name, seed_name);
  endfunction

  function void error(string text);
    errors++;
    $display("[env] cycle %0d: error: %s", cycle, text);
  endfunction

  function int error_count();
    return errors + ref_model.errors + exec.collisions;
  endfunction

  // Idle values on every input, random where the valid bit is low
  function void drive_idle();
    for (int p = 0; p < 8; p++) begin
      vif.disp_valid[p] = 0;
      vif.disp_thread[p] = 3'($urandom());
      vif.disp_rob[p] = 16'($urandom());
      vif.disp_opcode[p] = $urandom();
      vif.disp_class[p] = 2'($urandom());
      for (int s = 0; s < 2; s++) begin
        vif.disp_src_valid[p][s] = 1'($urandom());
        vif.disp_src_tag[p][s]   = 9'($urandom());
        vif.disp_src_ready[p][s] = 1'($urandom());
      end
      vif.disp_dest_valid[p] = 1'($urandom());
      vif.disp_dest_tag[p] = 9'($urandom());
      vif.result_valid[p] = 0;
      vif.result_data[p] = {$urandom(), $urandom()};
      vif.ldres_valid[p] = 0;
      vif.ldres_hit[p] = 1'($urandom());
    end
    vif.fill_valid = 0;
    vif.fill_thread = 3'($urandom());
    vif.fill_rob = 16'($urandom());
    vif.fill_tag = 9'($urandom());
    vif.fill_dest_valid = 1'($urandom());
    vif.fill_data = {$urandom(), $urandom()};
    vif.flush_valid = 0;
    vif.flush_thread = 3'($urandom());
    vif.flush_rob = 16'($urandom());
  endfunction

  // Sample the registered outputs
  function void sample_outputs();
    for (int t = 0; t < 8; t++) ready[t] = vif.disp_ready[t];
    fill_ready = vif.fill_ready;
    for (int p = 0; p < 8; p++) begin
      issue_valid[p] = vif.issue_valid[p];
      issue_thread[p] = int'(vif.issue_thread[p]);
      issue_rob[p] = int'(vif.issue_rob[p]);
      issue_opcode[p] = int'(vif.issue_opcode[p]);
      issue_class[p] = int'(vif.issue_class[p]);
      issue_dest_valid[p] = vif.issue_dest_valid[p];
      issue_dest_tag[p] = int'(vif.issue_dest_tag[p]);
    end
    for (int lane = 0; lane < 17; lane++) begin
      cmpl_valid[lane] = vif.cmpl_valid[lane];
      cmpl_thread[lane] = int'(vif.cmpl_thread[lane]);
      cmpl_rob[lane] = int'(vif.cmpl_rob[lane]);
    end
    perf_now.selected = int'(vif.perf_selected);
    perf_now.kill_read = int'(vif.perf_kill_read);
    perf_now.kill_write = int'(vif.perf_kill_write);
    perf_now.kill_group = int'(vif.perf_kill_group);
    perf_now.kill_miss = int'(vif.perf_kill_miss);
    perf_now.guard = int'(vif.perf_guard);
    perf_now.completed = 0;
  endfunction

  // Outputs must stay quiet while the block is held in reset
  function void check_quiet(string when);
    bit busy = fill_ready;
    for (int t = 0; t < cfg.threads; t++) busy |= ready[t];
    for (int p = 0; p < cfg.issue_width; p++) busy |= issue_valid[p];
    for (int lane = 0; lane <= 2 * cfg.issue_width; lane++) busy |= cmpl_valid[lane];
    busy |= (perf_now.selected | perf_now.kill_read | perf_now.kill_write | perf_now.kill_group |
             perf_now.kill_miss | perf_now.guard) != 0;
    if (busy) error($sformatf("%s: an output is active (ready, issue, completion or event)", when));
  endfunction

  // Completions seen this cycle, then in-order commit
  function void take_completions();
    for (int lane = 0; lane <= 2 * cfg.issue_width; lane++) begin
      pyr_uop u;
      if (!cmpl_valid[lane]) continue;
      perf_now.completed++;
      last_progress = cycle;
      u = rename.find(cmpl_thread[lane], cmpl_rob[lane]);
      if (u == null || u.completed) continue;
      rename.complete(u, cycle);
      u.complete_lane = lane;
    end
    for (int t = 0; t < cfg.threads; t++) void'(rename.commit(t));
  endfunction

  // Results and load resolutions due this cycle
  function void drive_results(ref pyr_load_op resolved[8]);
    for (int p = 0; p < cfg.issue_width; p++) begin
      bit [63:0] data;
      if (exec.result(cycle, p, data)) begin
        vif.result_valid[p] = 1;
        vif.result_data[p]  = data;
      end
    end
    for (int n = 0; n < cfg.load_ports; n++) begin
      resolved[n] = loads.resolution(cycle, n);
      if (resolved[n] != null) begin
        vif.ldres_valid[n] = 1;
        vif.ldres_hit[n]   = resolved[n].hit;
      end
    end
  endfunction

  function pyr_load_op drive_fill();
    pyr_load_op fill = loads.next_fill(cycle);
    if (fill == null) return null;
    vif.fill_valid = 1;
    vif.fill_thread = 3'(fill.thread);
    vif.fill_rob = 16'(fill.rob);
    vif.fill_tag = 9'(fill.tag);
    vif.fill_dest_valid = fill.dest_valid;
    vif.fill_data = fill.data;
    return fill;
  endfunction

  // Writes the monitor saw in the previous cycle, named by this cycle's completions
  function void collect_writes();
    if (pyr_write_log::clock_edges != write_edges + 1) begin
      fail_now($sformatf(
               "the write monitor counted %0d clock edges in one cycle, expected 1",
               pyr_write_log::clock_edges - write_edges
               ));
    end
    write_edges = pyr_write_log::clock_edges;
    writes = pyr_write_log::writes;
    pyr_write_log::writes.delete();
    foreach (writes[i]) begin
      int lane = writes[i].lane;
      writes[i].named = cmpl_valid[lane];
      writes[i].thread = cmpl_thread[lane];
      writes[i].rob = cmpl_rob[lane];
    end
  endfunction

  // Flush of this cycle: a directed request, else a random one
  function pyr_flush_request choose_flush();
    pyr_flush_request request;
    int thread;
    int rob = -1;
    bit aim;

    foreach (flush_requests[i]) begin
      if (flush_requests[i].at_cycle < 0 || flush_requests[i].at_cycle == cycle) begin
        request = flush_requests[i];
        flush_requests.delete(i);
        return request;
      end
      if (flush_requests[i].at_cycle < cycle) begin
        error($sformatf("flush request for cycle %0d was missed", flush_requests[i].at_cycle));
        flush_requests.delete(i);
        return null;
      end
    end

    if (!flush_enabled || $urandom_range(999) >= flush_per_mille) return null;

    // Aim some flushes at the load whose fill is on offer
    aim = $urandom_range(99) < flush_fill_percent;
    if (aim && loads.offered != null && loads.offered.uop != null && !loads.offered.uop.removed &&
        flush_thread_mask[loads.offered.thread]) begin
      thread = loads.offered.thread;
      foreach (rename.rob_list[thread][i]) begin
        if (rename.rob_list[thread][i] == loads.offered.uop) begin
          rob = rename.flush_target(thread, i);
          break;
        end
      end
    end

    if (rob < 0) begin
      thread = $urandom_range(cfg.threads - 1);
      if (!flush_thread_mask[thread]) return null;
      rob = rename.flush_target(thread);
      if (rob < 0) return null;
    end

    request = new();
    request.thread = thread;
    request.rob = rob;
    return request;
  endfunction

  // Fill the dispatch slots of this cycle
  function void choose_dispatch(ref pyr_uop slots[$], output pyr_dispatch_group group);
    int eligible[$];
    int wanted;
    group = null;

    // A directed group goes alone, at its cycle or when its threads are ready
    if (groups.size() > 0) begin
      bit all_ready = 1;
      pyr_dispatch_group next = groups[0];
      foreach (next.uops[i]) all_ready &= ready[next.uops[i].thread];
      if (next.at_cycle >= 0 && next.at_cycle < cycle) begin
        error($sformatf("dispatch group for cycle %0d was missed", next.at_cycle));
        void'(groups.pop_front());
        next.done = 1;
      end else if (next.at_cycle == cycle && !all_ready) begin
        error($sformatf("dispatch group for cycle %0d: a thread is not ready", cycle));
        void'(groups.pop_front());
        next.done = 1;
      end else if ((next.at_cycle < 0 || next.at_cycle == cycle) && all_ready) begin
        foreach (next.uops[i]) slots.push_back(next.uops[i]);
        group = groups.pop_front();
      end
      return;
    end

    // Prologue writes first, one thread per slot at random
    while (slots.size() < cfg.issue_width) begin
      eligible.delete();
      for (int t = 0; t < cfg.threads; t++) begin
        if (ready[t] && rename.prologue_pending(t) && rename.can_allocate(t, 1))
          eligible.push_back(t);
      end
      if (eligible.size() == 0) break;
      slots.push_back(rename.prologue_uop(eligible[$urandom_range(eligible.size()-1)]));
    end

    // Random traffic in the slots left
    wanted = traffic.group_size();
    eligible.delete();
    for (int t = 0; t < cfg.threads; t++) begin
      if (ready[t] && traffic.uses_thread(t) && !rename.prologue_pending(t)) eligible.push_back(t);
    end
    while (slots.size() < wanted && eligible.size() > 0) begin
      int pick = $urandom_range(eligible.size() - 1);
      pyr_uop u = traffic.next_uop(eligible[pick]);
      if (u == null) eligible.delete(pick);
      else slots.push_back(u);
    end

    // Set some ready bits the block must ignore
    foreach (slots[i]) begin
      for (int s = 0; s < 2; s++) begin
        if (!slots[i].src_valid[s] || slots[i].prologue) continue;
        for (int j = 0; j < i; j++) begin
          bit raise = $urandom_range(99) < traffic.same_group_ready_percent;
          if (raise && slots[j].dest_valid && slots[j].dest_tag == slots[i].src_tag[s])
            slots[i].src_ready[s] = 1;
        end
      end
    end
  endfunction

  function void drive_slots(pyr_uop slots[$]);
    foreach (slots[p]) begin
      pyr_uop u = slots[p];
      vif.disp_valid[p] = 1;
      vif.disp_thread[p] = 3'(u.thread);
      vif.disp_rob[p] = 16'(u.rob);
      vif.disp_opcode[p] = u.opcode;
      vif.disp_class[p] = 2'(u.cls);
      for (int s = 0; s < 2; s++) begin
        vif.disp_src_valid[p][s] = u.src_valid[s];
        vif.disp_src_tag[p][s]   = u.src_valid[s] ? 9'(u.src_tag[s]) : 9'($urandom());
        vif.disp_src_ready[p][s] = u.src_valid[s] ? u.src_ready[s] : 1'($urandom());
      end
      vif.disp_dest_valid[p] = u.dest_valid;
      vif.disp_dest_tag[p]   = u.dest_valid ? 9'(u.dest_tag) : 9'($urandom());
    end
  endfunction

  // Issue-port micro-ops go to the execution and load models
  function void take_issues();
    for (int p = 0; p < cfg.issue_width; p++) begin
      pyr_uop u;
      bit [63:0] op[2];
      int cls;
      int tag;
      bit dest_valid;
      int unsigned serial;
      if (!issue_valid[p]) continue;
      ref_model.issue(p, issue_thread[p], issue_rob[p], issue_opcode[p], issue_class[p],
                      issue_dest_valid[p], issue_dest_tag[p], issue_operand[p][0],
                      issue_operand[p][1]);
      op = issue_operand[p];
      cls = issue_class[p];
      tag = issue_dest_tag[p];
      dest_valid = issue_dest_valid[p];
      serial = 0;
      u = rename.find(issue_thread[p], issue_rob[p]);
      if (u != null) begin
        u.issued = 1;
        u.issue_cycle = cycle;
        u.issue_port = p;
        cls = u.cls;
        tag = u.dest_tag;
        dest_valid = u.dest_valid;
        serial = u.id;

        // Zero the operand of a missing source, as the value functions expect
        for (int s = 0; s < 2; s++) if (!u.src_valid[s]) op[s] = '0;
      end
      if (cls == 2) begin
        loads.issue(cycle, p, u, issue_thread[p], issue_rob[p], tag, dest_valid, op[0], op[1]);
      end else begin
        exec.issue(cycle, p, cls, issue_opcode[p], issue_thread[p], issue_rob[p], serial, op[0],
                   op[1]);
      end
    end
  endfunction

  // One clock cycle
  task step();
    pyr_load_op resolved[8];
    pyr_load_op fill;
    pyr_flush_request flush;
    pyr_dispatch_group group;
    pyr_uop slots[$];
    pyr_uop removed[$];
    bit live_outputs;
    bit first_reset_cycle;

    @(negedge vif.clk);
    cycle++;
    ref_model.set_cycle(cycle);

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
    first_reset_cycle = rst_now && reset_cycles == 1 && powered;
    live_outputs = !rst_now || first_reset_cycle;

    sample_outputs();
    drive_idle();
    collect_writes();

    // Check the outputs around reset
    if (rst_now && reset_cycles >= 2) check_quiet("in reset");
    if (after_reset == 1) begin
      check_quiet("first cycle after reset");
    end else if (after_reset == 2) begin
      bit all_ready = fill_ready;
      for (int t = 0; t < cfg.threads; t++) all_ready &= ready[t];
      if (!all_ready) error("second cycle after reset: s_disp_ready or s_fill_ready not all high");
    end

    if (live_outputs) take_completions();

    // Drive the inputs of this cycle
    if (live_outputs) drive_results(resolved);
    if (after_reset == 1) begin
      for (int p = 0; p < cfg.issue_width; p++) vif.result_valid[p] = 1'($urandom());
      vif.fill_valid   = 1;
      vif.fill_thread  = 3'($urandom_range(cfg.threads - 1));
      vif.flush_valid  = 1;
      vif.flush_thread = 3'($urandom_range(cfg.threads - 1));
    end else if (!rst_now) begin
      fill  = drive_fill();
      flush = choose_flush();
      if (flush != null) begin
        vif.flush_valid = 1;
        vif.flush_thread = 3'(flush.thread);
        vif.flush_rob = 16'(flush.rob);
      end
      choose_dispatch(slots, group);
      drive_slots(slots);
    end

    // Let the issue-stage bypass settle, then read the operands
    #0.5ns;
    for (int p = 0; p < cfg.issue_width; p++) begin
      issue_operand[p][0] = vif.issue_operand[p][0];
      issue_operand[p][1] = vif.issue_operand[p][1];
    end

    // Both ready outputs are gated by rst, from the first reset cycle on
    if (rst_now) begin
      bit any_ready = vif.fill_ready;
      for (int t = 0; t < cfg.threads; t++) any_ready |= vif.disp_ready[t];
      if (any_ready) error("s_disp_ready or s_fill_ready high while rst is high");
    end

    // Writes of the previous cycle, completion, issue, load resolution, fill, flush, dispatch
    if (trace) show_cycle(slots, resolved, fill, flush);

    // Skip the writes of a reset cycle, whose micro-ops the model has forgotten
    if (!rst_before) begin
      foreach (writes[i]) ref_model.write(cycle - 1, writes[i]);
    end
    if (live_outputs) begin
      for (int lane = 0; lane <= 2 * cfg.issue_width; lane++) begin
        if (cmpl_valid[lane]) ref_model.completion(lane, cmpl_thread[lane], cmpl_rob[lane]);
      end
      take_issues();
      for (int n = 0; n < cfg.load_ports; n++) begin
        if (resolved[n] != null && resolved[n].uop != null && !resolved[n].uop.removed)
          ref_model.load_resolution(resolved[n].thread, resolved[n].rob, resolved[n].hit);
      end
    end
    if (after_reset == 1 && fill_ready) error("fill taken in the first cycle after reset");
    if (fill != null && fill_ready) begin
      ref_model.fill(fill.thread, fill.rob, fill.tag, fill.data);
      loads.fill_taken();
    end
    if (flush != null) begin
      ref_model.flush(flush.thread, flush.rob);
      flush.done = 1;
      flushes++;
    end
    foreach (slots[i]) begin
      slots[i].dispatch_cycle = cycle;
      ref_model.dispatch(slots[i]);
    end
    if (slots.size() > 0 && first_dispatch_offset < 0) first_dispatch_offset = after_reset;
    if (group != null) begin
      group.dispatch_cycle = cycle;
      group.done = 1;
    end

    // Recover rename state after the flush
    if (flush != null) begin
      rename.recover(flush.thread, flush.rob, removed);
      loads.drop_removed();
    end

    // Reset every model at the end of the first reset cycle
    if (first_reset_cycle) begin
      $display("[env] cycle %0d: reset asserted for %0d cycles", cycle, reset_left + 1);
      first_dispatch_offset = -1;
      rename.reset();
      exec.reset();
      loads.reset();
      ref_model.reset();
      foreach (groups[i]) groups[i].done = 1;
      foreach (flush_requests[i]) flush_requests[i].done = 1;
      groups.delete();
      flush_requests.delete();
    end
    if (rst_now) powered = 1;
    rst_before = rst_now;

    // Count events
    if (!rst_now && after_reset != 1) begin
      total.add(perf_now);
      if (window_open) window.add(perf_now);
      perf_log[cycle] = perf_now;
    end

    // Watchdog
    if (rename.outstanding() == 0 || rst_now) last_progress = cycle;
    if (cycle - last_progress > hang_limit) begin
      show_outstanding();
      fail_now($sformatf(
               "no completion for %0d cycles with %0d micro-ops outstanding",
               hang_limit,
               rename.outstanding()
               ));
    end
    if (cycle > cycle_limit) fail_now($sformatf("cycle limit %0d reached", cycle_limit));
    if (error_count() >= error_limit) fail_now($sformatf("%0d errors", error_count()));

    ->cycle_end;
  endtask

  // Event trace of one cycle
  function void show_cycle(pyr_uop slots[$], pyr_load_op resolved[8], pyr_load_op fill,
                           pyr_flush_request flush);
    foreach (writes[i]) begin
      $display("[trace] %0d write of cycle %0d on %s%s", cycle, cycle - 1, writes[i].describe(),
               rst_before ? ", in reset" : "");
    end
    for (int lane = 0; lane <= 2 * cfg.issue_width; lane++) begin
      if (cmpl_valid[lane])
        $display(
            "[trace] %0d complete lane %0d t%0d rob 0x%0h",
            cycle,
            lane,
            cmpl_thread[lane],
            cmpl_rob[lane]
        );
    end
    for (int p = 0; p < cfg.issue_width; p++) begin
      if (issue_valid[p])
        $display(
            "[trace] %0d issue port %0d t%0d rob 0x%0h cls %0d dest %0d/%0d",
            cycle,
            p,
            issue_thread[p],
            issue_rob[p],
            issue_class[p],
            issue_dest_valid[p],
            issue_dest_tag[p]
        );
    end
    for (int n = 0; n < cfg.load_ports; n++) begin
      if (resolved[n] != null)
        $display(
            "[trace] %0d resolve load %0d t%0d rob 0x%0h hit %0d",
            cycle,
            n,
            resolved[n].thread,
            resolved[n].rob,
            resolved[n].hit
        );
    end
    if (fill != null)
      $display(
          "[trace] %0d fill t%0d rob 0x%0h tag %0d ready %0d",
          cycle,
          fill.thread,
          fill.rob,
          fill.tag,
          fill_ready
      );
    if (flush != null) $display("[trace] %0d flush t%0d rob 0x%0h", cycle, flush.thread, flush.rob);
    foreach (slots[i]) $display("[trace] %0d dispatch slot %0d %s", cycle, i, slots[i].describe());
  endfunction

  // List the oldest incomplete micro-ops of each thread
  function void show_outstanding();
    for (int t = 0; t < cfg.threads; t++) begin
      int shown = 0;
      foreach (rename.rob_list[t][i]) begin
        pyr_uop u = rename.rob_list[t][i];
        if (u.completed) continue;
        $display("[env] outstanding: %s dispatched %0d issued %0d on port %0d, load hit %0d",
                 u.describe(), u.dispatch_cycle, u.issue_cycle, u.issue_port, u.load_hit);
        for (int s = 0; s < 2; s++) begin
          pyr_uop source;
          if (!u.src_valid[s]) continue;
          source = rename.producer[u.src_tag[s]];
          if (source == null)
            $display("[env]   source %0d: tag %0d holds a value", s, u.src_tag[s]);
          else
            $display(
                "[env]   source %0d: ready bit %0d, producer %s %s",
                s,
                u.src_ready[s],
                source.describe(),
                source.completed ? "completed" : "not completed"
            );
        end
        if (++shown == 4) break;
      end
    end
    if (loads.offered != null)
      $display(
          "[env] outstanding: fill on offer for t%0d rob 0x%0h",
          loads.offered.thread,
          loads.offered.rob
      );
    $display("[env] outstanding: %0d fills waiting, %0d resolutions due", loads.fills.size(),
             loads.resolutions.size());
  endfunction

  // Stop at once with a failure
  function void fail_now(string text);
    error(text);
    finish();
  endfunction

  function void start();
    drive_idle();
    vif.rst = 1;
    ref_model.reset();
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

  // Wait until every micro-op has completed and committed
  task wait_idle();
    do
      @(cycle_end);
    while (rst_now || after_reset < 2 || rename.in_rob() > 0 || groups.size() > 0 ||
           prologue_left());
  endtask

  function bit prologue_left();
    for (int t = 0; t < cfg.threads; t++) if (rename.prologue_pending(t)) return 1;
    return 0;
  endfunction

  // Stop traffic and flushes, let everything complete, then run the final check
  task drain();
    traffic.enabled = 0;
    flush_enabled = 0;
    window_open = 0;
    $display("[env] cycle %0d: draining %0d micro-ops", cycle, rename.in_rob());
    wait_idle();
    wait_cycles(3 * cfg.lat_max() + 10);
    ref_model.final_check();
    $display("[env] cycle %0d: drained", cycle);
  endtask

  function void open_window();
    window = new();
    window_open = 1;
  endfunction

  function void close_window();
    window_open = 0;
  endfunction

  function void finish();
    if (finished) return;
    finished = 1;
    ref_model.report();
    total.print("whole run");
    $display("[env] %0d cycles, %0d dispatched, %0d loads (%0d missed), %0d flushes, %0d resets",
             cycle, rename.next_id, loads.loads, loads.misses, flushes, resets);
    if (error_count() == 0) begin
      $display("PASS %s", run_label());
      $finish;
      return;
    end
    $display("FAIL %s (%0d errors)", run_label(), error_count());
    $fatal(1, "test failed");
  endfunction

  task run_test(pyr_test_base test);
    void'($urandom(seed));
    $display("[env] test %s, build %s, seed %s (%0d)", test_name, build_name, seed_name, seed);
    $display("[env] %s", cfg.describe());
    if (test == null) begin
      error($sformatf("no test named %s", test_name));
      finish();
      return;
    end
    start();
    wait_idle();
    $display("[env] cycle %0d: reset and prologue done", cycle);
    test.run();
    drain();
    finish();
  endtask
endclass

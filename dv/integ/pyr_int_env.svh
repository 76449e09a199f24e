// Integration testbench environment

class pyr_int_flush;
  int thread;
  int rob;
  int at_cycle;
  bit full;
  pyr_int_uop branch;
endclass

class pyr_int_env;
  pyr_int_cfg cfg;
  virtual pyr_int_if vif;

  pyr_int_program front;
  pyr_int_rob rob;
  pyr_int_tags tags;
  pyr_exec_unit exec;
  pyr_load_unit loads;
  pyr_ref_model ref_model;

  // Run identity
  string test_name = "integration";
  string build_name = "int_default";
  string seed_name = "larkspur";
  int unsigned seed;
  int run_cycles = 20000;

  int cycle;
  int errors;
  int error_limit = 20;
  event cycle_end;
  bit trace;
  bit finished;

  // Front end
  bit traffic;
  int offer_percent = 85;
  int full_group_percent = 40;
  int fill_bias_percent = 75;

  // ROB and flush model
  int commit_percent = 85;
  int full_commit_percent = 70;
  int mispredict_delay_max = 3;
  int fill_start_per_mille = 3;
  int fill_hold_max = 24;
  int fill_thread = -1;
  int fill_next;
  int fill_hold;
  pyr_int_flush mispredicts[$];
  int last_flush[];

  // Coverage goals, checked at the end of the run
  int wrap_goal = 3;
  int full_goal = 1;

  // Groups taken and not yet shown or dropped, oldest first
  pyr_int_group pending[$];
  int next_group;

  // Reset sequencing
  int reset_left = 4;
  int after_reset;
  int reset_last = -1;
  bit rst_now = 1;
  bit rst_before = 1;
  bit powered;
  int resets;

  // Mid-traffic resets and the flush of the first cycle after each
  int traffic_resets;
  bit junk_in_reset;
  int reset_flush_thread = -1;
  int reset_flush_cycle = -1;

  // Watchdog
  int hang_limit = 2000;
  int cycle_limit;
  int last_take;
  int last_show;
  int last_complete;
  int last_commit;
  int outstanding;

  // Port samples of the current cycle
  bit ren_ready[8];
  bit disp_valid[8];
  int disp_thread[8];
  int disp_rob[8];
  int disp_opcode[8];
  int disp_class[8];
  bit disp_src_valid[8][2];
  int disp_src_tag[8][2];
  bit disp_src_ready[8][2];
  bit disp_dest_valid[8];
  int disp_dest_tag[8];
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
  bit fill_ready;

  // Register file writes of the previous cycle and the monitor's clock count
  pyr_write_seen writes[$];
  int write_edges;

  // Activity counts
  longint groups_taken;
  longint uops_taken;
  longint groups_shown;
  longint groups_dropped;
  longint groups_dropped_inside;
  longint ckpt_groups;
  longint operands_checked;
  longint ready_bits_checked;
  longint ready_bits_high;
  longint lane_writes;
  longint completions;
  int branch_flushes;
  int full_flushes;
  int repeat_flushes;
  int full_windows[];

  function new(pyr_int_cfg cfg, virtual pyr_int_if vif);
    this.cfg = cfg;
    this.vif = vif;
    front = new(cfg);
    rob = new(cfg);
    tags = new(cfg);
    exec = new(cfg);
    loads = new(cfg, exec);
    ref_model = new(cfg);
    full_windows = new[cfg.threads];
    last_flush = new[cfg.threads];
    foreach (last_flush[t]) last_flush[t] = -100;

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
    $display("[int] cycle %0d: error: %s", cycle, text);
  endfunction

  function int error_count();
    return errors + ref_model.errors + exec.collisions;
  endfunction

  // Idle values on every input, random where the valid bit is low
  function void drive_idle();
    vif.ren_thread = 3'($urandom());
    vif.cmt_thread = 3'($urandom());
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

  // Sample the registered outputs and the dispatch port
  function void sample_outputs();
    for (int t = 0; t < 8; t++) ren_ready[t] = vif.ren_ready[t];
    fill_ready = vif.fill_ready;
    for (int p = 0; p < 8; p++) begin
      disp_valid[p] = vif.disp_valid[p];
      disp_thread[p] = int'(vif.disp_thread[p]);
      disp_rob[p] = int'(vif.disp_rob[p]);
      disp_opcode[p] = int'(vif.disp_opcode[p]);
      disp_class[p] = int'(vif.disp_class[p]);
      for (int s = 0; s < 2; s++) begin
        disp_src_valid[p][s] = vif.disp_src_valid[p][s];
        disp_src_tag[p][s]   = int'(vif.disp_src_tag[p][s]);
        disp_src_ready[p][s] = vif.disp_src_ready[p][s];
      end
      disp_dest_valid[p] = vif.disp_dest_valid[p];
      disp_dest_tag[p] = int'(vif.disp_dest_tag[p]);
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
  endfunction

  // Check the engine's outputs around reset
  function void check_reset_outputs();
    bit any_ready = 0;
    bit all_ready = 1;
    bit any_shown = 0;
    for (int t = 0; t < cfg.threads; t++) begin
      any_ready |= ren_ready[t];
      if (t != reset_flush_thread) all_ready &= ren_ready[t];
    end
    for (int p = 0; p < cfg.issue_width; p++) any_shown |= disp_valid[p];
    if (rst_now && any_ready) error("s_ren_ready is high while rst is high");
    if (rst_now && any_shown) error("m_disp_valid is high while rst is high");
    if (after_reset == 1 && any_ready) error("s_ren_ready is high in the first cycle after reset");
    if (after_reset == 2 && !all_ready)
      error("s_ren_ready is not high for every thread in the second cycle after reset");

    // The thread flushed in the first cycle after reset has nothing to redo
    if (reset_flush_thread < 0 || rst_now) return;
    if (cycle == reset_flush_cycle + 1 && ren_ready[reset_flush_thread])
      error($sformatf("s_ren_ready[%0d] is high in the cycle after its flush at cycle %0d",
                      reset_flush_thread, reset_flush_cycle));
    if (cycle == reset_flush_cycle + 3) begin
      if (!ren_ready[reset_flush_thread])
        error($sformatf("s_ren_ready[%0d] is still low at F + 3 after its flush at cycle %0d",
                        reset_flush_thread, reset_flush_cycle));
      reset_flush_thread = -1;
    end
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

  // Completions reported this cycle
  function void take_completions();
    for (int lane = 0; lane <= 2 * cfg.issue_width; lane++) begin
      pyr_int_uop u;
      if (!cmpl_valid[lane]) continue;
      last_complete = cycle;
      u = rob.find(cmpl_thread[lane], cmpl_rob[lane]);
      if (u == null) begin
        error($sformatf(
              "completion lane %0d names thread %0d rob 0x%0h, which is not in flight",
              lane,
              cmpl_thread[lane],
              cmpl_rob[lane]
              ));
      end else if (u.completed) begin
        error($sformatf(
              "%s completes again on lane %0d, first at cycle %0d", u.name(), lane, u.complete_cycle
              ));
      end else begin
        if (!u.issued)
          error($sformatf("%s completes on lane %0d before it issued", u.name(), lane));
        u.completed = 1;
        u.complete_cycle = cycle;
        u.complete_lane = lane;
        outstanding--;
        completions++;
      end
    end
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

  // Choose the flush of this cycle, a full window before a mispredict
  function pyr_int_flush choose_flush();
    pyr_int_flush flush;
    if (fill_thread >= 0 && rob.in_flight(fill_thread) == cfg.in_flight_limit()) begin
      if (fill_hold > 0) begin
        fill_hold--;
      end else begin
        flush = new();
        flush.thread = fill_thread;
        flush.rob = rob.last_committed[fill_thread];
        flush.full = 1;
        return flush;
      end
    end
    for (int i = 0; i < mispredicts.size(); i++) begin
      if (mispredicts[i].branch.removed) begin
        mispredicts.delete(i);
        i--;
      end else if (mispredicts[i].at_cycle <= cycle) begin
        flush = mispredicts[i];
        mispredicts.delete(i);
        flush.branch.resolved = 1;
        return flush;
      end
    end
    return null;
  endfunction

  // Commit the oldest completed micro-ops of one thread
  function void choose_commit(pyr_int_flush flush, output int thread, output int count);
    int candidates[$];
    int ready[8];
    int room = cfg.in_flight_limit() - cfg.issue_width;
    thread = -1;
    count  = 0;
    if ($urandom_range(99) >= commit_percent) return;
    for (int t = 0; t < cfg.threads; t++) begin
      bit flushing = 0;
      int flush_rob = 0;
      int in_flight = rob.in_flight(t);

      // Hold the commits of a thread filling its window, except to bring it
      // back to where whole groups end exactly at the limit
      if (t == fill_thread && (in_flight <= room || in_flight == cfg.in_flight_limit())) continue;
      if (flush != null && flush.thread == t) begin
        flushing  = 1;
        flush_rob = flush.rob;
      end
      ready[t] = rob.ready_count(t, flushing, flush_rob);
      if (ready[t] > 0) candidates.push_back(t);
    end
    if (candidates.size() == 0) return;
    thread = candidates[$urandom_range(candidates.size()-1)];
    count = ($urandom_range(99) < full_commit_percent) ? ready[thread] :
        $urandom_range(ready[thread], 1);
    vif.cmt_thread = 3'(thread);
    for (int i = 0; i < count; i++) begin
      vif.cmt_valid[i] = 1;
      vif.cmt_rob[i]   = 16'(rob.uops[thread][i].rob);
    end
  endfunction

  // Size of the next group of the thread filling its window
  //
  // The engine takes a group only with room for a whole one, so the window is
  // brought to exactly one group short of the limit and then filled.
  function int fill_size(int in_flight);
    int room = cfg.in_flight_limit() - cfg.issue_width;
    if (in_flight < room)
      return (room - in_flight < cfg.issue_width) ? room - in_flight : cfg.issue_width;
    return cfg.issue_width;
  endfunction

  // Offer a group to a ready thread
  function void choose_offer(int in_flight[8], output int thread, ref pyr_int_uop offer[$]);
    int eligible[$];
    int size;
    thread = -1;
    if (!traffic) return;

    // Start filling the next thread's window now and then
    if (fill_thread < 0 && $urandom_range(999) < fill_start_per_mille) begin
      fill_thread = fill_next;
      fill_next   = (fill_next + 1) % cfg.threads;
      fill_hold   = $urandom_range(fill_hold_max);
      if (trace) $display("[trace] %0d fill the window of thread %0d", cycle, fill_thread);
    end

    for (int t = 0; t < cfg.threads; t++) if (ren_ready[t]) eligible.push_back(t);
    if (eligible.size() == 0) return;
    if (fill_thread >= 0 && ren_ready[fill_thread] && $urandom_range(99) < fill_bias_percent) begin
      thread = fill_thread;
    end else if ($urandom_range(99) < offer_percent) begin
      thread = eligible[$urandom_range(eligible.size()-1)];
    end else begin
      return;
    end

    if (thread == fill_thread) size = fill_size(in_flight[thread]);
    else if ($urandom_range(99) < full_group_percent) size = cfg.issue_width;
    else size = $urandom_range(cfg.issue_width, 1);

    vif.ren_thread = 3'(thread);
    for (int p = 0; p < size; p++) begin
      pyr_int_uop u = front.next_uop(thread);
      rob.append(u);
      offer.push_back(u);
      vif.ren_valid[p]  = 1;
      vif.ren_opcode[p] = u.opcode;
      vif.ren_class[p]  = 2'(u.cls);
      vif.ren_ckpt[p]   = u.branch;
      for (int s = 0; s < 2; s++) begin
        vif.ren_src_valid[p][s] = u.src_valid[s];
        if (u.src_valid[s]) vif.ren_src_areg[p][s] = 6'(u.src_arch[s]);
      end
      vif.ren_dest_valid[p] = u.dest_valid;
      if (u.dest_valid) vif.ren_dest_areg[p] = 6'(u.dest_arch);
    end
  endfunction

  // Check the operands at the issue ports, then feed the execution and load models
  function void take_issues();
    bit [63:0] mask = cfg.data_mask();
    for (int p = 0; p < cfg.issue_width; p++) begin
      pyr_int_uop u;
      bit [63:0] op[2];
      int unsigned serial = 0;
      if (!issue_valid[p]) continue;
      ref_model.issue(p, issue_thread[p], issue_rob[p], issue_opcode[p], issue_class[p],
                      issue_dest_valid[p], issue_dest_tag[p], issue_operand[p][0],
                      issue_operand[p][1]);
      op = issue_operand[p];
      u  = rob.find(issue_thread[p], issue_rob[p]);
      if (u == null) begin
        error($sformatf(
              "issue port %0d shows thread %0d rob 0x%0h, which is not in flight",
              p,
              issue_thread[p],
              issue_rob[p]
              ));
      end else begin
        if (u.issued) error($sformatf("%s issues again on port %0d", u.name(), p));
        if (issue_class[p] != u.cls || issue_opcode[p] != u.opcode || issue_dest_valid[p] !=
            u.dest_valid || (u.dest_valid && issue_dest_tag[p] != u.dest_tag)) begin
          error($sformatf(
                "%s issues on port %0d with class %0d opcode 0x%0h dest %0d/%0d, shown as %0d 0x%0h %0d/%0d",
                u.name(),
                p,
                issue_class[p],
                issue_opcode[p],
                issue_dest_valid[p],
                issue_dest_tag[p],
                u.cls,
                u.opcode,
                u.dest_valid,
                u.dest_tag
                ));
        end

        // Compare each operand with the program order
        for (int s = 0; s < 2; s++) begin
          if (!u.src_valid[s]) begin
            op[s] = '0;
            continue;
          end
          operands_checked++;
          if ((op[s] & mask) != (u.expect_operand[s] & mask)) begin
            error($sformatf(
                  "%s operand %0d (r%0d, tag %0d) is 0x%0h, the program order gives 0x%0h",
                  u.name(),
                  s,
                  u.src_arch[s],
                  u.src_tag[s],
                  op[s] & mask,
                  u.expect_operand[s] & mask
                  ));
          end
        end

        // Resolve a mispredicted branch a few cycles after its issue
        if (u.mispredict && !u.issued) begin
          pyr_int_flush flush = new();
          flush.thread = u.thread;
          flush.rob = u.rob;
          flush.branch = u;
          flush.at_cycle = cycle + 1 + $urandom_range(mispredict_delay_max);
          mispredicts.push_back(flush);
        end
        u.issued = 1;
        u.issue_cycle = cycle;
        u.issue_port = p;
        serial = u.id;
      end
      if (issue_class[p] == 2) begin
        loads.issue(cycle, p, u, issue_thread[p], issue_rob[p], issue_dest_tag[p],
                    issue_dest_valid[p], op[0], op[1]);
      end else begin
        exec.issue(cycle, p, issue_class[p], issue_opcode[p], issue_thread[p], issue_rob[p], serial,
                   op[0], op[1]);
      end
    end
  endfunction

  // Port view of a dispatch slot, for the register file's reference model
  function pyr_uop port_uop(int p);
    pyr_uop r = new();
    r.thread = disp_thread[p];
    r.rob = disp_rob[p];
    r.opcode = disp_opcode[p];
    r.cls = disp_class[p];
    r.src_valid = disp_src_valid[p];
    r.src_tag = disp_src_tag[p];
    r.src_ready = disp_src_ready[p];
    r.dest_valid = disp_dest_valid[p];
    r.dest_tag = disp_dest_tag[p];
    return r;
  endfunction

  // Match the shown group with the oldest group taken
  function void check_shown(ref pyr_uop shown[$]);
    pyr_int_group group;
    int count = 0;
    int top = -1;
    for (int p = 0; p < cfg.issue_width; p++) begin
      if (!disp_valid[p]) continue;
      count++;
      top = p;
    end
    if (count == 0) return;
    last_show = cycle;

    if (pending.size() == 0) begin
      error($sformatf("the dispatch port shows %0d micro-ops, but no group is waiting", count));
      for (int p = 0; p < cfg.issue_width; p++) if (disp_valid[p]) shown.push_back(port_uop(p));
      return;
    end
    group = pending.pop_front();
    groups_shown++;
    if (count != group.uops.size() || top != count - 1) begin
      error($sformatf(
            "the dispatch port shows slots 0 to %0d (%0d valid) for the group of %0d micro-ops of thread %0d taken at cycle %0d",
            top,
            count,
            group.uops.size(),
            group.thread,
            group.rename_cycle
            ));
    end
    if (cycle < group.rename_cycle + 2) begin
      error($sformatf(
            "the group of thread %0d taken at cycle %0d is shown after %0d cycles, at least 2 are needed",
            group.thread,
            group.rename_cycle,
            cycle - group.rename_cycle
            ));
    end

    for (int p = 0; p < cfg.issue_width; p++) begin
      pyr_uop view;
      if (!disp_valid[p]) continue;
      view = port_uop(p);
      if (p < group.uops.size()) begin
        view.id = group.uops[p].id;
        check_slot(group.uops[p], p);
      end
      shown.push_back(view);
    end
  endfunction

  // Check one shown micro-op against what was offered and the rename rule
  function void check_slot(pyr_int_uop u, int p);
    string what = $sformatf("dispatch slot %0d, %s", p, u.offered());
    int k;
    if (disp_thread[p] != u.thread || disp_rob[p] != u.rob) begin
      error($sformatf("%s: shown as thread %0d rob 0x%0h", what, disp_thread[p], disp_rob[p]));
    end
    if (disp_opcode[p] != u.opcode || disp_class[p] != u.cls) begin
      error($sformatf(
            "%s: opcode 0x%0h class %0d shown as 0x%0h class %0d",
            what,
            u.opcode,
            u.cls,
            disp_opcode[p],
            disp_class[p]
            ));
    end
    if (disp_dest_valid[p] != u.dest_valid || disp_src_valid[p][0] != u.src_valid[0] ||
        disp_src_valid[p][1] != u.src_valid[1]) begin
      error($sformatf(
            "%s: valid bits src %0d%0d dest %0d shown as %0d%0d %0d",
            what,
            u.src_valid[0],
            u.src_valid[1],
            u.dest_valid,
            disp_src_valid[p][0],
            disp_src_valid[p][1],
            disp_dest_valid[p]
            ));
    end
    u.shown = 1;
    u.show_cycle = cycle;

    // Each source names its producer's tag, ready once written after the take
    for (int s = 0; s < 2; s++) begin
      pyr_int_uop producer = u.producer[s];
      int expected_tag;
      int taken;
      bit same_group;
      bit expected_ready;
      string note = "";
      u.producer[s] = null;
      if (!u.src_valid[s]) continue;
      u.src_tag[s]   = disp_src_tag[p][s];
      u.src_ready[s] = disp_src_ready[p][s];
      if (producer != null && !producer.shown) begin
        error($sformatf("%s: source %0d producer %s was not shown", what, s, producer.name()));
        continue;
      end
      expected_tag = (producer != null) ? producer.dest_tag :
          cfg.reset_tag(u.thread, u.src_arch[s]);
      taken = (producer != null) ? producer.rename_cycle : reset_last;
      if (u.src_tag[s] != expected_tag) begin
        error($sformatf(
              "%s: source %0d has tag %0d, expected %0d of %s",
              what,
              s,
              u.src_tag[s],
              expected_tag,
              (producer != null) ? producer.name() : "the reset map"
              ));
        continue;
      end
      same_group = producer != null && producer.group == u.group;
      if (same_group) note = ", producer in the same group";
      expected_ready = !same_group && tags.last_write[expected_tag] > taken;
      ready_bits_checked++;
      if (expected_ready) ready_bits_high++;
      if (u.src_ready[s] != expected_ready) begin
        error($sformatf(
              "%s: source %0d tag %0d has ready bit %0d, expected %0d (taken at cycle %0d, last written at cycle %0d%s)",
              what,
              s,
              expected_tag,
              u.src_ready[s],
              expected_ready,
              taken,
              tags.last_write[expected_tag],
              note
              ));
      end
    end

    // The destination takes a free tag
    if (u.dest_valid) begin
      string problem;
      u.dest_tag = disp_dest_tag[p];
      problem = tags.give(u.dest_tag, u);
      if (problem != "") error($sformatf("%s: destination %s", what, problem));
      u.old_tag = (u.previous != null) ? u.previous.dest_tag : cfg.reset_tag(u.thread, u.dest_arch);
    end

    k = rob.key(u.thread, u.rob);
    if (rob.live.exists(k))
      error($sformatf("%s: ROB id still used by %s", what, rob.live[k].name()));
    rob.live[k] = u;
    outstanding++;
  endfunction

  // Remove the flushed micro-ops from every model
  function void apply_flush(pyr_int_flush flush);
    pyr_int_uop gone[$];
    int dropped = 0;
    string kind = "";
    rob.remove_younger(flush.thread, flush.rob, gone);
    foreach (gone[i]) begin
      pyr_int_uop u = gone[i];
      front.undo(u);
      if (u.shown && !u.completed) outstanding--;
      if (u.shown && u.dest_valid) tags.release_tag(u.dest_tag, u, cycle + 3);
      u.producer[0] = null;
      u.producer[1] = null;
    end
    for (int i = pending.size() - 1; i >= 0; i--) begin
      if (pending[i].thread != flush.thread) continue;
      pending.delete(i);
      dropped++;
    end
    groups_dropped_inside += longint'(dropped);
    if (cycle - last_flush[flush.thread] <= 4) repeat_flushes++;
    last_flush[flush.thread] = cycle;
    if (flush.full) begin
      kind = " (full window)";
      full_flushes++;
      full_windows[flush.thread]++;
      fill_thread = -1;
    end else begin
      branch_flushes++;
    end
    if (trace)
      $display(
          "[trace] %0d flush t%0d rob 0x%0h%s: %0d removed, %0d groups dropped in the engine",
          cycle,
          flush.thread,
          flush.rob,
          kind,
          gone.size(),
          dropped
      );
  endfunction

  function void apply_commit(int thread, int count);
    pyr_int_uop done[$];
    rob.commit(thread, count, done);
    foreach (done[i]) begin
      pyr_int_uop u = done[i];
      if (u.dest_valid) tags.release_tag(u.old_tag, u.previous, cycle + 2);
      u.previous = null;
    end
    last_commit = cycle;
  endfunction

  // Record the group the engine took, unless the flush of its thread dropped it
  function void apply_take(int thread, pyr_int_uop offer[$], pyr_int_flush flush, int in_flight[8]);
    pyr_int_group group;
    bit asks = 0;
    last_take = cycle;
    if (flush != null && flush.thread == thread) begin
      groups_dropped++;
      return;
    end
    if (in_flight[thread] > cfg.in_flight_limit() - cfg.issue_width) begin
      error($sformatf(
            "thread %0d had a group of %0d taken with %0d micro-ops in flight, so its ready bit left no room for %0d more",
            thread,
            offer.size(),
            in_flight[thread],
            cfg.issue_width
            ));
    end
    group = new();
    group.serial = next_group++;
    group.thread = thread;
    group.rename_cycle = cycle;
    group.uops = offer;
    foreach (offer[i]) begin
      offer[i].group = group.serial;
      offer[i].slot = i;
      offer[i].rename_cycle = cycle;
      asks |= offer[i].branch;
    end
    pending.push_back(group);
    groups_taken++;
    if (asks) ckpt_groups++;
    uops_taken += longint'(offer.size());
  endfunction

  // Random valid bits on the engine's own inputs, which it must ignore in reset
  function void drive_junk();
    vif.ren_thread = 3'($urandom_range(cfg.threads - 1));
    vif.cmt_thread = 3'($urandom_range(cfg.threads - 1));
    for (int p = 0; p < cfg.issue_width; p++) begin
      vif.ren_valid[p] = 1'($urandom());
      vif.cmt_valid[p] = 1'($urandom());
    end
  endfunction

  // Present a flush at the last committed id of one thread, results and a
  // fill in the first cycle after reset. The engine takes the flush, and the
  // register file ignores all three.
  function void drive_first_after_reset();
    reset_flush_thread = $urandom_range(cfg.threads - 1);
    reset_flush_cycle = cycle;
    vif.flush_valid = 1;
    vif.flush_thread = 3'(reset_flush_thread);
    vif.flush_rob = 16'(cfg.rob_last());
    for (int p = 0; p < cfg.issue_width; p++) vif.result_valid[p] = 1'($urandom());
    vif.fill_valid  = 1;
    vif.fill_thread = 3'($urandom_range(cfg.threads - 1));
    if (trace)
      $display("[trace] %0d flush t%0d rob 0x%0h in the first cycle after reset", cycle,
               reset_flush_thread, cfg.rob_last());
  endfunction

  // Empty every model, as both blocks do at reset
  function void reset_models();
    $display("[int] cycle %0d: reset with %0d micro-ops in flight, %0d groups inside the engine, %0d outstanding in the register file",
             cycle, rob.total(), pending.size(), outstanding);
    front.reset();
    rob.reset();
    tags.reset();
    exec.reset();
    loads.reset();
    ref_model.reset();
    pending.delete();
    mispredicts.delete();
    fill_thread = -1;
    fill_hold = 0;
    outstanding = 0;
  endfunction

  // Assert reset for a number of cycles, starting with the next one
  function void request_reset(int cycles);
    reset_left = cycles;
    resets++;
  endfunction

  // Reset both blocks in mid-traffic, with work inside each of them
  task reset_in_traffic(int count);
    int part = run_cycles / (count + 1);
    for (int r = 0; r < count; r++) begin
      int length = $urandom_range(5, 2);
      wait_cycles($urandom_range(part, part / 2));
      while (pending.size() == 0 || outstanding < cfg.issue_width || rob.total() < 2 * cfg.issue_width)
        wait_cycles(1);
      $display("[int] cycle %0d: reset %0d of %0d for %0d cycles", cycle, r + 1, count, length);
      junk_in_reset = 1;
      request_reset(length);
      do @(cycle_end); while (!rst_now);
      do @(cycle_end); while (rst_now);
      junk_in_reset = 0;
      if (reset_flush_cycle != cycle)
        error($sformatf("no flush was presented in the first cycle after reset %0d", r + 1));
    end
  endtask

  // One clock cycle
  task step();
    pyr_load_op resolved[8];
    pyr_load_op fill;
    pyr_int_flush flush;
    pyr_int_uop offer[$];
    pyr_uop shown[$];
    int offer_thread = -1;
    int commit_thread = -1;
    int commit_count = 0;
    int in_flight[8];
    bit first_reset_cycle;
    bit live_outputs;

    @(negedge vif.clk);
    cycle++;
    ref_model.set_cycle(cycle);

    // Sequence reset
    if (reset_left > 0) begin
      rst_now = 1;
      reset_left--;
      reset_last  = cycle;
      after_reset = 0;
    end else begin
      if (rst_now) after_reset = 1;
      else if (after_reset > 0 && after_reset < 3) after_reset++;
      rst_now = 0;
    end
    vif.rst = rst_now;

    // The register file still drives issues and completions in the first
    // cycle of a reset that follows traffic
    first_reset_cycle = rst_now && !rst_before && powered;
    live_outputs = !rst_now || first_reset_cycle;

    // Let the reset gates settle, then sample
    #0.1ns;
    sample_outputs();
    drive_idle();
    collect_writes();
    check_reset_outputs();
    if (live_outputs) take_completions();
    for (int t = 0; t < 8; t++) in_flight[t] = (t < cfg.threads) ? rob.in_flight(t) : 0;

    // Drive the inputs of this cycle
    if (live_outputs) drive_results(resolved);
    if (rst_now && junk_in_reset) drive_junk();
    if (after_reset == 1 && powered && resets > 0) drive_first_after_reset();
    if (!rst_now && after_reset >= 2) begin
      fill  = drive_fill();
      flush = choose_flush();
      if (flush != null) begin
        vif.flush_valid = 1;
        vif.flush_thread = 3'(flush.thread);
        vif.flush_rob = 16'(flush.rob);
      end
      choose_commit(flush, commit_thread, commit_count);
      choose_offer(in_flight, offer_thread, offer);
    end

    // Let the issue-stage bypass and the write lanes settle, then read them
    #0.5ns;
    for (int p = 0; p < cfg.issue_width; p++) begin
      issue_operand[p][0] = vif.issue_operand[p][0];
      issue_operand[p][1] = vif.issue_operand[p][1];
    end

    // Writes of the previous cycle, completion, issue, load resolution, fill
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
    if (fill != null && fill_ready) begin
      ref_model.fill(fill.thread, fill.rob, fill.tag, fill.data);
      loads.fill_taken();
    end

    // Dispatch, flush, commit and rename, in that order
    check_shown(shown);
    if (flush != null) ref_model.flush(flush.thread, flush.rob);
    foreach (shown[i]) ref_model.dispatch(shown[i]);
    if (flush != null) begin
      apply_flush(flush);
      loads.drop_removed();
    end
    if (commit_count > 0) apply_commit(commit_thread, commit_count);
    if (offer.size() > 0) apply_take(offer_thread, offer, flush, in_flight);

    // Record the writes the engine saw on its lanes
    for (int lane = 0; lane < cfg.wr_lanes; lane++) begin
      if (!vif.written_valid[lane]) continue;
      tags.write(int'(vif.written_tag[lane]), cycle);
      lane_writes++;
    end

    // Forget every micro-op at the end of the first reset cycle
    if (first_reset_cycle) reset_models();
    rst_before = rst_now;

    watchdog();
    if (cycle % 2000 == 0) report_progress();
    ->cycle_end;
  endtask

  // Stop when either block stops making progress
  function void watchdog();
    if (rst_now || !traffic) last_take = cycle;
    if (rst_now || pending.size() == 0) last_show = cycle;
    if (rst_now || outstanding == 0) last_complete = cycle;
    if (rst_now || rob.total() == 0) last_commit = cycle;
    if (cycle - last_take > hang_limit)
      fail_now($sformatf("the engine took no group for %0d cycles", hang_limit));
    if (cycle - last_show > hang_limit)
      fail_now(
          $sformatf(
          "the engine showed no group for %0d cycles with %0d waiting", hang_limit, pending.size()
          ));
    if (cycle - last_complete > hang_limit)
      fail_now($sformatf(
               "the register file completed nothing for %0d cycles with %0d micro-ops outstanding",
               hang_limit,
               outstanding
               ));
    if (cycle - last_commit > hang_limit)
      fail_now(
          $sformatf(
          "nothing committed for %0d cycles with %0d micro-ops in flight", hang_limit, rob.total()
          ));
    if (cycle > cycle_limit) fail_now($sformatf("cycle limit %0d reached", cycle_limit));
    if (error_count() >= error_limit) fail_now($sformatf("%0d errors", error_count()));
  endfunction

  function void report_progress();
    $display(
        "[int] cycle %0d: %0d groups taken (%0d micro-ops), %0d shown, %0d committed, %0d removed, %0d flushes",
        cycle, groups_taken, uops_taken, groups_shown, rob.committed, rob.removed,
        branch_flushes + full_flushes);
  endfunction

  // Stop at once with a failure
  function void fail_now(string text);
    error(text);
    finish();
  endfunction

  task wait_cycles(int count);
    repeat (count) @(cycle_end);
  endtask

  // Stop the front end, let every micro-op commit, then run the final checks
  task drain();
    traffic = 0;
    fill_thread = -1;
    $display("[int] cycle %0d: draining %0d micro-ops", cycle, rob.total());
    do @(cycle_end); while (rob.total() > 0 || pending.size() > 0);
    wait_cycles(3 * cfg.lat_max() + 10);
    ref_model.final_check();
    for (int t = 0; t < cfg.threads; t++) begin
      if (!ren_ready[t]) error($sformatf("thread %0d is not ready after the drain", t));
    end
    if (outstanding != 0)
      error($sformatf("%0d micro-ops outstanding after the drain", outstanding));
    $display("[int] cycle %0d: drained", cycle);
  endtask

  // Check that the run reached what it was meant to reach
  function void check_goals();
    for (int t = 0; t < cfg.threads; t++) begin
      $display("[int] thread %0d: ROB ids wrapped %0d times, %0d full windows", t, rob.wraps[t],
               full_windows[t]);
      if (rob.wraps[t] < wrap_goal)
        error(
            $sformatf(
            "thread %0d wrapped its ROB ids %0d times, the goal is %0d", t, rob.wraps[t], wrap_goal
            ));
      if (full_windows[t] < full_goal)
        error(
            $sformatf(
            "thread %0d filled its window %0d times, the goal is %0d", t, full_windows[t], full_goal
            ));
    end
    if (branch_flushes == 0) error("no branch was mispredicted");
  endfunction

  function void finish();
    if (finished) return;
    finished = 1;
    ref_model.report();
    report_progress();
    $display("[int] %0d groups dropped by a flush in their rename cycle, %0d inside the engine",
             groups_dropped, groups_dropped_inside);
    $display("[int] %0d groups asked for a checkpoint", ckpt_groups);
    $display("[int] %0d branch flushes, %0d full-window flushes, %0d within 4 cycles of another",
             branch_flushes, full_flushes, repeat_flushes);
    $display("[int] %0d operands checked, %0d completions, %0d loads (%0d missed)",
             operands_checked, completions, loads.loads, loads.misses);
    $display("[int] %0d ready bits checked, %0d of them high, %0d writes on the lanes",
             ready_bits_checked, ready_bits_high, lane_writes);
    if (error_count() == 0) begin
      $display("PASS %s", run_label());
      $finish;
      return;
    end
    $display("FAIL %s (%0d errors)", run_label(), error_count());
    $fatal(1, "test failed");
  endfunction

  task run();
    void'($urandom(seed));
    $display("[int] test %s, build %s, seed %s (%0d)", test_name, build_name, seed_name, seed);
    $display("[int] %s", cfg.describe());
    $display("[int] %s", cfg.describe_rename());
    if (test_name == "integration_reset") begin
      traffic_resets = 2;
    end else if (test_name != "integration") begin
      error($sformatf("no test named %s", test_name));
      finish();
      return;
    end
    drive_idle();
    vif.rst = 1;
    fork
      forever step();
    join_none
    do @(cycle_end); while (rst_now || after_reset < 2);
    $display("[int] cycle %0d: reset done, traffic on for %0d cycles", cycle, run_cycles);
    powered = 1;
    traffic = 1;
    if (traffic_resets > 0) begin
      fork
        reset_in_traffic(traffic_resets);
      join_none
    end
    wait_cycles(run_cycles);
    if (resets != traffic_resets)
      error($sformatf("%0d resets in traffic, %0d planned", resets, traffic_resets));
    drain();
    check_goals();
    finish();
  endtask
endclass

// pyr_sched testbench environment

// Inputs of one cycle
class sched_inputs;
  sched_uop slots[ISSUE_WIDTH];
  bit ar_kill[ISSUE_WIDTH];
  bit rd_kill[ISSUE_WIDTH];
  bit rd_pass[ISSUE_WIDTH];
  int rd_entry[ISSUE_WIDTH];
  bit withdraw[ISSUE_WIDTH][WAKE_AGES];
  bit cancel[ISSUE_WIDTH][CANCEL_SLOTS];
  bit [63:0] spec_hit;
  bit [63:0] spec_miss;
  bit flush_valid;
  int flush_thread;
  int flush_rob;
  bit fill_valid;
  int fill_tag;
  int fill_thread;
  int fill_rob;
  int bound[ISSUE_WIDTH];
endclass

// Load waiting for its resolution or its fill
class sched_load;
  sched_uop uop;
  int when;
  bit hit;
endclass

class sched_env;
  virtual pyr_sched_if #(`PYR_UNIT_PARAMS) vif;
  sched_model model;
  unit_rng rng;
  string test_name;
  string seed_name;
  int cycle;
  int errors;
  bit trace;
  int next_id;
  int late_bindings;
  int flush_drops;
  int removed_slot_bindings;

  // Arbitration and read stages as the testbench holds them
  sched_uop ar_stage[W];
  bit ar_conflict[W];
  sched_uop rd_stage[W];
  bit rd_first[W];
  bit rd_conflict[W];

  // Loads and fills still to come
  sched_load resolutions[$];
  sched_load fills[$];

  // Renamer state, one tag pool per thread
  int rob_next[THREADS];
  int free_tags[THREADS][$];
  int written_tags[THREADS][$];
  sched_uop writers[THREADS][$];

  // Observed history
  bit guard_seen[int];
  sched_inputs last_in;
  sched_inputs this_in;

  // Stimulus settings, in percent
  int dispatch_pct;
  int dependent_pct;
  int ready_bit_pct;
  int same_group_pct;
  int conflict_pct;
  int hit_pct;
  int flush_pct;
  bit random_events;

  // Directed controls
  bit force_conflict[int];
  bit conflict_unguarded;
  bit force_miss[int];
  int fill_delay;

  function new(virtual pyr_sched_if #(`PYR_UNIT_PARAMS) bus);
    vif = bus;
    model = new;
    fill_delay = 6;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function bit rob_younger(int a, int b);
    return model.rob_younger(a, b);
  endfunction

  function bit removes(sched_inputs in, int thread, int rob);
    return in.flush_valid && thread == in.flush_thread && rob_younger(rob, in.flush_rob);
  endfunction

  // Fill each thread's tag pool
  function void reset_renamer();
    for (int t = 0; t < THREADS; t++) begin
      free_tags[t].delete();
      written_tags[t].delete();
      writers[t].delete();
      rob_next[t] = 8 * t;
      for (int tag = t; tag < PREGS; tag += THREADS) begin
        if (rng.chance(50)) free_tags[t].push_back(tag);
        else written_tags[t].push_back(tag);
      end
    end
  endfunction

  // Return the tags of finished or removed writers to the pools
  function void retire_writers();
    for (int t = 0; t < THREADS; t++) begin
      sched_uop kept[$];
      foreach (writers[t][i]) begin
        sched_uop u = writers[t][i];
        if (u.state == UOP_REMOVED) begin
          free_tags[t].push_back(u.dest_tag);
        end else if (u.state == UOP_DONE && model.is_sure(
                u.dest_tag, cycle
            ) && cycle > u.broadcast_cycle + 8) begin
          written_tags[t].push_back(u.dest_tag);
        end else begin
          kept.push_back(u);
        end
      end
      writers[t] = kept;
      if (free_tags[t].size() < 4 && written_tags[t].size() > 8) begin
        free_tags[t].push_back(written_tags[t].pop_front());
      end
    end
  endfunction

  // Build a micro-op of a thread; sources and destination are set by the caller
  function sched_uop make_uop(int thread, int cls);
    sched_uop u = new;
    u.id = next_id++;
    u.thread = thread;
    u.rob = rob_next[thread];
    rob_next[thread] = (rob_next[thread] + 1) % (1 << ROB_BITS);
    u.opcode = u.id % (1 << ((OP_BITS < 16) ? OP_BITS : 16));
    u.cls = cls;
    return u;
  endfunction

  function void set_source(sched_uop u, int s, int tag, bit ready);
    u.src_valid[s] = 1;
    u.src_tag[s]   = tag;
    u.src_ready[s] = ready;
  endfunction

  // Take a free tag as destination, or leave the micro-op without one
  function bit take_dest(sched_uop u);
    if (free_tags[u.thread].size() == 0) return 0;
    u.dest_valid = 1;
    u.dest_tag   = free_tags[u.thread].pop_front();
    writers[u.thread].push_back(u);
    return 1;
  endfunction

  // Pick a source tag for a thread: a value in flight, one written, or a lower slot's
  function void random_source(sched_uop u, int s, int lower_dests[$]);
    int t = u.thread;
    if (lower_dests.size() > 0 && rng.chance(same_group_pct)) begin
      set_source(u, s, lower_dests[rng.below(lower_dests.size())], rng.chance(50));
    end else if (writers[t].size() > 0 && rng.chance(dependent_pct)) begin
      set_source(u, s, writers[t][rng.below(writers[t].size())].dest_tag, 0);
    end else if (written_tags[t].size() > 0) begin
      set_source(u, s, written_tags[t][rng.below(written_tags[t].size())], rng.chance(ready_bit_pct
                 ));
    end
  endfunction

  function sched_uop random_uop(int thread, int lower_dests[$], int lower_threads[$]);
    sched_uop u = make_uop(thread, rng.below(3));
    int same[$];
    foreach (lower_dests[i]) begin
      if (lower_threads[i] == thread) same.push_back(lower_dests[i]);
    end
    for (int s = 0; s < 2; s++) begin
      if (rng.chance(75)) random_source(u, s, same);
    end
    if (u.src_valid[0] && u.src_valid[1] && u.src_tag[0] == u.src_tag[1])
      u.src_ready[1] = u.src_ready[0];
    if (rng.chance(85)) void'(take_dest(u));
    return u;
  endfunction

  // Drive the inputs of one cycle
  function void drive(sched_inputs in);
    vif.s_disp_valid = '0;
    vif.s_disp_src0_valid = '0;
    vif.s_disp_src1_valid = '0;
    vif.s_disp_src0_ready = '0;
    vif.s_disp_src1_ready = '0;
    vif.s_disp_dest_valid = '0;
    for (int p = 0; p < W; p++) begin
      sched_uop u = in.slots[p];
      vif.ar_kill[p] = in.ar_kill[p];
      vif.rd_kill[p] = in.rd_kill[p];
      vif.rd_pass[p] = in.rd_pass[p];
      vif.rd_entry[p*ENTRY_BITS+:ENTRY_BITS] = ENTRY_BITS'(in.rd_entry[p]);
      for (int a = 0; a < WAKE_AGES; a++) vif.wake_withdraw[p*WAKE_AGES+a] = in.withdraw[p][a];
      for (int d = 0; d < CANCEL_SLOTS; d++) vif.bcast_cancel[p*CANCEL_SLOTS+d] = in.cancel[p][d];
      if (u == null) continue;
      vif.s_disp_valid[p] = 1'b1;
      vif.s_disp_thread[p*THREAD_BITS+:THREAD_BITS] = THREAD_BITS'(u.thread);
      vif.s_disp_rob[p*ROB_BITS+:ROB_BITS] = ROB_BITS'(u.rob);
      vif.s_disp_opcode[p*OP_BITS+:OP_BITS] = OP_BITS'(u.opcode);
      vif.s_disp_class[p*CLASS_BITS+:CLASS_BITS] = CLASS_BITS'(u.cls);
      vif.s_disp_src0_valid[p] = u.src_valid[0];
      vif.s_disp_src1_valid[p] = u.src_valid[1];
      vif.s_disp_src0_tag[p*TAG_BITS+:TAG_BITS] = TAG_BITS'(u.src_tag[0]);
      vif.s_disp_src1_tag[p*TAG_BITS+:TAG_BITS] = TAG_BITS'(u.src_tag[1]);
      vif.s_disp_src0_ready[p] = u.src_ready[0];
      vif.s_disp_src1_ready[p] = u.src_ready[1];
      vif.s_disp_dest_valid[p] = u.dest_valid;
      vif.s_disp_dest_tag[p*TAG_BITS+:TAG_BITS] = TAG_BITS'(u.dest_tag);
    end
    vif.spec_hit = SPEC_BITS'(in.spec_hit);
    vif.spec_miss = SPEC_BITS'(in.spec_miss);
    vif.s_flush_valid = in.flush_valid;
    vif.s_flush_thread = THREAD_BITS'(in.flush_thread);
    vif.s_flush_rob = ROB_BITS'(in.flush_rob);
    vif.fill_bcast_valid = in.fill_valid;
    vif.fill_bcast_tag = TAG_BITS'(in.fill_tag);
    vif.fill_bcast_thread = THREAD_BITS'(in.fill_thread);
    vif.fill_bcast_rob = ROB_BITS'(in.fill_rob);
  endfunction

  function bit guard_near(int at);
    for (int c = at - 2; c <= at + 1; c++) begin
      if (guard_seen.exists(c) && guard_seen[c]) return 1;
    end
    return 0;
  endfunction

  // Check the group the design selected in the last cycle, then advance the reference
  function void finish_cycle(sched_inputs in, int at);
    sched_uop observed[W];
    int lower_dests[$];
    int counts[4][ISSUE_WIDTH];
    bit guard = guard_near(at);

    // Check each port against the oldest ready micro-op bound to it
    //
    // On a port with several classes the specification fixes only that no two
    // results meet, so there a selection need only be ready and clear of
    // results in flight, and the port may idle when its oldest ready
    // micro-op meets a result.
    for (int p = 0; p < W; p++) begin
      sched_uop strict[$];
      sched_uop loose[$];
      sched_uop any[$];
      bit blocked_oldest;
      bit may_idle;
      observed[p] = null;
      model.candidates(p, at, 1, strict);
      model.candidates(p, at, 0, loose);
      model.candidates(p, at, 1, any, 1);
      blocked_oldest = any.size() > 0 && model.collides(any[0], at, 1);
      may_idle = guard || (model.mixed(p) && blocked_oldest) || model.maybe_blocked[p] == at;
      if (trace && (strict.size() > 0 || loose.size() > 0 || vif.ar_valid[p])) begin
        $display("  %0d select port %0d: oldest ready %0d/%0d, design %0d", at, p,
                 (strict.size() > 0) ? strict[0].id : -1, (loose.size() > 0) ? loose[0].id : -1,
                 vif.ar_valid[p] ? int'(vif.ar_rob[p*ROB_BITS+:ROB_BITS]) : -1);
      end
      if (vif.ar_valid[p]) begin
        int thread = int'(vif.ar_thread[p*THREAD_BITS+:THREAD_BITS]);
        int rob = int'(vif.ar_rob[p*ROB_BITS+:ROB_BITS]);
        sched_uop u = model.find_selectable(thread, rob, at);
        bit oldest = (strict.size() > 0 && strict[0] == u) || (loose.size() > 0 && loose[0] == u);
        observed[p] = u;
        if (u == null) begin
          error($sformatf("port %0d selected t%0d rob 0x%0h, which is not queued", p, thread, rob));
        end else if (u.selectable_from > at || !(u.state == UOP_WAITING || u.state == UOP_REMOVED))
            begin
          error($sformatf("port %0d selected %s while it was not waiting", p, u.describe()));
        end else if (u.port != p) begin
          error($sformatf("port %0d selected %s, bound to port %0d", p, u.describe(), u.port));
        end else if (!u.ready_at(at)) begin
          error($sformatf("port %0d selected %s before its sources were ready", p, u.describe()));
        end else if (model.collides(u, at, 0)) begin
          error($sformatf(
                "port %0d selected %s, whose result meets one in flight%s",
                p,
                u.describe(),
                results_of(
                    p
                )
                ));
        end else if (!guard && !oldest && !(model.mixed(p) && blocked_oldest)) begin
          error($sformatf(
                "port %0d selected %s, but %s is older and ready%s",
                p,
                u.describe(),
                (strict.size() > 0) ? strict[0].describe() : loose[0].describe(),
                when(
                    strict.size() > 0 && strict[0].state == UOP_REMOVED,
                    " (removed by the flush of this cycle, which select does not see)"
                )
                ));
        end
        if (u != null) check_payload(p, u);
        if (u != null && u.state == UOP_REMOVED) begin
          model.dropped(u, at);
          flush_drops++;
        end
      end else if (!may_idle && strict.size() > 0) begin
        error($sformatf(
              "port %0d selected nothing while %s was ready%s%s%s",
              p,
              strict[0].describe(),
              results_of(
                  p
              ),
              when(
                  model.last_flush == at - 1, ", a cycle after a flush"
              ),
              when(
                  strict[0].state == UOP_REMOVED,
                  " (removed by the flush of this cycle, which select does not see)"
              )
              ));
      end
    end

    // Check the age matrix between the selected micro-ops
    for (int i = 0; i < W; i++) begin
      for (int j = 0; j < W; j++) begin
        if (i == j || observed[i] == null || observed[j] == null) continue;
        if (vif.ar_older[i*W+j] != (observed[i].age < observed[j].age)) begin
          error($sformatf("ar_older[%0d] wrong for ports %0d and %0d", i * W + j, i, j));
        end
      end
    end

    // Take the selections, make this cycle's broadcasts and enter the dispatch group
    for (int p = 0; p < W; p++) begin
      if (observed[p] != null && observed[p].state == UOP_WAITING) begin
        observed[p].entry = int'(vif.ar_entry[p*ENTRY_BITS+:ENTRY_BITS]);
        model.select(observed[p], at);
      end
    end
    model.broadcasts_due(at);
    if (in.fill_valid) model.broadcast(FILL_LANE, at, in.fill_tag, 0);
    // Bind under the specified rule and under the readings the design may use
    for (int v = 0; v < 4; v++) begin
      for (int q = 0; q < W; q++) counts[v][q] = 0;
    end
    for (int p = 0; p < W; p++) begin
      sched_uop u = in.slots[p];
      int ports[4];
      bit removed;
      if (u == null) continue;
      removed = removes(in, u.thread, u.rob);
      for (int v = 0; v < 4; v++) begin
        ports[v] = -1;
        if (!removed || v[1]) ports[v] = bind_variant(u.cls, v[0], counts[v]);
      end
      if (removed) continue;
      check_binding(u, in.bound[p], ports, at);
      u.two_beat = TWO_BEAT != 0 && u.src_valid[0] && u.src_valid[1]
          && u.src_tag[0] != u.src_tag[1] && (u.src_tag[0] % BANKS) == (u.src_tag[1] % BANKS);
      if (trace) begin
        string text = "";
        for (int q = 0; q < W; q++) text = {text, $sformatf(" %0d", model.queued_start[q])};
        $display("  %0d bind %s with queued%s", at, u.describe(), text);
      end
      model.enter(u, at, lower_dests);
      if (u.dest_valid) begin
        model.claim_dest(u.dest_tag);
        lower_dests.push_back(u.dest_tag);
      end
    end
    model.age_results(at);
    model.prune(at);
  endfunction

  function int bind_variant(int cls, bit late, ref int group_count[ISSUE_WIDTH]);
    return model.bind_port(cls, late, group_count);
  endfunction

  // Compare the port the design bound a micro-op to
  //
  // ports holds the binding by the rule, which counts the lower slots that the
  // flush of the cycle removes (ports[2]), and three other readings: without
  // those slots (0), and with the entries of the last cycle's flush counted as
  // well (1 and 3). A late reading counts entries that are no longer queued,
  // so it is tallied and fails the test at the end, while the run goes on with
  // the design's choice.
  function void check_binding(sched_uop u, int port, int ports[4], int at);
    u.port = port;
    if (port == ports[2]) begin
      if (ports[0] != ports[2]) begin
        if (removed_slot_bindings == 0) begin
          $display("cycle %0d: %s bound to port %0d, counting a lower slot the flush removed", at,
                   u.describe(), port);
        end
        removed_slot_bindings++;
      end
    end else if (port == ports[1] || port == ports[3]) begin
      if (late_bindings == 0) begin
        $display("cycle %0d: %s bound to port %0d, counting entries of the last cycle's flush", at,
                 u.describe(), port);
      end
      late_bindings++;
    end else begin
      error($sformatf("%s bound to port %0d, expected %0d", u.describe(), port, ports[2]));
    end
  endfunction

  // Compare the payload and speculation bits of a selected micro-op
  function void check_payload(int p, sched_uop u);
    bit [63:0] spec = 64'(vif.ar_spec[p*SPEC_BITS+:SPEC_BITS]);
    bit [63:0] self_bits = 64'(vif.ar_spec_self[p*SPEC_BITS+:SPEC_BITS]);
    int bcast = cycle - 1 + u.latency() - 1 + (u.two_beat ? 1 : 0);
    bit [63:0] own = 0;
    if (u.cls == CLASS_LOAD) begin
      own = model.own_bit(p, bcast);
    end
    if (vif.ar_opcode[p*OP_BITS+:OP_BITS] != OP_BITS'(u.opcode)
        || vif.ar_class[p*CLASS_BITS+:CLASS_BITS] != CLASS_BITS'(u.cls)
        || vif.ar_dest_valid[p] != u.dest_valid
        || (u.dest_valid && vif.ar_dest_tag[p*TAG_BITS+:TAG_BITS] != TAG_BITS'(u.dest_tag))
        || vif.ar_src0_valid[p] != u.src_valid[0] || vif.ar_src1_valid[p] != u.src_valid[1]
        || (u.src_valid[0] && vif.ar_src0_tag[p*TAG_BITS+:TAG_BITS] != TAG_BITS'(u.src_tag[0]))
        || (u.src_valid[1] && vif.ar_src1_tag[p*TAG_BITS+:TAG_BITS] != TAG_BITS'(u.src_tag[1]))
        || vif.ar_two_beat[p] != u.two_beat) begin
      error($sformatf("port %0d payload differs from %s", p, u.describe()));
    end

    // A hit applied in the select cycle may or may not be cleared yet
    if ((spec & ~last_in.spec_hit) != (u.spec() & ~last_in.spec_hit)) begin
      error($sformatf("port %0d ar_spec %h, expected %h for %s", p, spec, u.spec(), u.describe()));
    end
    if (self_bits != own) begin
      error($sformatf(
            "port %0d ar_spec_self %h, expected %h for %s", p, self_bits, own, u.describe()));
    end
  endfunction

  // Kill a micro-op and withdraw or cancel its broadcast
  function void kill(sched_inputs in, sched_uop u);
    model.kill(u, cycle);
    if (!u.dest_valid) return;
    if (u.broadcast_cycle < cycle) begin
      int age = cycle - u.broadcast_cycle;
      if (age > WAKE_AGES)
        error($sformatf("testbench kills %s %0d cycles after its broadcast", u.describe(), age));
      else begin
        in.withdraw[u.port][age-1] = 1;
        model.withdraw(u.port, u.broadcast_cycle);
      end
    end else begin
      in.cancel[u.port][u.broadcast_cycle-cycle] = 1;
      model.cancel(u.port, u.broadcast_cycle);
    end
  endfunction

  // List the result cycles a port has in flight, for error messages
  function string results_of(int p);
    string text = "";
    if (model.result_cycles[p].size() + model.maybe_cycles[p].size() == 0) return "";
    text = " (results in flight:";
    foreach (model.result_cycles[p][i]) text = {text, $sformatf(" %0d", model.result_cycles[p][i])};
    foreach (model.maybe_cycles[p][i]) text = {text, $sformatf(" %0d?", model.maybe_cycles[p][i])};
    return {text, ")"};
  endfunction

  function void remove_if_flushed(sched_inputs in, sched_uop u);
    if (removes(in, u.thread, u.rob)) u.state = UOP_REMOVED;
  endfunction

  function string when(bit condition, string text);
    return condition ? text : "";
  endfunction

  // Decide the repair, resolution and flush inputs of this cycle
  function void add_controls(sched_inputs in);
    bit group_kill = 0;
    bit [63:0] missed = 0;
    sched_load keep[$];

    // Resolve the loads due now
    foreach (resolutions[i]) begin
      sched_load l = resolutions[i];
      if (l.when != cycle) begin
        keep.push_back(l);
      end else if (l.uop.state != UOP_REMOVED) begin
        if (l.hit) begin
          in.spec_hit |= l.uop.own_bit;
          if (l.uop.dest_valid) model.set_sure(l.uop.dest_tag, cycle);
        end else begin
          in.spec_miss |= l.uop.own_bit;
          missed |= l.uop.own_bit;
          if (l.uop.dest_valid) begin
            sched_load f = new;
            f.uop  = l.uop;
            f.when = cycle + fill_delay + (random_events ? rng.below(8) : 0);
            fills.push_back(f);
          end
        end
      end
    end
    resolutions = keep;

    // Flush a thread from a recent ROB id
    if (random_events && rng.chance(flush_pct)) begin
      in.flush_valid = 1;
      in.flush_thread = rng.below(THREADS);
      in.flush_rob = (rob_next[in.flush_thread] - 1 - rng.below(8)) & ((1 << ROB_BITS) - 1);
    end
    if (in.flush_valid) begin
      model.flush(in.flush_thread, in.flush_rob, cycle);
      foreach (resolutions[i]) remove_if_flushed(in, resolutions[i].uop);
      foreach (fills[i]) remove_if_flushed(in, fills[i].uop);
      for (int t = 0; t < THREADS; t++) begin
        foreach (writers[t][i]) remove_if_flushed(in, writers[t][i]);
      end
    end

    // Apply conflict kills found in the last arbitration, and miss kills
    for (int p = 0; p < W; p++) begin
      sched_uop u = rd_stage[p];
      if (u == null || u.state == UOP_REMOVED) continue;
      if ((rd_first[p] && rd_conflict[p]) || (u.spec() & missed) != 0) begin
        in.rd_kill[p] = 1;
        if (rd_first[p] && rd_conflict[p]) group_kill = 1;
      end
    end
    for (int p = 0; p < W; p++) begin
      sched_uop u = ar_stage[p];
      if (u == null || u.state == UOP_REMOVED) continue;
      if (group_kill || (u.spec() & missed) != 0) in.ar_kill[p] = 1;
    end
    for (int p = 0; p < W; p++) begin
      if (in.rd_kill[p]) kill(in, rd_stage[p]);
      if (in.ar_kill[p]) kill(in, ar_stage[p]);
    end

    // Release the micro-ops leaving their read stage
    for (int p = 0; p < W; p++) begin
      sched_uop u = rd_stage[p];
      if (u == null) continue;
      in.rd_entry[p] = u.entry;
      if (u.state == UOP_REMOVED || in.rd_kill[p]) continue;
      if (!u.two_beat || !rd_first[p]) begin
        in.rd_pass[p] = 1;
        model.pass(u);
        if (u.dest_valid && u.cls != CLASS_LOAD) begin
          model.set_sure(u.dest_tag, (u.broadcast_cycle > cycle) ? u.broadcast_cycle : cycle);
        end
        if (u.cls == CLASS_LOAD && u.dest_valid) begin
          sched_load l = new;
          l.uop  = u;
          l.when = u.broadcast_cycle + 3;
          l.hit  = force_miss.exists(u.id) ? 0 : (random_events ? rng.chance(hit_pct) : 1);
          resolutions.push_back(l);
        end
      end
    end

    // Withdraw and miss the sources the kills and misses name
    for (int p = 0; p < W; p++) begin
      for (int a = 0; a < WAKE_AGES; a++) begin
        if (in.withdraw[p][a]) model.withdraw(p, cycle - a - 1);
      end
    end
    if (in.spec_miss != 0) model.miss(in.spec_miss);
    if (in.spec_hit != 0) model.hit(in.spec_hit);

    // Broadcast the fills due now
    begin
      sched_load pending_fills[$];
      foreach (fills[i]) begin
        if (fills[i].when == cycle && !in.fill_valid && fills[i].uop.state != UOP_REMOVED) begin
          in.fill_valid = 1;
          in.fill_tag = fills[i].uop.dest_tag;
          in.fill_thread = fills[i].uop.thread;
          in.fill_rob = fills[i].uop.rob;
          model.set_sure(in.fill_tag, cycle);
        end else if (fills[i].uop.state != UOP_REMOVED) begin
          if (fills[i].when <= cycle) fills[i].when = cycle + 1;
          pending_fills.push_back(fills[i]);
        end
      end
      fills = pending_fills;
    end
  endfunction

  // Mark the arbitration-stage micro-ops that lose their bank ports
  function void decide_conflicts();
    for (int p = 0; p < W; p++) begin
      sched_uop u = ar_stage[p];
      bit guarded;
      ar_conflict[p] = 0;
      if (u == null || u.state != UOP_IN_FLIGHT) continue;
      guarded = guard_seen.exists(u.select_cycle) && guard_seen[u.select_cycle];
      if (conflict_unguarded && !guarded) begin
        ar_conflict[p] = 1;
      end else if (force_conflict.exists(u.id) && force_conflict[u.id]) begin
        ar_conflict[p] = 1;
        force_conflict[u.id] = 0;
      end else if (random_events && rng.chance(conflict_pct)) begin
        ar_conflict[p] = 1;
      end
    end
  endfunction

  // Move the stages on by one cycle
  function void shift_stages(sched_inputs in);
    for (int p = 0; p < W; p++) begin
      sched_uop next_rd = null;
      bit next_first = 0;
      bit next_conflict = 0;
      if (rd_stage[p] != null && rd_stage[p].two_beat && rd_first[p] && !in.rd_kill[p]
          && rd_stage[p].state == UOP_IN_FLIGHT) begin
        next_rd = rd_stage[p];
      end else if (ar_stage[p] != null && !in.ar_kill[p]
                   && ar_stage[p].state == UOP_IN_FLIGHT) begin
        next_rd = ar_stage[p];
        next_first = 1;
        next_conflict = ar_conflict[p];
      end
      rd_stage[p] = next_rd;
      rd_first[p] = next_first;
      rd_conflict[p] = next_conflict;
    end
  endfunction

  // Check dispatch ready against the entries held at the start of the cycle
  function void check_ready();
    int free = IQ_ENTRIES - model.held_by(-1);
    for (int t = 0; t < THREADS; t++) begin
      if (vif.s_disp_ready[t] && (free < W || model.held_by(t) > IQ_THREAD_CAP - W)) begin
        error($sformatf(
              "s_disp_ready[%0d] high with %0d free entries and %0d held by the thread",
              t,
              free,
              model.held_by(
                  t
              )
              ));
      end
    end
  endfunction

  // Run one cycle with the given dispatch group
  task step(sched_inputs in);
    // Finish the last cycle now that its selections are visible
    if (last_in != null) finish_cycle(last_in, cycle - 1);
    guard_seen[cycle] = vif.guard_active;

    // Hold this cycle's group in arbitration, then decide the repair inputs
    for (int p = 0; p < W; p++) begin
      ar_stage[p] = null;
      if (vif.ar_valid[p]) begin
        ar_stage[p] = model.find(int'(vif.ar_thread[p*THREAD_BITS+:THREAD_BITS]),
                                 int'(vif.ar_rob[p*ROB_BITS+:ROB_BITS]));
      end
    end
    check_ready();
    model.snapshot_queued(cycle);
    add_controls(in);
    decide_conflicts();
    if (trace) show(in);
    drive(in);
    #1;
    for (int p = 0; p < W; p++) in.bound[p] = int'(vif.disp_port[p*PORT_BITS+:PORT_BITS]);
    shift_stages(in);
    retire_writers();
    last_in = in;
    @(negedge vif.clk);
    cycle++;
  endtask

  function void show(sched_inputs in);
    for (int p = 0; p < W; p++) begin
      if (ar_stage[p] != null) begin
        $display("  %0d AR %s%s%s", cycle, ar_stage[p].describe(), when(in.ar_kill[p], " ar_kill"),
                 when(ar_conflict[p], " conflict"));
      end
      if (rd_stage[p] != null) begin
        $display("  %0d RD %s%s%s", cycle, rd_stage[p].describe(), when(in.rd_kill[p], " rd_kill"),
                 when(in.rd_pass[p], " rd_pass"));
      end
      if (in.slots[p] != null)
        $display("  %0d dispatch slot %0d %s", cycle, p, in.slots[p].describe());
    end
    if (in.flush_valid)
      $display("  %0d flush t%0d rob 0x%0h", cycle, in.flush_thread, in.flush_rob);
    for (int p = 0; p < W; p++) begin
      for (int a = 0; a < WAKE_AGES; a++) begin
        if (in.withdraw[p][a]) $display("  %0d withdraw lane %0d age %0d", cycle, p, a + 1);
      end
      for (int d = 0; d < CANCEL_SLOTS; d++) begin
        if (in.cancel[p][d]) $display("  %0d cancel lane %0d due in %0d", cycle, p, d);
      end
    end
    if (in.spec_hit != 0 || in.spec_miss != 0)
      $display("  %0d hit %h miss %h", cycle, in.spec_hit, in.spec_miss);
    if (in.fill_valid) $display("  %0d fill broadcast tag %0d", cycle, in.fill_tag);
    if (vif.guard_active || vif.guard_fill_pause || vif.guard_watch_valid != '0) begin
      $display("  %0d guard active %0d pause %0d watch %b", cycle, vif.guard_active,
               vif.guard_fill_pause, vif.guard_watch_valid);
    end
  endfunction

  // Draw a dispatch group for the threads whose ready bit is high
  function sched_inputs random_group();
    sched_inputs in = new;
    int lower_dests[$];
    int lower_threads[$];
    int ready[$];
    for (int t = 0; t < THREADS; t++) begin
      if (vif.s_disp_ready[t]) ready.push_back(t);
    end
    if (ready.size() == 0 || !rng.chance(dispatch_pct)) return in;
    for (int p = 0; p < W; p++) begin
      if (rng.chance(70)) begin
        sched_uop u = random_uop(ready[rng.below(ready.size())], lower_dests, lower_threads);
        in.slots[p] = u;
        if (u.dest_valid) begin
          lower_dests.push_back(u.dest_tag);
          lower_threads.push_back(u.thread);
        end
      end
    end
    return in;
  endfunction

  task idle(int cycles);
    for (int i = 0; i < cycles; i++) begin
      sched_inputs in = new;
      step(in);
    end
  endtask

  // Run until every queued micro-op has left
  task drain(int limit);
    random_events = 0;
    for (int i = 0; i < limit && (model.held_by(-1) > 0 || fills.size() > 0); i++) idle(1);
    idle(4);
    if (model.held_by(-1) > 0) begin
      error($sformatf(
            "%0d micro-ops still queued after %0d cycles of drain", model.held_by(-1), limit));
      foreach (model.live[i]) begin
        if (i < 4)
          $display(
              "  stuck: %s woken %0d%0d",
              model.live[i].describe(),
              model.live[i].woken[0],
              model.live[i].woken[1]
          );
      end
    end
  endtask

  task apply_reset(int cycles);
    vif.rst = 1;
    for (int i = 0; i < cycles; i++) begin
      sched_inputs in = new;
      drive(in);
      @(negedge vif.clk);
      cycle++;
    end
    vif.rst = 0;
    model.reset();
    model.reset_cycle = cycle;
    resolutions.delete();
    fills.delete();
    for (int p = 0; p < W; p++) begin
      ar_stage[p] = null;
      rd_stage[p] = null;
    end
    reset_renamer();
    last_in = null;
    idle(2);
  endtask

  task run_random(int cycles);
    random_events = 1;
    for (int i = 0; i < cycles; i++) step(random_group());
  endtask

  // Dispatch a prepared group once the threads it uses are ready
  task dispatch(sched_inputs in);
    for (int i = 0; i < 20; i++) begin
      bit ok = 1;
      for (int p = 0; p < W; p++) begin
        if (in.slots[p] != null && !vif.s_disp_ready[in.slots[p].thread]) ok = 0;
      end
      if (ok) break;
      idle(1);
    end
    step(in);
  endtask

  // Dispatch micro-ops in order, as many per cycle as there are slots
  task dispatch_all(sched_uop list[$]);
    while (list.size() > 0) begin
      sched_inputs in = new;
      for (int p = 0; p < W && list.size() > 0; p++) in.slots[p] = list.pop_front();
      dispatch(in);
    end
  endtask

  function sched_uop uop_of(int thread, int cls, int source0, int source1, bit ready0, bit ready1);
    sched_uop u = make_uop(thread, cls);
    if (source0 >= 0) set_source(u, 0, source0, ready0);
    if (source1 >= 0) set_source(u, 1, source1, ready1);
    void'(take_dest(u));
    return u;
  endfunction

  function int written(int thread);
    return written_tags[thread][0];
  endfunction

  function void expect_select(sched_uop u, int index, int at, string what);
    if (u.selections.size() <= index) begin
      error($sformatf(
            "%s: %s selected %0d times, expected a selection in cycle %0d",
            what,
            u.describe(),
            u.selections.size(),
            at
            ));
    end else if (u.selections[index] != at) begin
      error(
          $sformatf(
          "%s: %s selected in cycle %0d, expected %0d", what, u.describe(), u.selections[index], at
          ));
    end else begin
      $display("  %s: selected in cycle %0d as expected", what, at);
    end
  endfunction

  function int port_of(int cls);
    for (int p = 0; p < W; p++) begin
      if (model.port_mask(p) & (1 << cls)) return p;
    end
    return -1;
  endfunction

  function int ports_with(int cls);
    int count = 0;
    for (int p = 0; p < W; p++) begin
      if (model.port_mask(p) & (1 << cls)) count++;
    end
    return count;
  endfunction

  task test_binding();
    sched_inputs in = new;
    sched_inputs next = new;
    int alu = ports_with(CLASS_ALU);
    int expected[$];
    int group_count[ISSUE_WIDTH];
    $display("phase: %0d ALU micro-ops in one group, then %0d more", W / 2, W / 2);
    for (int p = 0; p < W / 2; p++) in.slots[p] = uop_of(0, CLASS_ALU, -1, -1, 0, 0);
    for (int p = 0; p < W / 2; p++) next.slots[p] = uop_of(1 % THREADS, CLASS_ALU, -1, -1, 0, 0);

    // Work the expected ports out by hand: fewest queued, lowest index on a tie
    for (int p = 0; p < W; p++) group_count[p] = 0;
    for (int k = 0; k < W; k++) begin
      int best = -1;
      for (int p = 0; p < W; p++) begin
        if (!(model.port_mask(p) & (1 << CLASS_ALU))) continue;
        if (best < 0 || group_count[p] < group_count[best]) best = p;
      end
      group_count[best]++;
      expected.push_back(best);
    end
    dispatch(in);
    step(next);
    idle(6);
    for (int k = 0; k < W / 2; k++) begin
      check_port(in.slots[k], expected[k]);
      check_port(next.slots[k], expected[W/2+k]);
    end
  endtask

  // Flush the micro-op of the last ALU port in its arbitration cycle, then bind
  // a new one in the next cycle
  task test_binding_flush();
    sched_inputs in = new;
    sched_uop load;
    sched_uop victim;
    sched_uop late;
    int alu[$];
    int thread = 1 % THREADS;
    for (int p = 0; p < W; p++) begin
      if (model.port_mask(p) & (1 << CLASS_ALU)) alu.push_back(p);
    end
    if (THREADS < 2 || alu.size() < 2 || alu.size() > W) begin
      error("test needs two threads and two to W ALU ports");
      return;
    end

    // Hold every ALU port but the last with a micro-op waiting for a missing load
    $display("phase: ALU micro-ops waiting on every ALU port but the last");
    load = uop_of(0, CLASS_LOAD, written(0), -1, 1, 0);
    force_miss[load.id] = 1;
    fill_delay = 40;
    in.slots[0] = load;
    dispatch(in);
    in = new;
    for (int k = 0; k < alu.size() - 1; k++)
      in.slots[k] = uop_of(0, CLASS_ALU, load.dest_tag, -1, 0, 0);
    victim = uop_of(thread, CLASS_ALU, -1, -1, 0, 0);
    in.slots[alu.size()-1] = victim;
    dispatch(in);
    idle(1);

    $display("phase: flush the last port's micro-op in its arbitration cycle");
    in = new;
    in.flush_valid = 1;
    in.flush_thread = thread;
    in.flush_rob = (victim.rob - 1) & ((1 << ROB_BITS) - 1);
    step(in);

    // The flushed entry is free from the next cycle, so the last port counts zero
    in = new;
    late = uop_of(0, CLASS_ALU, -1, -1, 0, 0);
    in.slots[0] = late;
    step(in);
    idle(2);
    if (in.bound[0] != alu[alu.size()-1]) begin
      error($sformatf(
            "%s bound to port %0d after the flush, expected %0d",
            late.describe(),
            in.bound[0],
            alu[alu.size()-1]
            ));
    end else begin
      $display("  bound to port %0d as expected", alu[alu.size()-1]);
    end
    fill_delay = 6;
    idle(60);
  endtask

  function void check_port(sched_uop u, int port);
    if (u.port != port || u.selections.size() == 0) begin
      error($sformatf("%s bound to port %0d, expected %0d", u.describe(), u.port, port));
    end else begin
      $display("  %s on port %0d as expected", u.describe(), port);
    end
  endfunction

  // Wake two groups at once with a fill; the older group goes first on every port
  task test_oldest_first();
    sched_inputs in;
    sched_uop load;
    sched_uop first[$];
    sched_uop second[$];
    int alu = ports_with(CLASS_ALU);
    $display("phase: a load that misses, then two groups waiting for its fill");
    in = new;
    load = uop_of(0, CLASS_LOAD, written(0), -1, 1, 0);
    force_miss[load.id] = 1;
    in.slots[0] = load;
    fill_delay = 20;
    dispatch(in);
    idle(2);
    in = new;
    for (int k = 0; k < alu && k < W; k++) begin
      in.slots[k] = uop_of(0, CLASS_ALU, load.dest_tag, -1, 0, 0);
      first.push_back(in.slots[k]);
    end
    dispatch(in);
    in = new;
    for (int k = 0; k < alu && k < W; k++) begin
      in.slots[k] = uop_of(0, CLASS_ALU, load.dest_tag, -1, 0, 0);
      second.push_back(in.slots[k]);
    end
    dispatch(in);
    idle(30);
    foreach (first[k]) begin
      if (first[k].selections.size() == 0 || second[k].selections.size() == 0) begin
        error($sformatf("%s or %s never selected", first[k].describe(), second[k].describe()));
      end else if (first[k].selections[0] >= second[k].selections[0]) begin
        error($sformatf(
              "%s selected in %0d, not before the younger %s in %0d",
              first[k].describe(),
              first[k].selections[0],
              second[k].describe(),
              second[k].selections[0]
              ));
      end else begin
        $display("  port %0d: older selected in %0d, younger in %0d", first[k].port,
                 first[k].selections[0], second[k].selections[0]);
      end
    end
    fill_delay = 6;
  endtask

  // A producer and its dependent in one group; the dependent follows by the latency
  task test_chain(int cls, string what);
    sched_inputs in = new;
    sched_uop producer;
    sched_uop consumer;
    $display("phase: %s producer and an ALU dependent in one group", what);
    producer = uop_of(0, cls, written(0), -1, 1, 0);
    consumer = uop_of(0, CLASS_ALU, -1, -1, 0, 0);
    set_source(consumer, 0, producer.dest_tag, 1);
    in.slots[0] = producer;
    in.slots[1] = consumer;
    dispatch(in);
    idle(12);
    if (producer.selections.size() == 0) begin
      error($sformatf("%s never selected", producer.describe()));
    end else begin
      expect_select(consumer, 0, producer.selections[0] + producer.latency(), $sformatf(
                    "%s dependent", what));
    end
  endtask

  // Kill an ALU producer in its read stage while a MUL dependent waits behind older MULs
  task test_withdraw();
    sched_inputs in = new;
    sched_uop producer;
    sched_uop older[$];
    sched_uop consumer;
    int mul = port_of(CLASS_MUL);
    $display("phase: withdraw a wakeup in the cycle its consumer would be selected");
    if (ports_with(CLASS_MUL) != 1 || (model.port_mask(mul) & (1 << CLASS_ALU))) begin
      error("test needs a single multiply-only port");
      return;
    end
    producer = uop_of(0, CLASS_ALU, written(0), -1, 1, 0);
    in.slots[0] = producer;
    for (int k = 1; k <= 2; k++) begin
      in.slots[k] = uop_of(0, CLASS_MUL, written(0), -1, 1, 0);
      older.push_back(in.slots[k]);
    end
    consumer = uop_of(0, CLASS_MUL, producer.dest_tag, -1, 0, 0);
    in.slots[3] = consumer;
    force_conflict[producer.id] = 1;
    dispatch(in);
    idle(14);
    if (producer.selections.size() < 2) begin
      error($sformatf("%s not selected again after its kill", producer.describe()));
    end else begin
      expect_select(consumer, 0, producer.selections[1] + 1, "consumer after the withdrawal");
    end
  endtask

  // Kill a multiply in the cycle its broadcast is due
  task test_cancel();
    sched_inputs in = new;
    sched_uop producer;
    sched_uop consumer;
    $display("phase: gate a multiply broadcast due in its kill cycle");
    producer = uop_of(0, CLASS_MUL, written(0), -1, 1, 0);
    consumer = uop_of(0, CLASS_ALU, producer.dest_tag, -1, 0, 0);
    in.slots[0] = producer;
    in.slots[1] = consumer;
    force_conflict[producer.id] = 1;
    dispatch(in);
    idle(16);
    if (producer.selections.size() < 2) begin
      error($sformatf("%s not selected again after its kill", producer.describe()));
    end else begin
      expect_select(consumer, 0, producer.selections[1] + LAT_MUL,
                    "consumer of the killed multiply");
    end
  endtask

  // A load, its dependent and a second-level dependent, then a hit or a miss
  task test_load(bit hit);
    sched_uop load;
    sched_uop first;
    sched_uop second;
    $display("phase: load %s with two levels of dependents", hit ? "hit" : "miss");
    load   = uop_of(0, CLASS_LOAD, written(0), -1, 1, 0);
    first  = uop_of(0, CLASS_ALU, load.dest_tag, -1, 0, 0);
    second = uop_of(0, CLASS_ALU, first.dest_tag, -1, 0, 0);
    if (!hit) force_miss[load.id] = 1;
    fill_delay = 10;
    dispatch_all('{load, first, second});
    idle(30);
    if (load.selections.size() == 0) begin
      error($sformatf("%s never selected", load.describe()));
      return;
    end
    expect_select(first, 0, load.selections[0] + LAT_LOAD, "load dependent");
    expect_select(second, 0, load.selections[0] + LAT_LOAD + LAT_ALU, "second-level dependent");
    if (hit) begin
      if (first.selections.size() != 1 || second.selections.size() != 1) begin
        error("a dependent of a load that hit was selected again");
      end
    end else begin
      int fill = load.broadcast_cycle + 3 + fill_delay;
      expect_select(first, 1, fill + 1, "load dependent after the fill");
      expect_select(second, 1, fill + 1 + LAT_ALU, "second-level dependent after the fill");
    end
    fill_delay = 6;
  endtask

  // A source naming a lower slot's destination waits whatever its ready bit
  task test_same_group();
    sched_inputs in = new;
    sched_uop producer;
    sched_uop consumer;
    $display("phase: a source naming a lower slot's destination, ready bit set");
    producer = uop_of(0, CLASS_MUL, written(0), -1, 1, 0);
    consumer = uop_of(0, CLASS_ALU, -1, -1, 0, 0);
    set_source(consumer, 0, producer.dest_tag, 1);
    in.slots[0] = producer;
    in.slots[1] = consumer;
    dispatch(in);
    idle(12);
    if (producer.selections.size() == 0) error("producer never selected");
    else expect_select(consumer, 0, producer.selections[0] + LAT_MUL, "same-group consumer");
  endtask

  // Every thread's micro-ops lose their bank ports unless selected by a guard
  //
  // Only guarded micro-ops get through, and every thread asks for a guard
  // after the same kills, so each round of guards serves all threads in turn.
  // The run prints the active cycles of each guard and the idle cycles
  // between guards, and the progress checker holds every wait to the bound.
  task test_guard_turns();
    sched_uop list[$];
    string line = "";
    int gap = (2 * GUARD_KILLS - 1 < GUARD_WAIT) ? 2 * GUARD_KILLS - 1 : GUARD_WAIT;
    int run_length = 0;
    int idle_run = 0;
    int lengths[$];
    int gaps[$];
    int passed = 0;
    int total;
    bit was_active = 0;
    string text;
    $display("phase: four ready ALU micro-ops per thread, killed unless guarded");
    for (int k = 0; k < 4; k++) begin
      for (int t = 0; t < THREADS; t++) list.push_back(uop_of(t, CLASS_ALU, written(t), -1, 1, 0));
    end
    total = list.size();
    conflict_unguarded = 1;
    dispatch_all(list);
    for (int i = 0; i < 100 * THREADS && passed < total; i++) begin
      bit active = vif.guard_active;
      idle(1);

      // rd_pass now shows what the testbench drove in the cycle just sampled
      if (vif.rd_pass != '0 && active) passed++;
      if (active) begin
        if (!was_active && lengths.size() > 0) gaps.push_back(idle_run);
        run_length++;
        idle_run = 0;
      end else begin
        if (was_active) lengths.push_back(run_length);
        run_length = 0;
        idle_run++;
      end
      was_active = active;
      line = {line, active ? ((vif.rd_pass != '0) ? "P" : "1") : ((vif.rd_pass != '0) ? "p" : ".")};
      if (line.len() == 100) begin
        $display("  guard %s", line);
        line = "";
      end
    end
    if (line.len() > 0) $display("  guard %s", line);
    conflict_unguarded = 0;

    // Report and check the guard timing
    text = "";
    foreach (lengths[i]) text = {text, $sformatf(" %0d", lengths[i])};
    $display("  active cycles of each guard:%s", text);
    text = "";
    foreach (gaps[i]) text = {text, $sformatf(" %0d", gaps[i])};
    $display("  idle cycles between guards:%s", text);
    if (passed < total)
      error($sformatf("%0d of %0d micro-ops passed under a guard", passed, total));
    foreach (lengths[i]) begin
      if (lengths[i] > SPAN)
        error($sformatf("guard %0d active for %0d cycles, SPAN is %0d", i, lengths[i], SPAN));
    end

    // A waiting request starts its guard after one idle cycle, and a thread
    // asks again only after its kills, which take longer
    foreach (gaps[i]) begin
      string text = $sformatf("%0d idle cycles between guards %0d and %0d", gaps[i], i, i + 1);
      if (gaps[i] != 1 && gaps[i] < gap) error({text, " while requests waited"});
    end
    drain(200);
  endtask

  function void set_mix(string name);
    dispatch_pct = 60;
    dependent_pct = 40;
    ready_bit_pct = 70;
    same_group_pct = 15;
    conflict_pct = 4;
    hit_pct = 85;
    flush_pct = 2;
    if (name == "random_heavy") begin
      dispatch_pct = 90;
      dependent_pct = 60;
      conflict_pct = 10;
      hit_pct = 60;
      flush_pct = 4;
    end
  endfunction

  task run();
    int cycles = 3000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "amber";
    void'($value$plusargs("cycles=%d", cycles));
    trace = $test$plusargs("trace");
    rng   = new({test_name, "/", seed_name});
    set_mix(test_name);
    $display("pyr_sched test %s seed %s: T=%0d W=%0d IQ=%0d/%0d LAT=%0d/%0d/%0d PORTS=%o",
             test_name, seed_name, THREADS, W, IQ_ENTRIES, IQ_THREAD_CAP, LAT_ALU, LAT_MUL,
             LAT_LOAD, PORT_CLASSES);

    @(negedge vif.clk);
    $display("phase: reset");
    apply_reset(4);

    case (test_name)
      "random", "random_heavy": begin
        $display("phase: %0d random cycles", cycles / 2);
        run_random(cycles / 2);
        $display("phase: reset in mid-traffic");
        apply_reset(3);
        $display("phase: %0d random cycles", cycles / 2);
        run_random(cycles / 2);
        $display("phase: drain");
        drain(600);
      end
      "binding": test_binding();
      "binding_flush": test_binding_flush();
      "oldest_first": test_oldest_first();
      "alu_chain": test_chain(CLASS_ALU, "ALU");
      "mul_chain": test_chain(CLASS_MUL, "multiply");
      "load_hit": test_load(1);
      "load_miss": test_load(0);
      "withdraw": test_withdraw();
      "cancel": test_cancel();
      "same_group": test_same_group();
      "guard_turns": test_guard_turns();
      default: error($sformatf("unknown test %s", test_name));
    endcase
    idle(2);

    if (removed_slot_bindings > 0) begin
      $display("note: %0d bindings counted a lower slot removed by the same cycle's flush",
               removed_slot_bindings);
    end
    if (flush_drops > 0) begin
      $display("note: %0d selections of the flush cycle removed by that flush", flush_drops);
    end
    if (late_bindings > 0) begin
      error($sformatf(
            "%0d bindings counted entries removed by the last cycle's flush", late_bindings));
    end
    errors += model.errors;
    if (errors == 0) begin
      $display("PASS pyr_sched %s %s (%0d cycles)", test_name, seed_name, cycle);
    end else begin
      $display("FAIL pyr_sched %s %s: %0d errors", test_name, seed_name, errors);
    end
    $finish;
  endtask
endclass

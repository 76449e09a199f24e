// Directed test helpers

// One valid issue port, completion lane or fill seen at the ports
class pyr_port_event;
  int cycle;
  int index;
  int thread;
  int rob;
  int tag;
endclass

class pyr_test_directed extends pyr_test_base;
  localparam int ALU = 0;
  localparam int MUL = 1;
  localparam int LOAD = 2;

  // A fill's tag is broadcast this many cycles before its write
  localparam int FILL_LEAD = 4;

  // Destination bank for make() that takes the next free tag of any bank
  localparam int ANY_BANK = -1;

  pyr_port_event issue_log[$];
  pyr_port_event completion_log[$];
  pyr_port_event fill_log[$];

  // Print the event counts of every cycle with +trace
  bit trace;

  // Registers below source_regs are renamed only by bank_sources()
  int source_regs;
  int dest_next[];

  // Source tags handed out by bank_sources(), never remapped afterwards
  bit reserved[int];

  function new(pyr_tb_env env);
    super.new(env);
    source_regs = env.rename.arch_regs / 2;
    dest_next   = new[cfg.threads];
    foreach (dest_next[t]) dest_next[t] = source_regs;
    trace = $test$plusargs("trace");
  endfunction

  virtual task body();
  endtask

  virtual task run();
    env.loads.hit_percent = 100;
    traffic(0);
    random_flushes(0);
    fork
      monitor();
    join_none
    body();
    phase($sformatf("scenario done, %0d errors so far", env.error_count()));
  endtask

  // Port monitor
  local task monitor();
    forever begin
      @(env.cycle_end);
      record();
    end
  endtask

  local function pyr_port_event port_event(int index, int thread, int rob, int tag);
    pyr_port_event e = new();
    e.cycle = env.cycle;
    e.index = index;
    e.thread = thread;
    e.rob = rob;
    e.tag = tag;
    return e;
  endfunction

  local function void record();
    pyr_perf_sample events = env.perf_now;
    for (int p = 0; p < cfg.issue_width; p++) begin
      if (env.issue_valid[p])
        issue_log.push_back(port_event(
                            p, env.issue_thread[p], env.issue_rob[p], env.issue_dest_tag[p]));
    end
    for (int lane = 0; lane <= 2 * cfg.issue_width; lane++) begin
      if (env.cmpl_valid[lane])
        completion_log.push_back(port_event(lane, env.cmpl_thread[lane], env.cmpl_rob[lane], -1));
    end
    if (!env.rst_now && env.after_reset != 1 && env.vif.fill_valid && env.fill_ready)
      fill_log.push_back(
          port_event(0, int'(env.vif.fill_thread), int'(env.vif.fill_rob), int'(env.vif.fill_tag)));

    // Add the event counts to the environment's trace
    if (trace && events.selected + events.kill_read + events.kill_write + events.kill_group +
        events.kill_miss + events.guard > 0)
      $display(
          "[trace] %0d events of %0d: selected %0d, kills read %0d write %0d group %0d miss %0d%s",
          env.cycle,
          env.cycle - 1,
          events.selected,
          events.kill_read,
          events.kill_write,
          events.kill_group,
          events.kill_miss,
          (events.guard != 0) ? ", guard" : ""
      );
  endfunction

  // Issue port queries
  function int issue_count(int thread, int rob, int from, int to);
    int count = 0;
    foreach (issue_log[i]) begin
      if (issue_log[i].cycle >= from && issue_log[i].cycle <= to &&
          issue_log[i].thread == thread && issue_log[i].rob == rob)
        count++;
    end
    return count;
  endfunction

  function bit issued_at(pyr_uop u, int cycle);
    return issue_count(u.thread, u.rob, cycle, cycle) > 0;
  endfunction

  function bit port_quiet(int port, int cycle);
    foreach (issue_log[i]) begin
      if (issue_log[i].cycle == cycle && issue_log[i].index == port) return 0;
    end
    return 1;
  endfunction

  function int issues_in(int cycle);
    int count = 0;
    foreach (issue_log[i]) if (issue_log[i].cycle == cycle) count++;
    return count;
  endfunction

  function bit lane_valid(int lane, int cycle);
    foreach (completion_log[i]) begin
      if (completion_log[i].cycle == cycle && completion_log[i].index == lane) return 1;
    end
    return 0;
  endfunction

  // First fill taken for a load after it issued, -1 if none
  function int fill_cycle(pyr_uop load);
    foreach (fill_log[i]) begin
      if (fill_log[i].thread == load.thread && fill_log[i].rob == load.rob &&
          fill_log[i].cycle > load.issue_cycle)
        return fill_log[i].cycle;
    end
    return -1;
  endfunction

  // Cycles from taking a fill to writing it: claim in the next cycle, then
  // 4 + LAT_MAX, plus one on builds with two-beat reads
  function int fill_lag();
    return 5 + cfg.lat_max() + ((cfg.read_ports == 1) ? 1 : 0);
  endfunction

  // Write cycle of a missed load, seen as its completion on the fill lane
  function int fill_write_cycle(pyr_uop load);
    if (!load.completed || load.complete_lane != 2 * cfg.issue_width) return -1;
    return load.complete_cycle - 1;
  endfunction

  // Events that happened in cycles from..to, each reported one cycle later
  function int events(string kind, int from, int to);
    int sum = 0;
    for (int c = from; c <= to; c++) begin
      pyr_perf_sample sample = perf_at(c + 1);
      case (kind)
        "selected": sum += sample.selected;
        "read": sum += sample.kill_read;
        "write": sum += sample.kill_write;
        "group": sum += sample.kill_group;
        "miss": sum += sample.kill_miss;
        "kills": sum += sample.kill_read + sample.kill_write + sample.kill_group + sample.kill_miss;
        "guard": sum += sample.guard;
        default: fail($sformatf("unknown event kind %s", kind));
      endcase
    end
    return sum;
  endfunction

  // Outcome
  function void expect_that(bit condition, string text);
    if (condition) $display("[test] cycle %0d: ok: %s", env.cycle, text);
    else fail(text);
  endfunction

  // A scenario that did not happen fails too, so a test cannot pass vacuously
  function void reached(bit condition, string text);
    if (condition) $display("[test] cycle %0d: reached: %s", env.cycle, text);
    else fail({"scenario not reached: ", text});
  endfunction

  function string where(pyr_uop u);
    if (!u.issued) return $sformatf("t%0d rob 0x%0h never issued", u.thread, u.rob);
    return $sformatf(
        "t%0d rob 0x%0h issued at %0d on port %0d, completed at %0d on lane %0d",
        u.thread,
        u.rob,
        u.issue_cycle,
        u.issue_port,
        u.complete_cycle,
        u.complete_lane
    );
  endfunction

  // Issue ports of a class, lowest first
  function void class_ports(int cls, output int ports[$]);
    ports = {};
    for (int p = 0; p < cfg.issue_width; p++) if (cfg.port_mask[p][cls]) ports.push_back(p);
  endfunction

  // Port binding of a group dispatched into an empty queue
  function void bind_ports(pyr_uop group[$], output int ports[$]);
    int queued[8];
    ports = {};
    foreach (queued[p]) queued[p] = 0;
    foreach (group[i]) begin
      int best = -1;
      for (int p = 0; p < cfg.issue_width; p++) begin
        if (cfg.port_mask[p][group[i].cls] && (best < 0 || queued[p] < queued[best])) best = p;
      end
      queued[best]++;
      ports.push_back(best);
    end
  endfunction

  // Micro-ops on explicit source tags
  function int next_dest_arch(int thread);
    int arch = dest_next[thread];
    dest_next[thread] = (arch + 1 < env.rename.arch_regs) ? arch + 1 : source_regs;
    return arch;
  endfunction

  function pyr_uop make(int thread, int cls, int src0 = -1, int src1 = -1,
                        int dest_bank = ANY_BANK);
    int tag = -1;
    if (dest_bank >= 0) begin
      tag = free_tag(dest_bank);
      if (tag < 0) fail($sformatf("no free tag in bank %0d", dest_bank));
    end
    return uop_tags(thread, cls, src0, src1, next_dest_arch(thread), tag);
  endfunction

  function pyr_uop make_load(int thread, int src0, int src1, int dest_bank, bit hit,
                             int fill_delay = 0);
    pyr_uop u = make(thread, LOAD, src0, src1, dest_bank);
    if (u != null) force_load(thread, u.rob, hit, fill_delay);
    return u;
  endfunction

  // Written tags of one thread in one bank, held by its source registers
  //
  // Source registers of the thread are remapped into the bank until it holds
  // enough. Tags handed out are reserved, so a later call never moves them.
  task bank_sources(int thread, int bank, int count, output int tags[$]);
    for (int round = 0; round < 4; round++) begin
      pyr_uop group[$];
      int need;
      tags = {};

      // Collect what the bank holds already
      for (int a = 0; a < source_regs; a++) begin
        int tag = tag_of(thread, a);
        if (tag >= 0 && cfg.bank(tag) == bank && env.rename.tag_ready(tag)) tags.push_back(tag);
      end
      if (tags.size() >= count) break;

      // Remap source registers from other banks
      need = count - tags.size();
      for (int a = 0; a < source_regs && need > 0; a++) begin
        int tag = tag_of(thread, a);
        if (tag >= 0 && (cfg.bank(tag) == bank || reserved.exists(tag))) continue;
        if (free_tag(bank) < 0) break;
        group.push_back(uop_tags(thread, ALU, -1, -1, a, free_tag(bank)));
        need--;
        if (group.size() == cfg.issue_width) begin
          dispatch(group);
          group = {};
        end
      end
      if (group.size() > 0) dispatch(group);
      settle($sformatf("writing bank %0d for thread %0d", bank, thread));
    end
    if (tags.size() < count) begin
      fail($sformatf(
           "thread %0d holds %0d written tags in bank %0d, %0d needed",
           thread,
           tags.size(),
           bank,
           count
           ));
      return;
    end
    tags.shuffle();
    while (tags.size() > count) void'(tags.pop_back());
    foreach (tags[i]) reserved[tags[i]] = 1;
  endtask

  // List micro-ops still in flight
  function void dump_outstanding(int limit = 16);
    int shown = 0;
    foreach (env.rename.rob_list[t]) begin
      foreach (env.rename.rob_list[t][i]) begin
        pyr_uop u = env.rename.rob_list[t][i];
        if (u.completed || shown >= limit) continue;
        shown++;
        $display("[test] in flight: %s, dispatched at %0d, %s", u.describe(), u.dispatch_cycle,
                 u.issued ? $sformatf("issued at %0d", u.issue_cycle) : "not issued");
      end
    end
  endfunction

  // Wait until every micro-op has completed and the pipeline is empty
  task settle(string what, int limit = 1500);
    int start = now();
    while (env.rename.in_rob() > 0 || env.groups.size() > 0 || env.loads.pending() > 0) begin
      if (now() - start > limit) begin
        dump_outstanding();
        env.fail_now($sformatf(
                     "%s: hang, %0d micro-ops still in flight after %0d cycles",
                     what,
                     env.rename.in_rob(),
                     limit
                     ));
        return;
      end
      wait_cycles(1);
    end
    wait_cycles(cfg.lat_max() + 8);
    env.loads.rules.delete();
  endtask

  // Colliding traffic
  //
  // Every micro-op reads two distinct tags of its own thread in one bank. A
  // group fills every issue port with the first class its mask carries.
  int flood_tags[8][$];
  int flood_threads[$];
  pyr_uop gates[8];
  bit flooding;
  bit flood_running;
  int flood_groups;

  function pyr_uop flood_uop(int thread, int cls, bit gated);
    int first = $urandom_range(flood_tags[thread].size() - 1);
    int second;
    int source;
    do second = $urandom_range(flood_tags[thread].size() - 1); while (second == first);
    source = gated ? gates[thread].dest_tag : flood_tags[thread][first];
    if (cls == LOAD) return make_load(thread, source, flood_tags[thread][second], ANY_BANK, 1);
    return make(thread, cls, source, flood_tags[thread][second]);
  endfunction

  function int port_class(int port);
    for (int cls = 0; cls < 3; cls++) if (cfg.port_mask[port][cls]) return cls;
    return ALU;
  endfunction

  function void flood_group(output pyr_uop group[$], input bit gated = 0);
    group = {};
    for (int slot = 0; slot < cfg.issue_width; slot++)
    group.push_back(flood_uop(flood_threads[slot%flood_threads.size()], port_class(slot), gated));
  endfunction

  // Queue gated colliders of every thread but the victim
  //
  // Each thread's colliders wait on a load of its own that misses, so they
  // turn ready together with the victim's micro-ops when the fills arrive.
  task collide_prepare(int bank, int victim, int old_groups = 5);
    pyr_uop group[$];
    int select;
    flood_threads = {};
    for (int t = 0; t < cfg.threads; t++) begin
      bank_sources(t, bank, 4, flood_tags[t]);
      if (t != victim) flood_threads.push_back(t);
    end
    for (int t = 0; t < cfg.threads; t++) begin
      gates[t] = make_load(t, -1, -1, ANY_BANK, 0, 24);
      group.push_back(gates[t]);
    end
    phase($sformatf(
          "gate loads miss; colliders of %0d threads read bank %0d", flood_threads.size(), bank));
    dispatch(group);
    select = now() + 1;
    wait_until(select + cfg.lat_load + 4);
    for (int i = 0; i < old_groups; i++) begin
      flood_group(group, 1);
      dispatch(group);
    end
  endtask

  // Start younger colliders once the victim's gate fill is taken
  task collide_start(int victim);
    while (fill_cycle(
        gates[victim]
    ) < 0 && now() < gates[victim].dispatch_cycle + 400)
      wait_cycles(1);
    start_flood();
  endtask

  function bit flood_ready();
    foreach (flood_threads[i]) if (!env.ready[flood_threads[i]]) return 0;
    return 1;
  endfunction

  // Dispatch colliding groups until flooding is cleared
  task flood();
    flood_running = 1;
    while (flooding) begin
      pyr_uop group[$];
      if (!flood_ready() || env.groups.size() > 0) begin
        wait_cycles(1);
        continue;
      end
      flood_group(group, 0);
      dispatch(group);
      flood_groups++;
    end
    flood_running = 0;
  endtask

  task start_flood();
    flooding = 1;
    fork
      flood();
    join_none
  endtask

  task stop_flood(int limit = 500);
    int start = now();
    flooding = 0;
    while (flood_running) begin
      if (now() - start > limit) begin
        dump_outstanding();
        env.fail_now($sformatf("colliding group not dispatched for %0d cycles", limit));
        return;
      end
      wait_cycles(1);
    end
  endtask

  // PROGRESS_BOUND, from Pyracantha-RF interface, section Progress
  function int progress_bound();
    int two_beat = (cfg.read_ports == 1) ? 1 : 0;
    int lat_min = cfg.lat_alu;
    int drain;
    int span;
    int gap;
    int turns;
    if (cfg.lat_mul < lat_min) lat_min = cfg.lat_mul;
    if (cfg.lat_load < lat_min) lat_min = cfg.lat_load;
    drain = cfg.lat_max() - lat_min + two_beat + 1;
    span  = ((drain > 2) ? drain : 2) + 3 + two_beat;
    gap   = (cfg.guard_wait < 2 * cfg.guard_kills - 1) ? cfg.guard_wait : 2 * cfg.guard_kills - 1;
    turns = (cfg.guard_wait + cfg.threads) / gap + 1;
    if (cfg.guard_wait / gap + 2 < turns) turns = cfg.guard_wait / gap + 2;
    return 2 + cfg.guard_wait + cfg.threads + span + (cfg.threads - 1) * turns * span;
  endfunction

  // A random bank other than the one given
  function int other_bank(int avoid);
    int bank;
    do bank = $urandom_range(cfg.banks - 1); while (bank == avoid);
    return bank;
  endfunction
endclass

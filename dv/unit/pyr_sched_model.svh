// Wakeup and select reference

typedef enum int {
  UOP_WAITING,
  UOP_IN_FLIGHT,
  UOP_DONE,
  UOP_REMOVED
} sched_state_e;

// Micro-op as the scheduler sees it
class sched_uop;
  int id;
  int thread;
  int rob;
  int opcode;
  int cls;
  bit src_valid[2];
  int src_tag[2];
  bit src_ready[2];
  bit dest_valid;
  int dest_tag;

  int port;
  int removed_cycle;
  bit removed_waiting;
  int entry;
  bit two_beat;
  int age;
  int dispatch_cycle;
  sched_state_e state;
  int selectable_from;
  int select_cycle;
  int selections[$];

  // Source wakeup records
  bit woken[2];
  int woken_lane[2];
  int woken_cycle[2];
  int ready_cycle[2];
  bit [63:0] src_spec[2];

  // Load resolution
  bit [63:0] own_bit;
  int broadcast_cycle;

  function int latency();
    case (cls)
      CLASS_MUL: return LAT_MUL;
      CLASS_LOAD: return LAT_LOAD;
      default: return LAT_ALU;
    endcase
  endfunction

  function bit [63:0] spec();
    return src_spec[0] | src_spec[1];
  endfunction

  function bit ready_at(int cycle);
    for (int s = 0; s < 2; s++) begin
      if (src_valid[s] && !(woken[s] && ready_cycle[s] <= cycle)) return 0;
    end
    return 1;
  endfunction

  function string describe();
    return $sformatf(
        "uop %0d t%0d rob 0x%0h cls %0d port %0d src %s%0d/%s%0d dest %s%0d",
        id,
        thread,
        rob,
        cls,
        port,
        src_valid[0] ? "" : "-",
        src_tag[0],
        src_valid[1] ? "" : "-",
        src_tag[1],
        dest_valid ? "" : "-",
        dest_tag
    );
  endfunction
endclass

// Broadcast waiting for its cycle
class sched_bcast;
  int lane;
  int due;
  int tag;
  bit [63:0] spec;
  bit [63:0] own_bit;
  sched_uop owner;
endclass

// Reference of the queue, wakeup and select
class sched_model;
  int errors;
  string first_error;
  int guard_cycles[int];

  sched_uop live[$];
  sched_bcast pending[$];
  int sure_from[PREGS];
  bit record_valid[PREGS];
  int record_lane[PREGS];
  int record_cycle[PREGS];
  bit [63:0] record_spec[PREGS];
  int blocked_until[ISSUE_WIDTH];
  int maybe_blocked[ISSUE_WIDTH];
  int last_flush = -1;
  int result_cycles[ISSUE_WIDTH][$];
  int maybe_cycles[ISSUE_WIDTH][$];
  int queued_start[ISSUE_WIDTH];
  int queued_late[ISSUE_WIDTH];
  int next_age;
  int reset_cycle;

  function new();
    reset();
  endfunction

  function void reset();
    live.delete();
    pending.delete();
    for (int t = 0; t < PREGS; t++) begin
      sure_from[t] = -1;
      record_valid[t] = 0;
    end
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      blocked_until[p] = -1;
      maybe_blocked[p] = -1;
      result_cycles[p].delete();
      maybe_cycles[p].delete();
      queued_start[p] = 0;
    end
  endfunction

  function void error(int cycle, string text);
    errors++;
    if (first_error == "") first_error = $sformatf("cycle %0d: %s", cycle, text);
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function bit rob_younger(int a, int b);
    int mask = (1 << (ROB_BITS - 1)) - 1;
    if (a[ROB_BITS-1] == b[ROB_BITS-1]) return (a & mask) > (b & mask);
    return (a & mask) < (b & mask);
  endfunction

  function int port_mask(int p);
    return int'(PORT_CLASSES[p*MASK_BITS+:MASK_BITS]);
  endfunction

  // A port with several classes can hold results of different latencies
  function bit mixed(int port);
    int mask = port_mask(port);
    return (mask & (mask - 1)) != 0;
  endfunction

  function int load_index(int port);
    int index = 0;
    for (int p = 0; p < port; p++) begin
      if (port_mask(p) & (1 << MASK_LOAD)) index++;
    end
    return index;
  endfunction

  function sched_uop find(int thread, int rob);
    foreach (live[i]) begin
      if (live[i].thread == thread && live[i].rob == rob && live[i].state != UOP_REMOVED
          && live[i].state != UOP_DONE) begin
        return live[i];
      end
    end
    return null;
  endfunction

  // Find a micro-op select may pick in a cycle, which includes one removed by
  // that cycle's flush while it waited
  function sched_uop find_selectable(int thread, int rob, int cycle);
    sched_uop u = find(thread, rob);
    if (u != null) return u;
    foreach (live[i]) begin
      if (live[i].thread == thread && live[i].rob == rob && live[i].state == UOP_REMOVED
          && live[i].removed_waiting && live[i].removed_cycle == cycle) begin
        return live[i];
      end
    end
    return null;
  endfunction

  // Count the entries each port holds, as the binding sees them
  //
  // queued_late also counts the entries of the last cycle's flush, in case
  // their release reaches the count a cycle late.
  function void snapshot_queued(int cycle);
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      queued_start[p] = 0;
      queued_late[p]  = 0;
    end
    foreach (live[i]) begin
      if (live[i].state == UOP_WAITING || live[i].state == UOP_IN_FLIGHT) begin
        queued_start[live[i].port]++;
        queued_late[live[i].port]++;
      end else if (live[i].state == UOP_REMOVED && live[i].removed_cycle == cycle - 1) begin
        queued_late[live[i].port]++;
      end
    end
  endfunction

  function int held_by(int thread);
    int count = 0;
    foreach (live[i]) begin
      if ((live[i].state == UOP_WAITING || live[i].state == UOP_IN_FLIGHT)
          && (thread < 0 || live[i].thread == thread)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Remove the micro-ops of a flush, with the broadcasts of those past their read stage
  //
  // Select in the flush cycle does not see the flush, so entries it removes
  // while they wait stay candidates of that cycle's select.
  function void flush(int thread, int rob, int cycle);
    sched_bcast kept[$];
    last_flush = cycle;
    foreach (live[i]) begin
      if (live[i].thread == thread && rob_younger(
              live[i].rob, rob
          ) && (live[i].state == UOP_WAITING || live[i].state == UOP_IN_FLIGHT)) begin
        if (live[i].state == UOP_IN_FLIGHT) forget_result(live[i]);
        live[i].removed_waiting = live[i].state == UOP_WAITING;
        live[i].state = UOP_REMOVED;
        live[i].removed_cycle = cycle;
      end
    end
    foreach (pending[i]) begin
      sched_uop owner = pending[i].owner;
      if (owner.thread == thread && rob_younger(owner.rob, rob)) owner.state = UOP_REMOVED;
      if (owner.state != UOP_REMOVED) kept.push_back(pending[i]);
    end
    pending = kept;
  endfunction

  // Clear every source and record woken by a lane a number of cycles ago
  function void withdraw(int lane, int cycle);
    foreach (live[i]) begin
      for (int s = 0; s < 2; s++) begin
        if (live[i].woken[s] && live[i].woken_lane[s] == lane
            && live[i].woken_cycle[s] == cycle) begin
          live[i].woken[s] = 0;
          live[i].src_spec[s] = 0;
        end
      end
    end
    for (int t = 0; t < PREGS; t++) begin
      if (record_valid[t] && record_lane[t] == lane && record_cycle[t] == cycle)
        record_valid[t] = 0;
    end
  endfunction

  // Drop a pending broadcast of a lane
  function void cancel(int lane, int due);
    sched_bcast kept[$];
    foreach (pending[i]) begin
      if (!(pending[i].lane == lane && pending[i].due == due)) kept.push_back(pending[i]);
    end
    pending = kept;
  endfunction

  // Apply a load miss to every source, record and pending broadcast
  function void miss(bit [63:0] bits);
    foreach (live[i]) begin
      for (int s = 0; s < 2; s++) begin
        if (live[i].woken[s] && (live[i].src_spec[s] & bits) != 0) begin
          live[i].woken[s] = 0;
          live[i].src_spec[s] = 0;
        end
      end
    end
    for (int t = 0; t < PREGS; t++) begin
      if (record_valid[t] && (record_spec[t] & bits) != 0) record_valid[t] = 0;
    end
  endfunction

  // Apply a load hit, which clears its bit everywhere
  function void hit(bit [63:0] bits);
    foreach (live[i]) begin
      for (int s = 0; s < 2; s++) live[i].src_spec[s] &= ~bits;
    end
    for (int t = 0; t < PREGS; t++) record_spec[t] &= ~bits;
    foreach (pending[i]) pending[i].spec &= ~bits;
  endfunction

  // Wake every waiting source of a tag
  function void broadcast(int lane, int cycle, int tag, bit [63:0] spec);
    foreach (live[i]) begin
      if (live[i].state == UOP_DONE || live[i].state == UOP_REMOVED) continue;
      for (int s = 0; s < 2; s++) begin
        if (live[i].src_valid[s] && !live[i].woken[s] && live[i].src_tag[s] == tag) begin
          live[i].woken[s] = 1;
          live[i].woken_lane[s] = lane;
          live[i].woken_cycle[s] = cycle;
          live[i].ready_cycle[s] = cycle + 1;
          live[i].src_spec[s] = spec;
        end
      end
    end
    record_valid[tag] = 1;
    record_lane[tag]  = lane;
    record_cycle[tag] = cycle;
    record_spec[tag]  = spec;
  endfunction

  // Make the broadcasts due in a cycle
  //
  // A load's own bit joins its broadcast only now, because a hit of the same
  // slot from an older load can come between its select and its broadcast.
  function void broadcasts_due(int cycle);
    sched_bcast kept[$];
    foreach (pending[i]) begin
      if (pending[i].due == cycle) begin
        broadcast(pending[i].lane, cycle, pending[i].tag, pending[i].spec | pending[i].own_bit);
      end else kept.push_back(pending[i]);
    end
    pending = kept;
  endfunction

  // The micro-ops a port may select in a cycle, oldest first
  //
  // A killed micro-op's result cycle may or may not still block its port, so
  // with_killed selects the stricter reading. Entries this cycle's flush
  // removed while they waited are candidates too, because select does not
  // see the flush of its own cycle. Arbitration drops such a selection in
  // the next cycle.
  function void candidates(int port, int cycle, bit with_killed, ref sched_uop list[$],
                           input bit any_result = 0);
    list.delete();
    if (blocked_until[port] >= cycle) return;
    foreach (live[i]) begin
      sched_uop u = live[i];
      bit removed_now = u.state == UOP_REMOVED && u.removed_waiting && u.removed_cycle == cycle;
      if (!(u.state == UOP_WAITING || removed_now)) continue;
      if (u.port != port || u.selectable_from > cycle) continue;
      if (!u.ready_at(cycle)) continue;
      if (!any_result && collides(u, cycle, with_killed)) continue;
      list.push_back(u);
    end
    list.sort(x) with (x.age);
  endfunction

  // Keep two results of one port out of the same cycle
  function bit collides(sched_uop u, int cycle, bit with_killed);
    int result = cycle + 3 + u.latency() + (u.two_beat ? 1 : 0);
    foreach (result_cycles[u.port][i]) begin
      if (result_cycles[u.port][i] == result) return 1;
    end
    if (with_killed) begin
      foreach (maybe_cycles[u.port][i]) begin
        if (maybe_cycles[u.port][i] == result) return 1;
      end
    end
    return 0;
  endfunction

  // Record a selection the design made
  function void select(sched_uop u, int cycle);
    int bcast = cycle + u.latency() - 1 + (u.two_beat ? 1 : 0);
    u.state = UOP_IN_FLIGHT;
    u.select_cycle = cycle;
    u.selections.push_back(cycle);
    if (u.two_beat) blocked_until[u.port] = cycle + 1;
    result_cycles[u.port].push_back(bcast + 4);
    u.broadcast_cycle = bcast;
    u.own_bit = 0;
    if (u.cls == CLASS_LOAD) u.own_bit = own_bit(u.port, bcast);
    if (u.dest_valid) begin
      sched_bcast b = new;
      b.lane = u.port;
      b.due = bcast;
      b.tag = u.dest_tag;
      b.spec = u.spec();
      b.own_bit = u.own_bit;
      b.owner = u;
      pending.push_back(b);
    end
  endfunction

  // Speculation slot of a load: its load port and its broadcast cycle, counted
  // from the first cycle after reset
  function bit [63:0] own_bit(int port, int bcast);
    return 64'd1 << (load_index(port) * SPEC_DEPTH + (bcast - reset_cycle) % SPEC_DEPTH);
  endfunction

  // Return a killed micro-op to the queue
  function void kill(sched_uop u, int cycle);
    u.state = UOP_WAITING;
    u.selectable_from = cycle + 1;
    forget_result(u);
  endfunction

  function void forget_result(sched_uop u);
    int index[$];
    index = result_cycles[u.port].find_first_index(x) with (x == u.broadcast_cycle + 4);
    if (index.size() > 0) begin
      result_cycles[u.port].delete(index[0]);
      maybe_cycles[u.port].push_back(u.broadcast_cycle + 4);
    end
  endfunction

  // Note the result cycle, and for a two-beat read the port's next select,
  // that a selection dropped for the flush of its cycle may still hold
  function void dropped(sched_uop u, int cycle);
    maybe_cycles[u.port].push_back(cycle + 3 + u.latency() + (u.two_beat ? 1 : 0));
    if (u.two_beat) maybe_blocked[u.port] = cycle + 1;
  endfunction

  // Release a micro-op that left its read stage
  function void pass(sched_uop u);
    u.state = UOP_DONE;
  endfunction

  // Forget results that have arrived
  function void age_results(int cycle);
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      int kept[$];
      foreach (result_cycles[p][i]) begin
        if (result_cycles[p][i] >= cycle) kept.push_back(result_cycles[p][i]);
      end
      result_cycles[p] = kept;
      kept.delete();
      foreach (maybe_cycles[p][i]) begin
        if (maybe_cycles[p][i] >= cycle) kept.push_back(maybe_cycles[p][i]);
      end
      maybe_cycles[p] = kept;
    end
  endfunction

  // Bind a new micro-op to the emptiest port of its class
  function int bind_port(int cls, bit late, ref int group_count[ISSUE_WIDTH]);
    int best = -1;
    int count[ISSUE_WIDTH];
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      count[p] = (late ? queued_late[p] : queued_start[p]) + group_count[p];
    end
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      if (!(port_mask(p) & (1 << cls))) continue;
      if (best < 0 || count[p] < count[best]) best = p;
    end
    group_count[best]++;
    return best;
  endfunction

  // Set the sources of a new micro-op, lower slots of its group named in lower_dests
  function void enter(sched_uop u, int cycle, int lower_dests[$]);
    u.age = next_age++;
    u.dispatch_cycle = cycle;
    u.state = UOP_WAITING;
    u.selectable_from = cycle + 1;
    for (int s = 0; s < 2; s++) begin
      int tag = u.src_tag[s];
      bit same_group = 0;
      u.woken[s] = 0;
      u.src_spec[s] = 0;
      if (!u.src_valid[s]) continue;
      foreach (lower_dests[i]) begin
        if (lower_dests[i] == tag) same_group = 1;
      end
      if (same_group) continue;
      if (u.src_ready[s] || is_sure(tag, cycle)) begin
        u.woken[s] = 1;
        u.woken_lane[s] = -1;
        u.woken_cycle[s] = -1;
        u.ready_cycle[s] = cycle + 1;
      end else if (record_valid[tag] && record_cycle[tag] <= cycle) begin
        u.woken[s] = 1;
        u.woken_lane[s] = record_lane[tag];
        u.woken_cycle[s] = record_cycle[tag];
        u.src_spec[s] = record_spec[tag];

        // A broadcast of the dispatch cycle reaches the entry from a register a cycle later
        u.ready_cycle[s] = (record_cycle[tag] == cycle) ? cycle + 2 : cycle + 1;
      end
    end
    live.push_back(u);
  endfunction

  // Clear the readiness of a destination as its new writer enters
  function void claim_dest(int tag);
    sure_from[tag] = 32'h7fff_ffff;
    record_valid[tag] = 0;
  endfunction

  // Mark a tag's value sure to come; dispatch sees it from the next cycle
  function void set_sure(int tag, int cycle);
    if (sure_from[tag] > cycle + 1) sure_from[tag] = cycle + 1;
  endfunction

  function bit is_sure(int tag, int cycle);
    return sure_from[tag] <= cycle;
  endfunction

  // Drop finished micro-ops, keeping removed ones for a cycle
  function void prune(int cycle);
    sched_uop kept[$];
    foreach (live[i]) begin
      if (live[i].state == UOP_WAITING || live[i].state == UOP_IN_FLIGHT
          || (live[i].state == UOP_REMOVED && live[i].removed_cycle >= cycle - 1)) begin
        kept.push_back(live[i]);
      end
    end
    live = kept;
  endfunction
endclass

// Transaction-level reference model

class pyr_ref_uop;
  int unsigned id;
  int thread;
  int rob;
  int opcode;
  int cls;
  bit src_valid[2];
  int src_tag[2];
  bit dest_valid;
  int dest_tag;

  // Source bindings made at dispatch
  pyr_ref_uop producer[2];
  bit [63:0] file_value[2];
  bit file_known[2];
  bit file_reported[2];

  // Progress
  int dispatch_cycle = -1;
  int issue_cycle = -1;
  int port = -1;
  int complete_cycle = -1;
  int complete_lane = -1;
  int remove_cycle = -1;
  bit issued;
  bit completed;
  bit removed;

  // Result and the first cycle it is on a result lane
  bit [63:0] result;
  bit result_known;
  int result_cycle = -1;

  // Load state
  bit [63:0] operand[2];
  bit resolved;
  bit hit;
  bit filled;
  int fill_cycle = -1;

  // Register file write
  bit written;
  int write_cycle = -1;
  int write_lane = -1;

  function string name();
    return $sformatf("uop %0d (thread %0d rob 0x%0h)", id, thread, rob);
  endfunction

  function string state();
    if (removed) return $sformatf("removed at cycle %0d", remove_cycle);
    if (completed)
      return $sformatf("completed at cycle %0d on lane %0d", complete_cycle, complete_lane);
    if (written) return $sformatf("written at cycle %0d on lane %0d", write_cycle, write_lane);
    if (filled) return $sformatf("missed, fill taken at cycle %0d", fill_cycle);
    if (resolved)
      return $sformatf(
          "issued at cycle %0d on port %0d, %s", issue_cycle, port, hit ? "hit" : "missed"
      );
    if (issued) return $sformatf("issued at cycle %0d on port %0d", issue_cycle, port);
    return $sformatf("dispatched at cycle %0d, not issued", dispatch_cycle);
  endfunction

  // Describe where each source of a waiting micro-op gets its value
  function string sources();
    string text = "";
    for (int s = 0; s < 2; s++) begin
      if (!src_valid[s]) continue;
      text = {text, $sformatf(", source %0d tag %0d ", s, src_tag[s])};
      if (issued || producer[s] == null) text = {text, "from the file"};
      else text = {text, "from ", producer[s].name(), " ", producer[s].state()};
    end
    return text;
  endfunction
endclass

class pyr_ref_model;
  int errors;
  int cycle;
  int print_limit = 100;

  // Activity counts
  int dispatched;
  int issued;
  int completed;
  int removed;
  int operands_checked;
  int writes_checked;

  local pyr_tb_cfg cfg;
  local bit [63:0] mask;

  // Last written value of each tag and its pending writer
  local bit [63:0] tag_value[];
  local bit tag_known[];
  local pyr_ref_uop writer[];

  // Micro-ops by thread and ROB id
  local pyr_ref_uop live[int];
  local pyr_ref_uop retired[int];
  local pyr_ref_uop in_flight[$];

  // Producers due on a result lane, by result cycle and port, and fills taken
  // but not yet written, oldest first
  local pyr_ref_uop lane_due[longint];
  local pyr_ref_uop fills_held[$];

  // Flush of the current cycle
  local bit flush_seen;
  local int flush_cycle;
  local int flush_thread;
  local int flush_rob;

  function new(pyr_tb_cfg settings);
    cfg = settings;
    mask = cfg.data_mask();
    tag_value = new[cfg.pregs];
    tag_known = new[cfg.pregs];
    writer = new[cfg.pregs];
    reset();
  endfunction

  function void set_cycle(int now);
    cycle = now;
    check_overdue();
    forget_lanes();
  endfunction

  function void reset();
    live.delete();
    retired.delete();
    in_flight.delete();
    lane_due.delete();
    fills_held.delete();
    foreach (writer[tag]) begin
      writer[tag] = null;
      tag_known[tag] = 0;
      tag_value[tag] = '0;
    end
    flush_seen = 0;
    $display("[ref] cycle %0d: reset, every micro-op removed and every tag unknown", cycle);
  endfunction

  function void dispatch(pyr_uop u);
    pyr_ref_uop r = new();
    int key;
    r.id = u.id;
    r.thread = u.thread;
    r.rob = u.rob;
    r.opcode = u.opcode;
    r.cls = u.cls;
    r.src_valid = u.src_valid;
    r.src_tag = u.src_tag;
    r.dest_valid = u.dest_valid;
    r.dest_tag = u.dest_tag;
    r.dispatch_cycle = cycle;
    key = key_of(r.thread, r.rob);
    dispatched++;

    // Reject malformed stimulus
    if (r.cls < 0 || r.cls > 2) fail($sformatf("%s dispatched with class %0d", r.name(), r.cls));
    if (live.exists(key)) fail({r.name(), " dispatched while ", live[key].name(), " is in flight"});

    // Drop slots removed by this cycle's flush
    if (flush_seen && flush_cycle == cycle && r.thread == flush_thread && cfg.rob_younger(
            r.rob, flush_rob
        )) begin
      r.removed = 1;
      r.remove_cycle = cycle;
      retired[key] = r;
      removed++;
      return;
    end

    // Bind each source to its pending writer or to the tag's written value
    for (int s = 0; s < 2; s++) begin
      int tag = r.src_tag[s];
      pyr_ref_uop producer;
      bit same_group;
      if (!r.src_valid[s]) continue;
      if (tag < 0 || tag >= cfg.pregs) begin
        fail($sformatf("%s source %0d names tag %0d outside the file", r.name(), s, tag));
        r.src_valid[s] = 0;
        continue;
      end
      producer = writer[tag];
      r.producer[s] = producer;
      r.file_value[s] = tag_value[tag];
      r.file_known[s] = tag_known[tag];

      // Accept a ready bit on a source written by a lower slot, because the block ignores it
      same_group = producer != null && producer.dispatch_cycle == cycle;
      if (producer == null && !tag_known[tag]) begin
        fail($sformatf("stimulus: %s source %0d reads unwritten tag %0d", r.name(), s, tag));
        r.file_reported[s] = 1;
      end else if (u.src_ready[s] && producer != null && !same_group) begin
        fail($sformatf(
             "stimulus: %s source %0d marked ready while %s is %s",
             r.name(),
             s,
             producer.name(),
             producer.state()
             ));
      end
    end

    // Claim the destination
    if (r.dest_valid && (r.dest_tag < 0 || r.dest_tag >= cfg.pregs)) begin
      fail($sformatf("%s names destination tag %0d outside the file", r.name(), r.dest_tag));
      r.dest_valid = 0;
    end
    if (r.dest_valid) begin
      pyr_ref_uop previous = writer[r.dest_tag];
      if (previous != null) begin
        fail(
            $sformatf(
            "stimulus: %s reuses tag %0d before %s writes it", r.name(), r.dest_tag, previous.name()
            ));
      end
      writer[r.dest_tag] = r;
    end

    live[key] = r;
  endfunction

  function void issue(int port, int thread, int rob, int opcode, int cls, bit dest_valid,
                      int dest_tag, bit [63:0] op0, bit [63:0] op1);
    pyr_ref_uop r;
    bit [63:0] delivered[2];
    int key = key_of(thread, rob);
    delivered[0] = op0 & mask;
    delivered[1] = op1 & mask;

    // Find the micro-op
    if (!live.exists(key)) begin
      if (retired.exists(key)) begin
        r = retired[key];
        fail($sformatf("%s on issue port %0d after it was %s", r.name(), port, r.state()));
      end else begin
        fail($sformatf(
             "thread %0d rob 0x%0h on issue port %0d was never dispatched", thread, rob, port));
      end
      return;
    end
    r = live[key];
    if (r.issued) begin
      fail($sformatf("%s on issue port %0d again, first %s", r.name(), port, r.state()));
      return;
    end

    // Compare the payload with the dispatch
    if (opcode != (r.opcode & op_mask())) begin
      fail($sformatf(
           "%s issued with opcode 0x%0h, expected 0x%0h", r.name(), opcode, r.opcode & op_mask()));
    end
    if (cls != r.cls) begin
      fail($sformatf("%s issued with class %0d, expected %0d", r.name(), cls, r.cls));
    end
    if (dest_valid != r.dest_valid || (dest_valid && dest_tag != r.dest_tag)) begin
      fail($sformatf(
           "%s issued with destination %0d/%0d, expected %0d/%0d",
           r.name(),
           dest_valid,
           dest_tag,
           r.dest_valid,
           r.dest_tag
           ));
    end
    if (port < 0 || port >= cfg.issue_width) begin
      fail($sformatf("%s issued on port %0d, which does not exist", r.name(), port));
    end else if (!cfg.port_mask[port][r.cls]) begin
      fail($sformatf(
           "%s of class %0d issued on port %0d of mask %0d",
           r.name(),
           r.cls,
           port,
           cfg.port_mask[port]
           ));
    end
    r.issued = 1;
    r.port = port;
    r.issue_cycle = cycle;
    issued++;

    // Check every valid operand against its producer
    for (int s = 0; s < 2; s++) begin
      r.operand[s] = '0;
      if (r.src_valid[s]) r.operand[s] = check_operand(r, s, delivered[s]);
      r.producer[s] = null;
    end

    // Compute the result, or keep the address of a load
    if (r.cls != 2) begin
      r.result = pyr_exec_value(r.cls, r.opcode, r.thread, r.rob, r.id, r.operand[0], r.operand[1],
                                cfg.data_bits);
      r.result_known = 1;
      r.result_cycle = cycle + cfg.latency(r.cls);
    end
    in_flight.push_back(r);

    // Expect its write on the result lane of its port
    if (port >= 0 && port < cfg.issue_width) begin
      lane_due[lane_key(cycle+cfg.latency(r.cls), port)] = r;
    end
  endfunction

  function void load_resolution(int thread, int rob, bit hit);
    pyr_ref_uop r;
    int key = key_of(thread, rob);
    int expected_cycle;

    // Ignore a load the block has removed
    if (!live.exists(key)) begin
      if (retired.exists(key) && retired[key].removed) return;
      fail($sformatf("stimulus: resolution for thread %0d rob 0x%0h, not in flight", thread, rob));
      return;
    end
    r = live[key];
    if (r.cls != 2 || !r.issued || r.resolved) begin
      fail($sformatf("stimulus: resolution for %s of class %0d, %s", r.name(), r.cls, r.state()));
      return;
    end
    expected_cycle = r.issue_cycle + cfg.lat_load - 2;
    if (cycle != expected_cycle) begin
      fail($sformatf("stimulus: resolution for %s, expected at cycle %0d", r.name(), expected_cycle
           ));
    end

    r.resolved = 1;
    r.hit = hit;
    if (hit) begin
      r.result = pyr_load_value(r.operand[0], r.operand[1], r.id, cfg.data_bits);
      r.result_known = 1;
      r.result_cycle = r.issue_cycle + cfg.lat_load;
    end
  endfunction

  function void fill(int thread, int rob, int tag, bit [63:0] data);
    pyr_ref_uop r;
    bit [63:0] expected;
    int key = key_of(thread, rob);

    // Find the missed load
    if (!live.exists(key)) begin
      if (retired.exists(key)) begin
        r = retired[key];
        fail($sformatf("stimulus: fill taken for %s, which was %s", r.name(), r.state()));
      end else begin
        fail($sformatf(
             "stimulus: fill taken for thread %0d rob 0x%0h, never dispatched", thread, rob));
      end
      return;
    end
    r = live[key];
    if (r.cls != 2 || !r.resolved || r.hit || r.filled) begin
      fail($sformatf(
           "stimulus: fill taken for %s of class %0d, %s%s",
           r.name(),
           r.cls,
           r.state(),
           r.filled ? ", already filled" : ""
           ));
      return;
    end
    if (cycle < r.issue_cycle + cfg.lat_load) begin
      fail($sformatf(
           "stimulus: fill for %s taken before cycle %0d", r.name(), r.issue_cycle + cfg.lat_load));
    end

    // Check the tag and the data
    expected = pyr_load_value(r.operand[0], r.operand[1], r.id, cfg.data_bits);
    if (r.dest_valid && tag != r.dest_tag) begin
      fail($sformatf("stimulus: fill for %s has tag %0d, expected %0d", r.name(), tag, r.dest_tag));
    end
    if ((data & mask) != expected) begin
      fail($sformatf(
           "stimulus: fill for %s has data 0x%0h, expected 0x%0h", r.name(), data & mask, expected
           ));
    end

    r.filled = 1;
    r.fill_cycle = cycle;
    r.result = expected;
    r.result_known = 1;
    r.result_cycle = cycle + 1;
    if (r.dest_valid) fills_held.push_back(r);
  endfunction

  // Match one register file write with the producer due on its lane
  //
  // Writes are handed over one cycle late, before that cycle's completions
  // and flush, so a flush seen here was presented in or before the write
  // cycle and must have suppressed the write.
  function void write(int at, pyr_write_seen seen);
    pyr_ref_uop r;
    int width = cfg.issue_width;
    bit [63:0] data = seen.data & mask;
    string what = $sformatf("write at cycle %0d on %s", at, seen.describe());
    string expected;

    // Find the producer
    if (seen.lane < width) r = lane_producer(at, seen.lane);
    else if (seen.lane < 2 * width) r = lane_producer(at - 1, seen.lane - width);
    else r = held_fill();
    if (r == null) begin
      fail({what, ", but no producer is due on that lane", tag_owner(seen.tag)});
      return;
    end
    expected =
        $sformatf(", expected %s to write tag %0d data 0x%0h", r.name(), r.dest_tag, r.result);

    // Reject a producer that may not write
    if (r.removed) begin
      fail({what, ", from ", r.name(), ", which was ", r.state()});
      return;
    end
    if (!r.dest_valid) begin
      fail({what, ", from ", r.name(), ", which has no destination"});
      return;
    end
    if (r.written) begin
      fail($sformatf(
           "%s, from %s, which was written at cycle %0d on lane %0d already",
           what,
           r.name(),
           r.write_cycle,
           r.write_lane
           ));
      return;
    end
    if (r.cls == 2 && seen.lane < 2 * width && !(r.resolved && r.hit)) begin
      fail({what, ", from load ", r.name(), r.resolved ? ", which missed" : ", which has no hit"});
      return;
    end

    // Record the write and compare it
    r.written = 1;
    r.write_cycle = at;
    r.write_lane = seen.lane;
    if (seen.lane == 2 * width) void'(fills_held.pop_front());
    writes_checked++;
    if (seen.tag != r.dest_tag || data != r.result) begin
      fail({what, expected});
    end else if (seen.lane == 2 * width && at < r.fill_cycle + fill_lag()) begin
      fail($sformatf(
           "%s, from %s taken at cycle %0d, earlier than cycle %0d",
           what,
           r.name(),
           r.fill_cycle,
           r.fill_cycle + fill_lag()
           ));
    end else if (!seen.named || seen.thread != r.thread || seen.rob != r.rob) begin
      fail({what, ", expected the completion of ", r.name()});
    end
  endfunction

  function void completion(int lane, int thread, int rob);
    pyr_ref_uop r;
    int width = cfg.issue_width;
    int key = key_of(thread, rob);
    int direct_cycle;
    int errors_before = errors;

    // Find the micro-op
    if (!live.exists(key)) begin
      if (retired.exists(key)) begin
        r = retired[key];
        fail($sformatf("%s completes on lane %0d after it was %s", r.name(), lane, r.state()));
      end else begin
        fail($sformatf(
             "thread %0d rob 0x%0h completes on lane %0d, never dispatched", thread, rob, lane));
      end
      return;
    end
    r = live[key];
    direct_cycle = r.issue_cycle + cfg.latency(r.cls) + 1;

    // Check the lane and the cycle
    if (!r.issued) begin
      fail($sformatf("%s completes on lane %0d before it issued", r.name(), lane));
    end else if (r.cls == 2 && !r.resolved) begin
      fail($sformatf("%s completes on lane %0d before its resolution", r.name(), lane));
    end else if (r.cls == 2 && !r.hit) begin
      if (lane != 2 * width) begin
        fail($sformatf("missed load %s completes on lane %0d, not the fill lane", r.name(), lane));
      end else if (!r.filled) begin
        fail($sformatf("missed load %s completes before its fill", r.name()));
      end else if (cycle < r.fill_cycle + fill_lag() + 1) begin
        fail($sformatf(
             "missed load %s completes too soon after its fill at cycle %0d", r.name(), r.fill_cycle
             ));
      end
    end else if (lane == r.port) begin
      if (cycle != direct_cycle) begin
        fail($sformatf(
             "%s completes on lane %0d, expected at cycle %0d", r.name(), lane, direct_cycle));
      end
    end else if (lane == width + r.port && r.dest_valid) begin
      if (cycle != direct_cycle + 1) begin
        fail(
            $sformatf(
            "%s completes on hold lane %0d, expected at cycle %0d", r.name(), lane, direct_cycle + 1
            ));
      end
    end else begin
      fail($sformatf("%s from port %0d completes on lane %0d", r.name(), r.port, lane));
    end

    // Check the write this completion reports
    if (r.dest_valid && errors == errors_before &&
        !(r.written && r.write_lane == lane && r.write_cycle == cycle - 1)) begin
      if (r.written) begin
        fail($sformatf(
             "%s completes on lane %0d, but was written at cycle %0d on lane %0d",
             r.name(),
             lane,
             r.write_cycle,
             r.write_lane
             ));
      end else begin
        fail($sformatf(
             "%s completes on lane %0d with no write of tag %0d in the cycle before",
             r.name(),
             lane,
             r.dest_tag
             ));
      end
    end

    // Retire it and record the write
    r.completed = 1;
    r.complete_cycle = cycle;
    r.complete_lane = lane;
    live.delete(key);
    retired[key] = r;
    completed++;
    if (r.dest_valid) begin
      if (writer[r.dest_tag] == r) writer[r.dest_tag] = null;
      tag_value[r.dest_tag] = r.result;
      tag_known[r.dest_tag] = r.result_known;
    end
  endfunction

  function void flush(int thread, int rob);
    int keys[$];
    flush_seen = 1;
    flush_cycle = cycle;
    flush_thread = thread;
    flush_rob = rob;

    // Collect the younger micro-ops of the thread
    foreach (live[key]) begin
      if (live[key].thread == thread && cfg.rob_younger(live[key].rob, rob)) keys.push_back(key);
    end

    // Remove them and release their destinations
    foreach (keys[i]) begin
      pyr_ref_uop r = live[keys[i]];
      r.removed = 1;
      r.remove_cycle = cycle;
      if (r.dest_valid && writer[r.dest_tag] == r) writer[r.dest_tag] = null;
      live.delete(keys[i]);
      retired[keys[i]] = r;
      removed++;
    end
  endfunction

  function void final_check();
    int left = 0;
    foreach (live[key]) begin
      left++;
      fail({
           live[key].name(),
           " neither completed nor removed, ",
           live[key].state(),
           live[key].sources()
           });
    end
    foreach (fills_held[i]) begin
      if (fills_held[i].removed) continue;
      fail($sformatf(
           "fill of %s taken at cycle %0d was never written",
           fills_held[i].name(),
           fills_held[i].fill_cycle
           ));
    end
    $display("[ref] cycle %0d: final check, %0d micro-ops left in flight", cycle, left);
  endfunction

  function void report();
    $display("[ref] dispatched %0d, issued %0d, completed %0d, removed %0d", dispatched, issued,
             completed, removed);
    $display("[ref] operands checked %0d, writes checked %0d, errors %0d", operands_checked,
             writes_checked, errors);
  endfunction

  // Compare one delivered operand and return the value the model computes with
  local function bit [63:0] check_operand(pyr_ref_uop r, int s, bit [63:0] delivered);
    pyr_ref_uop producer = r.producer[s];
    string operand = $sformatf("%s operand %0d", r.name(), s);
    bit [63:0] expected;
    operands_checked++;

    // Read from the file
    if (producer == null) begin
      if (!r.file_known[s]) begin
        if (!r.file_reported[s])
          fail($sformatf("%s reads unwritten tag %0d", operand, r.src_tag[s]));
        return delivered;
      end
      expected = r.file_value[s];
      if (delivered != expected) begin
        fail($sformatf(
             "%s is 0x%0h, expected 0x%0h as written to tag %0d",
             operand,
             delivered,
             expected,
             r.src_tag[s]
             ));
      end
      return expected;
    end

    // Take the producer's result
    if (producer.removed) begin
      fail({operand, " has a producer that was removed, ", producer.name()});
      return delivered;
    end

    // Carry on with the delivered value when the producer's result is not known. The error is
    // counted here, and the delivered value keeps it from repeating in every dependent.
    if (!producer.result_known) begin
      fail({operand, " issued before ", producer.name(), " has a value, ", producer.state()});
      return delivered;
    end
    expected = producer.result;
    if (cycle < producer.result_cycle) begin
      fail($sformatf(
           "%s issued before the result of %s at cycle %0d",
           operand,
           producer.name(),
           producer.result_cycle
           ));
    end
    if (delivered != expected) begin
      fail($sformatf(
           "%s is 0x%0h, expected 0x%0h from %s", operand, delivered, expected, producer.name()));
    end
    return expected;
  endfunction

  // Flag micro-ops whose completion is past due
  local function void check_overdue();
    pyr_ref_uop waiting[$];
    foreach (in_flight[i]) begin
      pyr_ref_uop r = in_flight[i];
      int last;
      if (r.completed || r.removed) continue;
      if (r.cls == 2 && r.resolved && !r.hit) continue;
      last = r.issue_cycle + cfg.latency(r.cls) + (r.dest_valid ? 2 : 1);
      if (cycle <= last) begin
        waiting.push_back(r);
      end else if (r.cls == 2 && !r.resolved) begin
        fail({"stimulus: load ", r.name(), " got no resolution"});
      end else begin
        fail($sformatf("%s has not completed by cycle %0d, %s", r.name(), last, r.state()));
      end
    end
    in_flight = waiting;
  endfunction

  // Producer due on the result lane of a port in a cycle
  local function pyr_ref_uop lane_producer(int at, int port);
    longint key = lane_key(at, port);
    return lane_due.exists(key) ? lane_due[key] : null;
  endfunction

  // Oldest fill taken and not written, past those a flush removed
  local function pyr_ref_uop held_fill();
    while (fills_held.size() > 0 && fills_held[0].removed) void'(fills_held.pop_front());
    return (fills_held.size() > 0) ? fills_held[0] : null;
  endfunction

  // Name the pending writer of a tag for an unmatched write
  local function string tag_owner(int tag);
    if (tag < 0 || tag >= cfg.pregs) return "";
    if (writer[tag] == null) return $sformatf(", and tag %0d has no pending writer", tag);
    return $sformatf(
        ", and tag %0d belongs to %s, %s", tag, writer[tag].name(), writer[tag].state()
    );
  endfunction

  // Drop lane entries whose hold-lane write has passed too
  local function void forget_lanes();
    longint stale[$];
    foreach (lane_due[key]) begin
      if ((key >>> 4) < longint'(cycle) - 2) stale.push_back(key);
    end
    foreach (stale[i]) lane_due.delete(stale[i]);
  endfunction

  // Cycles from taking a fill to its earliest write
  local function int fill_lag();
    return 5 + cfg.lat_max() + ((cfg.read_ports == 1) ? 1 : 0);
  endfunction

  local function longint lane_key(int at, int port);
    return (longint'(at) <<< 4) | longint'(port);
  endfunction

  local function int key_of(int thread, int rob);
    return (thread << 16) | (rob & 'hFFFF);
  endfunction

  local function int op_mask();
    return (cfg.op_bits >= 32) ? -1 : ((1 << cfg.op_bits) - 1);
  endfunction

  local function void fail(string message);
    errors++;
    if (errors <= print_limit) $display("[ref] cycle %0d: ERROR %s", cycle, message);
    if (errors == print_limit) $display("[ref] further errors are counted but not printed");
  endfunction
endclass

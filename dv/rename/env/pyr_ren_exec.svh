// Execution model: written lanes

class pyr_ren_exec;
  pyr_ren_cfg cfg;
  pyr_ren_ref_model model;

  // Schedule every shown micro-op after a random delay
  bit enabled = 1;
  int delay_min = 0;
  int delay_max = 5;
  int long_percent = 5;
  int long_max = 40;
  int duplicate_percent = 3;

  pyr_ren_uop waiting[$];
  pyr_ren_write_req writes[$];
  int lanes_used;
  longint written;
  int errors;

  function new(pyr_ren_cfg cfg, pyr_ren_ref_model model);
    this.cfg   = cfg;
    this.model = model;
  endfunction

  function void reset(int now);
    waiting.delete();
    for (int i = writes.size() - 1; i >= 0; i--) begin
      if (writes[i].at_cycle > now) continue;
      writes[i].done = 1;
      writes.delete(i);
    end
  endfunction

  function void shown(pyr_ren_uop u, int now);
    if (enabled) schedule(u, now);
    waiting.push_back(u);
  endfunction

  local function void schedule(pyr_ren_uop u, int now);
    int delay = $urandom_range(delay_max, delay_min);
    if ($urandom_range(99) < long_percent) delay = $urandom_range(long_max, delay_min);
    u.exec_due = now + delay;
  endfunction

  local function bit sources_written(pyr_ren_uop u, int now);
    for (int s = 0; s < 2; s++) begin
      pyr_ren_uop producer = u.src_producer[s];
      if (!u.src_valid[s] || producer == null) continue;
      if (!producer.done_before(now)) return 0;
    end
    return 1;
  endfunction

  // Fill the written lanes of this cycle
  function void choose(int now, ref bit lane_valid[17], ref int lane_tag[17]);
    int free_lanes[$];
    int start;
    int count;
    for (int lane = 0; lane < cfg.wr_lanes; lane++) free_lanes.push_back(lane);

    // Directed writes first
    for (int i = writes.size() - 1; i >= 0; i--) begin
      int lane;
      if (writes[i].at_cycle < now) begin
        $display("[exec] cycle %0d: error: write of tag %0d for cycle %0d found no lane", now,
                 writes[i].tag, writes[i].at_cycle);
        errors++;
        writes[i].done = 1;
        writes.delete(i);
        continue;
      end
      if (writes[i].at_cycle != now) continue;
      lane = writes[i].lane;
      if (lane < 0 || lane >= cfg.wr_lanes || lane_valid[lane]) begin
        if (free_lanes.size() == 0) continue;
        lane = free_lanes[$urandom_range(free_lanes.size()-1)];
      end
      foreach (free_lanes[k]) if (free_lanes[k] == lane) free_lanes.delete(k);
      lane_valid[lane] = 1;
      lane_tag[lane]   = writes[i].tag;
      writes[i].done   = 1;
      writes.delete(i);
    end

    // Micro-ops whose delay is over and whose sources are written
    for (int i = waiting.size() - 1; i >= 0; i--) if (waiting[i].removed) waiting.delete(i);
    count = waiting.size();
    start = (count > 0) ? $urandom_range(count - 1) : 0;
    for (int n = 0; n < count; n++) begin
      pyr_ren_uop u = waiting[(start+n)%count];
      int pick;

      // Micro-ops shown while execution was held get their delay now
      if (enabled && u.exec_due < 0) schedule(u, now);
      if (u.executed || u.exec_due < 0 || u.exec_due > now || !sources_written(u, now)) continue;
      if (u.dest_valid) begin
        if (free_lanes.size() == 0) continue;
        pick = $urandom_range(free_lanes.size() - 1);
        u.write_lane = free_lanes[pick];
        lane_valid[u.write_lane] = 1;
        lane_tag[u.write_lane] = u.dest_tag;
        free_lanes.delete(pick);
        written++;

        // Write the same tag twice now and then
        if (free_lanes.size() > 0 && $urandom_range(99) < duplicate_percent) begin
          pick = $urandom_range(free_lanes.size() - 1);
          lane_valid[free_lanes[pick]] = 1;
          lane_tag[free_lanes[pick]] = u.dest_tag;
          free_lanes.delete(pick);
        end
      end
      u.executed   = 1;
      u.exec_cycle = now;
    end
    for (int i = waiting.size() - 1; i >= 0; i--) if (waiting[i].executed) waiting.delete(i);
    lanes_used = cfg.wr_lanes - free_lanes.size();
  endfunction

  function bit idle();
    foreach (waiting[i]) if (!waiting[i].removed) return 0;
    return writes.size() == 0;
  endfunction
endclass

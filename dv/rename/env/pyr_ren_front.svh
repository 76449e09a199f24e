// Front-end model

class pyr_ren_front;
  pyr_ren_cfg cfg;
  pyr_ren_ref_model model;

  bit enabled;
  int offer_percent = 90;
  int full_percent = 40;

  // Threads in turn among the ready ones, instead of at random
  bit alternate;
  int thread_mask = -1;
  int turn;

  // Slot contents, in percent
  int src_percent[2] = '{80, 50};
  int dest_percent = 75;
  int ckpt_percent = 10;
  int near_percent = 30;
  int same_dest_percent = 10;

  // Destinations only, for the final fill
  bit dest_only;

  // Directed groups go alone, oldest first
  pyr_ren_group requests[$];

  int unsigned next_id;
  int offered;
  int errors;

  function new(pyr_ren_cfg cfg, pyr_ren_ref_model model);
    this.cfg   = cfg;
    this.model = model;
  endfunction

  function void reset(int now);
    for (int i = requests.size() - 1; i >= 0; i--) begin
      if (requests[i].at_cycle > now) continue;
      requests[i].done = 1;
      requests.delete(i);
    end
  endfunction

  function pyr_ren_uop new_uop(int thread);
    pyr_ren_uop u = new();
    u.id = next_id++;
    u.thread = thread;
    u.opcode = $urandom() & ((cfg.op_bits >= 32) ? 32'hffff_ffff : ((1 << cfg.op_bits) - 1));
    u.cls = $urandom_range(3);
    return u;
  endfunction

  // Group to offer this cycle, or null
  function pyr_ren_group choose(int now, bit ready[8]);
    int eligible[$];
    int thread;

    // Directed groups first
    while (requests.size() > 0) begin
      pyr_ren_group next = requests[0];
      if (next.at_cycle >= 0 && next.at_cycle < now) begin
        $display("[front] cycle %0d: error: group %s for cycle %0d was missed", now,
                 next.describe(), next.at_cycle);
        errors++;
        next.done = 1;
        void'(requests.pop_front());
        continue;
      end
      if (next.at_cycle == now || (next.at_cycle < 0 && ready[next.thread])) begin
        next.offer_cycle = now;
        return requests.pop_front();
      end
      return null;
    end

    if (!enabled || $urandom_range(99) >= offer_percent) return null;
    for (int t = 0; t < cfg.threads; t++) if (ready[t] && thread_mask[t]) eligible.push_back(t);
    if (eligible.size() == 0) return null;
    thread = eligible[$urandom_range(eligible.size()-1)];
    if (alternate) begin
      thread = eligible[0];
      foreach (eligible[i]) begin
        if (eligible[i] > turn) begin
          thread = eligible[i];
          break;
        end
      end
      turn = thread;
    end
    return make_group(thread, now);
  endfunction

  // Random group in program order, writing undefined registers first
  function pyr_ren_group make_group(int thread, int now);
    pyr_ren_group g = new();
    bit defined[64];
    int dests[$];
    int boot[$];
    int size = cfg.width;
    if ($urandom_range(99) >= full_percent) size = $urandom_range(cfg.width, 1);
    for (int a = 0; a < cfg.aregs; a++) begin
      defined[a] = model.defined(thread, a);
      if (!defined[a]) boot.push_back(a);
    end
    g.thread = thread;
    g.offer_cycle = now;

    for (int i = 0; i < size; i++) begin
      pyr_ren_uop u = new_uop(thread);
      g.uops.push_back(u);

      // Boot writes take no sources
      if (boot.size() > 0) begin
        u.dest_valid = 1;
        u.dest_areg = boot.pop_front();
        u.boot = 1;
        defined[u.dest_areg] = 1;
        continue;
      end
      if (dest_only) begin
        u.dest_valid = 1;
        u.dest_areg  = $urandom_range(cfg.aregs - 1);
        continue;
      end

      for (int s = 0; s < 2; s++) begin
        if ($urandom_range(99) >= src_percent[s]) continue;
        u.src_valid[s] = 1;
        if (dests.size() > 0 && $urandom_range(99) < near_percent)
          u.src_areg[s] = dests[$urandom_range(dests.size()-1)];
        else u.src_areg[s] = pick_defined(defined);
      end

      // Branches mostly write nothing
      u.ckpt = $urandom_range(99) < ckpt_percent;
      if ($urandom_range(99) < (u.ckpt ? dest_percent / 4 : dest_percent)) begin
        u.dest_valid = 1;
        if (dests.size() > 0 && $urandom_range(99) < same_dest_percent)
          u.dest_areg = dests[$urandom_range(dests.size()-1)];
        else if (u.src_valid[0] && $urandom_range(99) < same_dest_percent)
          u.dest_areg = u.src_areg[0];
        else u.dest_areg = $urandom_range(cfg.aregs - 1);
        dests.push_back(u.dest_areg);
        defined[u.dest_areg] = 1;
      end
    end
    offered++;
    return g;
  endfunction

  local function int pick_defined(bit defined[64]);
    int start = $urandom_range(cfg.aregs - 1);
    for (int i = 0; i < cfg.aregs; i++) begin
      int a = (start + i) % cfg.aregs;
      if (defined[a]) return a;
    end
    return start;
  endfunction
endclass

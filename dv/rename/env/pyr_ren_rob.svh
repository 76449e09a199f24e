// ROB model: in-order commit

class pyr_ren_rob;
  pyr_ren_cfg cfg;
  pyr_ren_ref_model model;

  bit enabled = 1;
  int commit_percent = 70;
  int full_percent = 50;
  pyr_ren_commit_req requests[$];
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

  // Oldest micro-ops of a thread that were shown and have executed
  function int committable(int thread, int now);
    int count = 0;
    foreach (model.log[thread][i]) begin
      pyr_ren_uop u = model.log[thread][i];
      if (count == cfg.width || !u.shown || u.show_cycle >= now || !u.done_before(now)) break;
      count++;
    end
    return count;
  endfunction

  // Commit of this cycle: thread and count, count 0 for none
  function int choose(int now, output int thread);
    int eligible[$];
    int count;
    thread = 0;
    foreach (requests[i]) begin
      if (requests[i].at_cycle >= 0 && requests[i].at_cycle < now) begin
        $display("[rob] cycle %0d: error: commit for cycle %0d was missed", now,
                 requests[i].at_cycle);
        errors++;
        requests[i].done = 1;
        requests.delete(i);
        return 0;
      end
      if (requests[i].at_cycle == now || (requests[i].at_cycle < 0 && committable(
              requests[i].thread, now
          ) >= requests[i].count)) begin
        thread = requests[i].thread;
        count = requests[i].count;
        requests[i].done = 1;
        requests.delete(i);
        return count;
      end
    end
    if (!enabled || $urandom_range(99) >= commit_percent) return 0;
    for (int t = 0; t < cfg.threads; t++) if (committable(t, now) > 0) eligible.push_back(t);
    if (eligible.size() == 0) return 0;
    thread = eligible[$urandom_range(eligible.size()-1)];
    count  = committable(thread, now);
    if ($urandom_range(99) >= full_percent) count = $urandom_range(count, 1);
    return count;
  endfunction
endclass

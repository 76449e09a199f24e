// ROB model

class pyr_int_rob;
  pyr_int_cfg cfg;

  // Micro-ops each thread has taken into the engine and not yet committed or
  // removed, oldest first
  pyr_int_uop uops[][$];

  // Shown micro-ops in flight, by thread and ROB id
  pyr_int_uop live[int];

  int last_committed[];

  // Activity counts
  longint committed;
  longint removed;
  int wraps[];

  function new(pyr_int_cfg cfg);
    this.cfg = cfg;
    uops = new[cfg.threads];
    last_committed = new[cfg.threads];
    wraps = new[cfg.threads];
    reset();
  endfunction

  function void reset();
    foreach (uops[t]) begin
      foreach (uops[t][i]) uops[t][i].removed = 1;
      uops[t].delete();
      last_committed[t] = cfg.rob_last();
    end
    live.delete();
  endfunction

  function int key(int thread, int rob);
    return (thread << 16) | (rob & 'hFFFF);
  endfunction

  function void append(pyr_int_uop u);
    uops[u.thread].push_back(u);
  endfunction

  function pyr_int_uop find(int thread, int rob);
    int k = key(thread, rob);
    return live.exists(k) ? live[k] : null;
  endfunction

  function int in_flight(int thread);
    return uops[thread].size();
  endfunction

  function int total();
    int count = 0;
    foreach (uops[t]) count += uops[t].size();
    return count;
  endfunction

  // Shown micro-ops the register file still owes a completion
  function int outstanding();
    int count = 0;
    foreach (live[k]) if (!live[k].completed) count++;
    return count;
  endfunction

  // Oldest completed micro-ops of a thread that may commit, up to one group
  //
  // A branch that will mispredict holds its own commit and every younger one
  // until its flush is presented. In a flush cycle nothing younger than the
  // flushed id commits.
  function int ready_count(int thread, bit flushing, int flush_rob);
    int count = 0;
    foreach (uops[thread][i]) begin
      pyr_int_uop u = uops[thread][i];
      if (count == cfg.issue_width || !u.completed) break;
      if (u.mispredict && !u.resolved) break;
      if (flushing && cfg.rob_younger(u.rob, flush_rob)) break;
      count++;
    end
    return count;
  endfunction

  function void commit(int thread, int count, ref pyr_int_uop done[$]);
    repeat (count) begin
      pyr_int_uop u = uops[thread].pop_front();
      u.committed = 1;
      live.delete(key(u.thread, u.rob));
      last_committed[thread] = u.rob;
      if (u.rob == cfg.rob_last()) wraps[thread]++;
      committed++;
      done.push_back(u);
    end
  endfunction

  // Remove every micro-op of a thread younger than rob, youngest first
  function void remove_younger(int thread, int rob, ref pyr_int_uop gone[$]);
    while (uops[thread].size() > 0 && cfg.rob_younger(
        uops[thread][$].rob, rob
    )) begin
      pyr_int_uop u = uops[thread].pop_back();
      u.removed = 1;
      if (u.shown) live.delete(key(u.thread, u.rob));
      removed++;
      gone.push_back(u);
    end
  endfunction
endclass

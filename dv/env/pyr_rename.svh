// Rename, free list and ROB model

class pyr_rename;
  pyr_tb_cfg cfg;
  int arch_regs;

  // Destination policy: rotate over the banks, or draw any free tag
  bit random_dest;

  // Prefer the lowest hot_banks banks, to provoke bank conflicts
  int hot_banks;

  int map[][];
  int committed_map[][];
  int rob_next[];
  pyr_uop rob_list[][$];

  // Tag state
  pyr_uop producer[];
  bit holds_value[];
  int readers[];
  bit release_pending[];
  bit is_free[];
  int free_tags[][$];
  int free_count;
  int rotate_bank;

  // Live micro-ops by thread and ROB id
  pyr_uop live[int];
  int unsigned next_id;

  // Prologue progress, one architectural register per thread at a time
  int prologue_next[];

  function new(pyr_tb_cfg cfg);
    this.cfg  = cfg;
    arch_regs = cfg.pregs / (2 * cfg.threads);
    if (arch_regs > 32) arch_regs = 32;
    map = new[cfg.threads];
    committed_map = new[cfg.threads];
    foreach (map[t]) begin
      map[t] = new[arch_regs];
      committed_map[t] = new[arch_regs];
    end
    rob_next = new[cfg.threads];
    rob_list = new[cfg.threads];
    prologue_next = new[cfg.threads];
    producer = new[cfg.pregs];
    holds_value = new[cfg.pregs];
    readers = new[cfg.pregs];
    release_pending = new[cfg.pregs];
    is_free = new[cfg.pregs];
    free_tags = new[cfg.banks];
    reset();
  endfunction

  function int key(int thread, int rob);
    return (thread << 16) | rob;
  endfunction

  // Return every tag to the free list and forget every micro-op
  function void reset();
    foreach (rob_list[t]) begin
      foreach (rob_list[t][i]) rob_list[t][i].removed = 1;
      rob_list[t].delete();
      rob_next[t] = 0;
      prologue_next[t] = 0;
      foreach (map[t][a]) begin
        map[t][a] = -1;
        committed_map[t][a] = -1;
      end
    end
    live.delete();
    foreach (free_tags[b]) free_tags[b].delete();
    for (int tag = 0; tag < cfg.pregs; tag++) begin
      producer[tag] = null;
      holds_value[tag] = 0;
      readers[tag] = 0;
      release_pending[tag] = 0;
      is_free[tag] = 1;
      free_tags[cfg.bank(tag)].push_back(tag);
    end
    free_count  = cfg.pregs;
    rotate_bank = 0;
  endfunction

  // Free list
  function void release_tag(int tag);
    if (readers[tag] > 0) begin
      release_pending[tag] = 1;
      return;
    end
    release_pending[tag] = 0;
    if (is_free[tag]) begin
      $display("[env] error: tag %0d released twice", tag);
      return;
    end
    is_free[tag]  = 1;
    producer[tag] = null;
    free_tags[cfg.bank(tag)].push_back(tag);
    free_count++;
  endfunction

  function int allocate_tag();
    int tag;
    if (free_count == 0) return -1;

    // Draw from a hot bank while one has a free tag
    if (hot_banks > 0) begin
      int hot[$];
      for (int b = 0; b < hot_banks && b < cfg.banks; b++) begin
        if (free_tags[b].size() > 0) hot.push_back(b);
      end
      if (hot.size() > 0) begin
        tag = free_tags[hot[$urandom_range(hot.size()-1)]].pop_front();
        is_free[tag] = 0;
        free_count--;
        return tag;
      end
    end

    // Draw any free tag
    if (random_dest) begin
      int pick = $urandom_range(free_count - 1);
      foreach (free_tags[b]) begin
        if (pick < free_tags[b].size()) begin
          tag = free_tags[b][pick];
          free_tags[b].delete(pick);
          break;
        end
        pick -= free_tags[b].size();
      end
    end else begin
      // Take the next bank in turn, skipping empty ones
      while (free_tags[rotate_bank].size() == 0) rotate_bank = (rotate_bank + 1) & (cfg.banks - 1);
      tag = free_tags[rotate_bank].pop_front();
      rotate_bank = (rotate_bank + 1) & (cfg.banks - 1);
    end

    is_free[tag] = 0;
    free_count--;
    return tag;
  endfunction

  // Claim one exact free tag
  function bit take_tag(int tag);
    int bank = cfg.bank(tag);
    if (!is_free[tag]) return 0;
    foreach (free_tags[bank][i]) begin
      if (free_tags[bank][i] == tag) begin
        free_tags[bank].delete(i);
        break;
      end
    end
    is_free[tag] = 0;
    free_count--;
    return 1;
  endfunction

  function int free_in_bank(int bank);
    return (free_tags[bank].size() > 0) ? free_tags[bank][0] : -1;
  endfunction

  // Readiness as the renamer knows it
  function bit tag_ready(int tag);
    if (producer[tag] != null && !producer[tag].removed) return producer[tag].completed;
    return holds_value[tag];
  endfunction

  function bit can_allocate(int thread, bit needs_tag);
    if (rob_list[thread].size() >= cfg.rob_entries() - 1) return 0;
    return !needs_tag || free_count > 0;
  endfunction

  // New micro-op with its ROB id and no operands
  function pyr_uop create(int thread, int cls, int opcode);
    pyr_uop u = new();
    u.id = next_id++;
    u.thread = thread;
    u.rob = rob_next[thread];
    u.cls = cls;
    u.opcode = opcode & ((cfg.op_bits >= 32) ? -1 : ((1 << cfg.op_bits) - 1));
    u.src_valid = '{0, 0};
    u.src_tag = '{0, 0};
    u.src_ready = '{0, 0};
    u.dest_valid = 0;
    u.dest_tag = 0;
    rob_next[thread] = cfg.rob_next(rob_next[thread]);
    return u;
  endfunction

  function void set_source_tag(pyr_uop u, int s, int tag);
    u.src_valid[s] = 1;
    u.src_tag[s]   = tag;
    u.src_ready[s] = tag_ready(tag);
  endfunction

  function void set_source_arch(pyr_uop u, int s, int arch);
    u.src_arch[s] = arch;
    set_source_tag(u, s, map[u.thread][arch]);
  endfunction

  function void set_source_committed(pyr_uop u, int s, int arch);
    u.src_arch[s] = arch;
    set_source_tag(u, s, committed_map[u.thread][arch]);
  endfunction

  // Rename the destination, with a chosen tag or one from the free list
  function bit set_dest(pyr_uop u, int arch, int tag = -1);
    if (tag < 0) tag = allocate_tag();
    else if (!take_tag(tag)) return 0;
    if (tag < 0) return 0;
    u.dest_valid = 1;
    u.dest_tag = tag;
    u.dest_arch = arch;
    u.old_tag = map[u.thread][arch];
    map[u.thread][arch] = tag;
    producer[tag] = u;
    return 1;
  endfunction

  // Enter the micro-op in its thread's ROB
  function void append(pyr_uop u);
    for (int s = 0; s < 2; s++) begin
      if (u.src_valid[s]) readers[u.src_tag[s]]++;
    end
    rob_list[u.thread].push_back(u);
    live[key(u.thread, u.rob)] = u;
  endfunction

  function pyr_uop find(int thread, int rob);
    int k = key(thread, rob);
    return live.exists(k) ? live[k] : null;
  endfunction

  // Drop the source references of a micro-op that read or left
  function void drop_readers(pyr_uop u);
    for (int s = 0; s < 2; s++) begin
      if (!u.src_valid[s]) continue;
      readers[u.src_tag[s]]--;
      if (readers[u.src_tag[s]] == 0 && release_pending[u.src_tag[s]]) release_tag(u.src_tag[s]);
    end
  endfunction

  function void complete(pyr_uop u, int cycle);
    u.completed = 1;
    u.complete_cycle = cycle;
    if (u.dest_valid) holds_value[u.dest_tag] = 1;
    drop_readers(u);
  endfunction

  // Retire completed micro-ops in order
  function int commit(int thread);
    int count = 0;
    while (rob_list[thread].size() > 0 && rob_list[thread][0].completed) begin
      pyr_uop u = rob_list[thread].pop_front();
      live.delete(key(u.thread, u.rob));
      if (u.dest_valid) begin
        committed_map[thread][u.dest_arch] = u.dest_tag;
        if (u.old_tag >= 0) release_tag(u.old_tag);
      end
      count++;
    end
    return count;
  endfunction

  function bit youngest_after(int thread, int rob);
    if (rob_list[thread].size() == 0) return 0;
    return cfg.rob_younger(rob_list[thread][$].rob, rob);
  endfunction

  // Remove every micro-op of a thread younger than rob, youngest first
  function void recover(int thread, int rob, ref pyr_uop removed[$]);
    while (youngest_after(
        thread, rob
    )) begin
      pyr_uop u = rob_list[thread].pop_back();
      u.removed = 1;
      live.delete(key(u.thread, u.rob));
      if (!u.completed) drop_readers(u);
      if (u.dest_valid) begin
        map[thread][u.dest_arch] = u.old_tag;
        producer[u.dest_tag] = null;
        release_tag(u.dest_tag);
      end
      removed.push_back(u);

      // Reuse ROB ids from the oldest removed micro-op on
      rob_next[thread] = u.rob;

      // A flush in a prologue cycle removes that cycle's writes, so redo them
      if (u.prologue && u.dest_arch < prologue_next[thread]) prologue_next[thread] = u.dest_arch;
    end
  endfunction

  // ROB id a flush may name without removing a prologue micro-op, choosing
  // among the live micro-ops below index below (-1 when none qualifies)
  function int flush_target(int thread, int below = -1);
    int first = -1;
    int pick;
    if (below < 0) below = rob_list[thread].size();
    foreach (rob_list[thread][i]) begin
      if (rob_list[thread][i].prologue) first = i;
    end
    if (first >= below) return -1;
    pick = $urandom_range(below, first + 1) - 1;
    if (pick >= 0) return rob_list[thread][pick].rob;

    // Name the youngest committed micro-op, which removes every live one
    if (rob_list[thread].size() > 0) return cfg.rob_previous(rob_list[thread][0].rob);
    return cfg.rob_previous(rob_next[thread]);
  endfunction

  function bit prologue_pending(int thread);
    return prologue_next[thread] < arch_regs;
  endfunction

  // Write the next mapped register of a thread with a sourceless ALU micro-op
  function pyr_uop prologue_uop(int thread);
    pyr_uop u = create(thread, 0, $urandom());
    u.prologue = 1;
    void'(set_dest(u, prologue_next[thread]));
    prologue_next[thread]++;
    append(u);
    return u;
  endfunction

  function int outstanding();
    int count = 0;
    foreach (rob_list[t]) begin
      foreach (rob_list[t][i]) begin
        if (!rob_list[t][i].completed) count++;
      end
    end
    return count;
  endfunction

  function int in_rob();
    int count = 0;
    foreach (rob_list[t]) count += rob_list[t].size();
    return count;
  endfunction
endclass

// Random micro-op traffic

class pyr_traffic;
  pyr_tb_cfg cfg;
  pyr_rename rename;

  bit enabled;

  // Group size
  int dispatch_percent = 80;
  int full_percent = 40;

  // Class mix, as weights
  int weight_alu = 5;
  int weight_mul = 1;
  int weight_load = 2;

  // Operands
  int source_percent = 70;
  int same_source_percent = 10;
  int dest_percent = 90;
  int hide_ready_percent = 10;

  // Raise the ready bit of a source written by a lower slot of its group,
  // which the block must ignore
  int same_group_ready_percent = 5;

  // Draw sources from the committed map, so every source is ready
  bit committed_sources;

  // Threads the generator may use
  int thread_mask = -1;

  function new(pyr_tb_cfg cfg, pyr_rename rename);
    this.cfg = cfg;
    this.rename = rename;
  endfunction

  // Slots to fill this cycle
  function int group_size();
    if (!enabled || $urandom_range(99) >= dispatch_percent) return 0;
    if ($urandom_range(99) < full_percent) return cfg.issue_width;
    return $urandom_range(cfg.issue_width, 1);
  endfunction

  function bit uses_thread(int thread);
    return thread_mask[thread];
  endfunction

  function int pick_class();
    int draw = $urandom_range(weight_alu + weight_mul + weight_load - 1);
    if (draw < weight_alu) return 0;
    if (draw < weight_alu + weight_mul) return 1;
    return 2;
  endfunction

  // Build the next micro-op of a thread, or null when rename is out of room
  function pyr_uop next_uop(int thread);
    pyr_uop u;
    int cls = pick_class();
    bit writes = (cls == 2) || ($urandom_range(99) < dest_percent) || committed_sources;
    if (!rename.can_allocate(thread, writes)) return null;
    u = rename.create(thread, cls, $urandom());

    // Pick the sources before the destination is renamed
    for (int s = 0; s < 2; s++) begin
      int arch = $urandom_range(rename.arch_regs - 1);
      if (s == 1 && u.src_valid[0] && $urandom_range(99) < same_source_percent)
        arch = u.src_arch[0];
      if (committed_sources) begin
        rename.set_source_committed(u, s, arch);
      end else if ($urandom_range(99) < source_percent) begin
        rename.set_source_arch(u, s, arch);
        if (u.src_ready[s] && $urandom_range(99) < hide_ready_percent) u.src_ready[s] = 0;
      end
    end

    if (writes) void'(rename.set_dest(u, $urandom_range(rename.arch_regs - 1)));
    rename.append(u);
    return u;
  endfunction
endclass

// Front end and architectural value model

class pyr_int_program;
  pyr_int_cfg cfg;

  // Class mix, as weights, and operand choices in percent
  int weight_alu = 6;
  int weight_mul = 2;
  int weight_load = 3;
  int weight_branch = 2;
  int source_percent = 75;
  int recent_percent = 50;
  int same_source_percent = 8;
  int own_dest_percent = 10;
  int dest_percent = 90;
  int load_dest_percent = 95;
  int branch_dest_percent = 20;
  int mispredict_percent = 20;

  // Architectural state at the youngest micro-op of each thread
  bit [63:0] value[][];
  bit written[][];
  pyr_int_uop writer[][];
  int next_rob[];
  int recent[][$];

  int unsigned next_serial;
  int branches;

  function new(pyr_int_cfg cfg);
    this.cfg = cfg;
    value = new[cfg.threads];
    written = new[cfg.threads];
    writer = new[cfg.threads];
    next_rob = new[cfg.threads];
    recent = new[cfg.threads];
    foreach (value[t]) begin
      value[t]   = new[cfg.aregs];
      written[t] = new[cfg.aregs];
      writer[t]  = new[cfg.aregs];
    end
    reset();
  endfunction

  // Forget every micro-op, as the engine does at reset
  function void reset();
    foreach (value[t]) begin
      foreach (value[t][a]) begin
        value[t][a]   = '0;
        written[t][a] = 0;
        writer[t][a]  = null;
      end
      next_rob[t] = 0;
      recent[t].delete();
    end
  endfunction

  function int unwritten(int thread);
    int count = 0;
    foreach (written[thread][a]) if (!written[thread][a]) count++;
    return count;
  endfunction

  // Pick a written register, often one written lately
  function int pick_source(int thread);
    int a;
    if (recent[thread].size() > 0 && $urandom_range(99) < recent_percent) begin
      a = recent[thread][$urandom_range(recent[thread].size()-1)];
      if (written[thread][a]) return a;
    end
    return $urandom_range(cfg.aregs - 1);
  endfunction

  // Build the next micro-op of a thread in program order
  //
  // Until every register of the thread holds a value, only sourceless writes
  // of unwritten registers are made, so no micro-op reads a reset tag. A
  // flush that removes such writes brings this back.
  function pyr_int_uop next_uop(int thread);
    pyr_int_uop u = new();
    int draw;
    bit writes;
    u.id = next_serial++;
    u.thread = thread;
    u.rob = next_rob[thread];
    u.opcode = $urandom() & cfg.op_mask();
    u.src_valid = '{0, 0};
    u.src_ready = '{0, 0};
    u.src_tag = '{-1, -1};
    u.dest_tag = -1;
    next_rob[thread] = cfg.rob_next(next_rob[thread]);

    if (unwritten(thread) > 0) begin
      int left[$];
      u.cls = 0;
      foreach (written[thread][a]) if (!written[thread][a]) left.push_back(a);
      u.prologue = 1;
      set_dest(u, left[$urandom_range(left.size()-1)]);
      return u;
    end

    // Class, then sources, then destination
    draw = $urandom_range(weight_alu + weight_mul + weight_load + weight_branch - 1);
    if (draw < weight_alu) begin
      u.cls = 0;
    end else if (draw < weight_alu + weight_mul) begin
      u.cls = 1;
    end else if (draw < weight_alu + weight_mul + weight_load) begin
      u.cls = 2;
    end else begin
      u.cls = 0;
      u.branch = 1;
      u.mispredict = $urandom_range(99) < mispredict_percent;
      branches++;
    end

    for (int s = 0; s < 2; s++) begin
      if ($urandom_range(99) >= source_percent && !(u.branch && s == 0)) continue;
      u.src_valid[s] = 1;
      u.src_arch[s]  = pick_source(thread);
      if (s == 1 && u.src_valid[0] && $urandom_range(99) < same_source_percent)
        u.src_arch[1] = u.src_arch[0];
      u.producer[s] = writer[thread][u.src_arch[s]];
      u.expect_operand[s] = value[thread][u.src_arch[s]];
    end

    if (u.branch) writes = $urandom_range(99) < branch_dest_percent;
    else if (u.cls == 2) writes = $urandom_range(99) < load_dest_percent;
    else writes = $urandom_range(99) < dest_percent;
    if (writes) begin
      int a = $urandom_range(cfg.aregs - 1);
      if (u.src_valid[0] && $urandom_range(99) < own_dest_percent) a = u.src_arch[0];
      set_dest(u, a);
    end else begin
      u.expect_result = result_of(u);
    end
    return u;
  endfunction

  // Result from the operands and the serial number, as the execution and
  // load models compute it
  function bit [63:0] result_of(pyr_int_uop u);
    if (u.cls == 2)
      return pyr_load_value(u.expect_operand[0], u.expect_operand[1], u.id, cfg.data_bits);
    return pyr_exec_value(
        u.cls,
        u.opcode,
        u.thread,
        u.rob,
        u.id,
        u.expect_operand[0],
        u.expect_operand[1],
        cfg.data_bits
    );
  endfunction

  // Write the destination register, keeping what it held for a rewind
  function void set_dest(pyr_int_uop u, int areg);
    u.dest_valid = 1;
    u.dest_arch = areg;
    u.expect_result = result_of(u);
    u.previous = writer[u.thread][areg];
    u.previous_value = value[u.thread][areg];
    u.previous_written = written[u.thread][areg];
    writer[u.thread][areg] = u;
    value[u.thread][areg] = u.expect_result;
    written[u.thread][areg] = 1;
    recent[u.thread].push_back(areg);
    if (recent[u.thread].size() > 6) void'(recent[u.thread].pop_front());
  endfunction

  // Take back a removed micro-op, youngest first
  function void undo(pyr_int_uop u);
    if (u.dest_valid) begin
      writer[u.thread][u.dest_arch]  = u.previous;
      value[u.thread][u.dest_arch]   = u.previous_value;
      written[u.thread][u.dest_arch] = u.previous_written;
    end
    next_rob[u.thread] = u.rob;
  endfunction
endclass

// pyr_arb testbench environment

class arb_env;
  virtual pyr_arb_if #(`PYR_UNIT_PARAMS) vif;

  // Test state
  string test_name;
  string seed_name;
  unit_rng rng;
  arb_model models[$];
  string dropped[$];
  int cycle;
  int errors;
  int reset_age;
  arb_outputs now;

  // Stimulus settings, in percent
  int valid_pct;
  int skip_pct;
  int share_pct;
  int hot_pct;
  int dest_pct;
  int spec_pct;
  int miss_pct;
  int flush_pct;
  int fill_pct;
  int pause_pct;

  bit trace;
  int idle_reads;
  bit blocked[W];
  int rob_next[THREADS];
  int recent_tags[$];
  bit pause_on;
  int pause_left;
  bit offer_valid;
  arb_fill offer;

  // Inputs of the last cycle, whose flush also drops the group selected then
  arb_inputs last_in;
  int late_flushes;

  // Read-stage speculation bits, as rd_spec_next gave them before the last edge
  bit [63:0] spec_held[W];

  function void error(string text);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Sample every output
  function arb_outputs sample ();
    arb_outputs o = new;
    for (int p = 0; p < W; p++) begin
      o.rd_valid[p] = vif.rd_valid[p];
      o.rd_last[p] = vif.rd_last[p];
      o.rd_entry[p] = int'(vif.rd_entry[p*ENTRY_BITS+:ENTRY_BITS]);
      o.rd_thread[p] = int'(vif.rd_thread[p*THREAD_BITS+:THREAD_BITS]);
      o.rd_rob[p] = int'(vif.rd_rob[p*ROB_BITS+:ROB_BITS]);
      o.rd_opcode[p] = int'(vif.rd_opcode[p*OP_BITS+:OP_BITS]);
      o.rd_class[p] = int'(vif.rd_class[p*CLASS_BITS+:CLASS_BITS]);
      o.rd_src_valid[p][0] = vif.rd_src0_valid[p];
      o.rd_src_valid[p][1] = vif.rd_src1_valid[p];
      o.rd_src_tag[p][0] = int'(vif.rd_src0_tag[p*TAG_BITS+:TAG_BITS]);
      o.rd_src_tag[p][1] = int'(vif.rd_src1_tag[p*TAG_BITS+:TAG_BITS]);
      o.rd_dest_valid[p] = vif.rd_dest_valid[p];
      o.rd_dest_tag[p] = int'(vif.rd_dest_tag[p*TAG_BITS+:TAG_BITS]);
      o.rd_two_beat[p] = vif.rd_two_beat[p];
      o.rd_hold[p] = vif.rd_hold[p];
      o.rd_conflict_read[p] = vif.rd_conflict_read[p];
      o.rd_conflict_write[p] = vif.rd_conflict_write[p];
      o.rd_spec[p] = spec_held[p];
      o.rd_spec_self[p] = 64'(vif.rd_spec_self[p*SPEC_BITS+:SPEC_BITS]);
    end
    for (int s = 0; s < OPERANDS; s++) begin
      o.slot_read[s] = vif.rd_slot_read[s];
      o.slot_port[s] = int'(vif.rd_slot_port[s*BANK_PORT_BITS+:BANK_PORT_BITS]);
    end
    o.fill_ready = vif.s_fill_ready;
    o.claim_valid = vif.fill_claim_valid;
    o.claim_thread = int'(vif.fill_claim_thread);
    o.claim_rob = int'(vif.fill_claim_rob);
    o.claim_tag = int'(vif.fill_claim_tag);
    o.claim_data = 64'(vif.fill_claim_data);
    o.claim_dest_valid = vif.fill_claim_dest_valid;
    return o;
  endfunction

  // Keep the speculation bits that the read stage takes at the next edge
  function void hold_spec_next();
    for (int p = 0; p < W; p++) spec_held[p] = 64'(vif.rd_spec_next[p*SPEC_BITS+:SPEC_BITS]);
  endfunction

  // Drive the inputs of one cycle
  function void drive(arb_inputs in);
    int rank[W];
    vif.ar_valid = '0;
    vif.ar_two_beat = '0;
    vif.ar_src0_valid = '0;
    vif.ar_src1_valid = '0;
    vif.ar_dest_valid = '0;
    vif.ar_skip = '0;
    for (int p = 0; p < W; p++) begin
      arb_uop u = in.group[p];
      rank[p] = (u == null) ? 1000 + p : u.age;
      vif.ar_kill[p] = in.ar_kill[p];
      vif.ar_flush[p] = in.ar_flush[p];
      vif.rd_kill[p] = in.rd_kill[p];
      vif.rd_flush[p] = in.rd_flush[p];
      if (u == null) continue;
      vif.ar_valid[p] = 1'b1;
      vif.ar_entry[p*ENTRY_BITS+:ENTRY_BITS] = ENTRY_BITS'(u.entry);
      vif.ar_thread[p*THREAD_BITS+:THREAD_BITS] = THREAD_BITS'(u.thread);
      vif.ar_rob[p*ROB_BITS+:ROB_BITS] = ROB_BITS'(u.rob);
      vif.ar_opcode[p*OP_BITS+:OP_BITS] = OP_BITS'(u.opcode);
      vif.ar_class[p*CLASS_BITS+:CLASS_BITS] = CLASS_BITS'(u.cls);
      vif.ar_src0_valid[p] = u.src_valid[0];
      vif.ar_src1_valid[p] = u.src_valid[1];
      vif.ar_src0_tag[p*TAG_BITS+:TAG_BITS] = TAG_BITS'(u.src_tag[0]);
      vif.ar_src1_tag[p*TAG_BITS+:TAG_BITS] = TAG_BITS'(u.src_tag[1]);
      vif.ar_dest_valid[p] = u.dest_valid;
      vif.ar_dest_tag[p*TAG_BITS+:TAG_BITS] = TAG_BITS'(u.dest_tag);
      vif.ar_two_beat[p] = u.two_beat;
      vif.ar_spec[p*SPEC_BITS+:SPEC_BITS] = SPEC_BITS'(u.spec);
      vif.ar_spec_self[p*SPEC_BITS+:SPEC_BITS] = SPEC_BITS'(u.spec_self);
      vif.ar_skip[2*p] = u.skip[0];
      vif.ar_skip[2*p+1] = u.skip[1];
    end
    for (int i = 0; i < W; i++) begin
      for (int j = 0; j < W; j++) vif.ar_older[i*W+j] = rank[i] < rank[j];
    end
    vif.spec_hit = SPEC_BITS'(in.spec_hit);
    vif.guard_fill_pause = in.pause;
    vif.s_flush_valid = in.flush_valid;
    vif.s_flush_thread = THREAD_BITS'(in.flush_thread);
    vif.s_flush_rob = ROB_BITS'(in.flush_rob);
    vif.s_fill_valid = in.fill_valid;
    vif.s_fill_thread = THREAD_BITS'(in.fill_thread);
    vif.s_fill_rob = ROB_BITS'(in.fill_rob);
    vif.s_fill_tag = TAG_BITS'(in.fill_tag);
    vif.s_fill_data = DATA_BITS'(in.fill_data);
    vif.s_fill_dest_valid = in.fill_dest_valid;
  endfunction

  function bit [63:0] data_mask();
    return (DATA_BITS >= 64) ? '1 : ((64'd1 << DATA_BITS) - 1);
  endfunction

  function bit rob_younger(int a, int b);
    int mask = (1 << (ROB_BITS - 1)) - 1;
    if (a[ROB_BITS-1] == b[ROB_BITS-1]) return (a & mask) > (b & mask);
    return (a & mask) < (b & mask);
  endfunction

  function bit removes(arb_inputs in, int thread, int rob);
    return in.flush_valid && thread == in.flush_thread && rob_younger(rob, in.flush_rob);
  endfunction

  function int port_mask(int p);
    return int'(PORT_CLASSES[p*MASK_BITS+:MASK_BITS]);
  endfunction

  function int load_index(int port);
    int index = 0;
    for (int p = 0; p < port; p++) begin
      if (port_mask(p) & (1 << MASK_LOAD)) index++;
    end
    return index;
  endfunction

  // Build a micro-op with no sources and no destination
  function arb_uop blank(int port, int cls);
    arb_uop u = new;
    u.port = port;
    u.entry = (cycle * W + port) % IQ_ENTRIES;
    u.thread = 0;
    u.rob = rob_next[0];
    rob_next[0] = (rob_next[0] + 1) % (1 << ROB_BITS);
    u.opcode = port + 1;
    u.cls = cls;
    u.age = port;
    return u;
  endfunction

  function void set_source(arb_uop u, int s, int tag);
    u.src_valid[s] = 1'b1;
    u.src_tag[s] = tag;
    u.two_beat = TWO_BEAT != 0 && u.src_valid[0] && u.src_valid[1] && u.src_tag[0] != u.src_tag[1]
        && (u.src_tag[0] % BANKS) == (u.src_tag[1] % BANKS);
  endfunction

  function void set_dest(arb_uop u, int tag);
    u.dest_valid = 1'b1;
    u.dest_tag   = tag;
  endfunction

  function int make_tag(int bank, int row);
    return (row % ROWS) * BANKS + bank;
  endfunction

  // Draw a random tag, often from a hot bank or a recent tag
  function int random_tag();
    int tag;
    if (recent_tags.size() > 0 && rng.chance(share_pct)) begin
      return recent_tags[rng.below(recent_tags.size())];
    end
    if (rng.chance(hot_pct)) tag = make_tag(rng.below(2) + 1, rng.below(ROWS));
    else tag = rng.below(PREGS);
    recent_tags.push_back(tag);
    if (recent_tags.size() > 8) void'(recent_tags.pop_front());
    return tag;
  endfunction

  // Draw a random micro-op for a port
  function arb_uop random_uop(int port);
    int classes[$];
    arb_uop u;
    for (int c = 0; c < 3; c++) begin
      if (port_mask(port) & (1 << c)) classes.push_back(c);
    end
    u = blank(port, classes[rng.below(classes.size())]);
    u.thread = rng.below(THREADS);
    u.rob = rob_next[u.thread];
    rob_next[u.thread] = (rob_next[u.thread] + 1 + rng.below(3)) % (1 << ROB_BITS);
    u.opcode = rng.below(1 << ((OP_BITS < 16) ? OP_BITS : 16));
    for (int s = 0; s < 2; s++) begin
      if (rng.chance(80)) set_source(u, s, random_tag());
    end
    if (u.src_valid[0] && rng.chance(5)) set_source(u, 1, u.src_tag[0]);
    if (rng.chance(dest_pct)) set_dest(u, rng.below(PREGS));
    if (SPEC_BITS > 0 && rng.chance(spec_pct)) u.spec = 64'd1 << rng.below(SPEC_BITS);
    if (u.cls == CLASS_LOAD) begin
      u.spec_self = 64'd1 << (load_index(port) * SPEC_DEPTH + rng.below(SPEC_DEPTH));
    end
    u.spec &= ~u.spec_self;
    return u;
  endfunction

  // Give the group ages and mark the operands the bypass serves
  function void finish_group(arb_inputs in, bit shuffle);
    int ranks[$];
    int tags_skipped[int];
    for (int p = 0; p < W; p++) ranks.push_back(p);
    for (int i = W - 1; i > 0; i--) begin
      int j = rng.below(i + 1);
      int swap = ranks[i];
      ranks[i] = ranks[j];
      ranks[j] = swap;
    end
    for (int p = 0; p < W; p++) begin
      arb_uop u = in.group[p];
      if (u == null) continue;
      if (shuffle) u.age = ranks[p];
      for (int s = 0; s < 2; s++) begin
        if (!u.src_valid[s]) continue;
        if (!tags_skipped.exists(u.src_tag[s])) tags_skipped[u.src_tag[s]] = rng.chance(skip_pct);
        u.skip[s] = tags_skipped[u.src_tag[s]];
      end
    end
  endfunction

  // Add the repair, flush, hit, pause and fill inputs of a cycle
  function void add_controls(arb_inputs in, bit random_events);
    bit conflict = 1'b0;
    bit [63:0] self_bits = '0;

    // Kill the conflicting micro-ops and the following group
    for (int p = 0; p < W; p++) begin
      if (now.rd_valid[p] && (now.rd_conflict_read[p] || now.rd_conflict_write[p])) begin
        in.rd_kill[p] = 1'b1;
        conflict = 1'b1;
      end
      if (random_events && now.rd_valid[p] && now.rd_spec[p] != 0 && rng.chance(miss_pct)) begin
        in.rd_kill[p] = 1'b1;
      end
    end
    for (int p = 0; p < W; p++) begin
      if (in.group[p] == null) continue;
      if (conflict) in.ar_kill[p] = 1'b1;
      if (random_events && in.group[p].spec != 0 && rng.chance(miss_pct)) in.ar_kill[p] = 1'b1;
      self_bits |= in.group[p].spec_self;
    end

    // Flush a thread from a recent ROB id
    if (random_events && rng.chance(flush_pct)) begin
      in.flush_valid = 1'b1;
      in.flush_thread = rng.below(THREADS);
      in.flush_rob = (rob_next[in.flush_thread] - 1 - rng.below(6)) & ((1 << ROB_BITS) - 1);
    end
    for (int p = 0; p < W; p++) begin
      arb_uop u = in.group[p];
      bit late = u != null && last_in != null && removes(last_in, u.thread, u.rob);
      if (u != null && (removes(in, u.thread, u.rob) || late)) begin
        in.ar_flush[p] = 1'b1;
        in.ar_kill[p]  = 1'b0;
        if (late && !removes(in, u.thread, u.rob)) late_flushes++;
      end
      if (now.rd_valid[p] && removes(in, now.rd_thread[p], now.rd_rob[p])) begin
        in.rd_flush[p] = 1'b1;
        in.rd_kill[p]  = 1'b0;
      end
    end

    // Resolve hits on bits no load of this group owns
    if (random_events && SPEC_BITS > 0 && rng.chance(20)) begin
      in.spec_hit = (64'd1 << rng.below(SPEC_BITS)) & ~self_bits;
    end

    // Pause fill claims in short bursts
    if (random_events) begin
      if (pause_left == 0 && rng.chance(pause_pct)) pause_left = 1 + rng.below(8);
      in.pause = pause_left > 0;
      if (pause_left > 0) pause_left--;
    end else begin
      in.pause = pause_on;
    end

    // Offer a fill until it is taken, and withdraw one the flush removed
    if (random_events && !offer_valid && rng.chance(fill_pct)) begin
      offer = new;
      offer.thread = rng.below(THREADS);
      offer.rob = rng.below(1 << ROB_BITS);
      offer.tag = random_tag();
      offer.data = rng.next() & data_mask();
      offer.dest_valid = rng.chance(80);
      offer_valid = 1'b1;
    end
    in.fill_valid = offer_valid;
    if (offer_valid) begin
      in.fill_thread = offer.thread;
      in.fill_rob = offer.rob;
      in.fill_tag = offer.tag;
      in.fill_data = offer.data;
      in.fill_dest_valid = offer.dest_valid;
    end
  endfunction

  function string when(bit condition, string text);
    return condition ? text : "";
  endfunction

  // Print the inputs and the read stage of a cycle
  function void show(arb_inputs in, arb_outputs out);
    string text;
    if (in.fill_valid || in.pause || in.flush_valid || out.claim_valid || !out.fill_ready) begin
      text = $sformatf(
          "  %0d fill valid %0d t%0d rob 0x%0h tag %0d ready %0d pause %0d",
          cycle,
          in.fill_valid,
          in.fill_thread,
          in.fill_rob,
          in.fill_tag,
          out.fill_ready,
          in.pause
      );
      text = {
        text, $sformatf(" flush %0d t%0d rob 0x%0h", in.flush_valid, in.flush_thread, in.flush_rob)
      };
      text = {
        text,
        $sformatf(
            " claim %0d t%0d rob 0x%0h tag %0d",
            out.claim_valid,
            out.claim_thread,
            out.claim_rob,
            out.claim_tag
        )
      };
      $display("%s", text);
    end
    for (int p = 0; p < W; p++) begin
      arb_uop u = in.group[p];
      if (u != null) begin
        $display("  %0d AR %s age %0d skip %0d%0d%s%s", cycle, u.describe(), u.age, u.skip[0],
                 u.skip[1], when(in.ar_kill[p], " ar_kill"), when(in.ar_flush[p], " ar_flush"));
      end
      if (out.rd_valid[p] || out.slot_read[2*p] || out.slot_read[2*p+1]) begin
        text = $sformatf(
            "  %0d RD port %0d valid %0d last %0d entry %0d",
            cycle,
            p,
            out.rd_valid[p],
            out.rd_last[p],
            out.rd_entry[p]
        );
        text = {
          text,
          $sformatf(
              " src %0d:%0d/%0d:%0d",
              out.rd_src_valid[p][0],
              out.rd_src_tag[p][0],
              out.rd_src_valid[p][1],
              out.rd_src_tag[p][1]
          )
        };
        text = {
          text,
          $sformatf(
              " conflict %0d%0d hold %0d",
              out.rd_conflict_read[p],
              out.rd_conflict_write[p],
              out.rd_hold[p]
          )
        };
        text = {
          text,
          $sformatf(
              " slots %0d@%0d %0d@%0d%s",
              out.slot_read[2*p],
              out.slot_port[2*p],
              out.slot_read[2*p+1],
              out.slot_port[2*p+1],
              when(
                  in.rd_kill[p], " rd_kill"
              )
          )
        };
        $display("%s", text);
      end
    end
  endfunction

  // Count file reads for sources whose valid bit is low
  //
  // The references leave these reads out so that the rest of the run is
  // still checked, and the test fails at the end.
  function void count_idle_reads(arb_outputs out);
    for (int p = 0; p < W; p++) begin
      for (int s = 0; s < 2; s++) begin
        if (out.rd_valid[p] && !out.rd_src_valid[p][s] && out.slot_read[2*p+s]) begin
          if (idle_reads == 0) begin
            $display("cycle %0d: port %0d reads the file for source %0d, whose valid bit is low",
                     cycle, p, s);
          end
          idle_reads++;
        end
      end
    end
  endfunction

  // Run one cycle: drive, sample, check and advance every reference
  task run_cycle(arb_inputs in);
    arb_outputs out;
    arb_model   kept[$];

    drive(in);
    #1;
    out = sample ();
    hold_spec_next();
    if (trace) show(in, out);
    in.fill_taken = in.fill_valid && out.fill_ready;
    if (in.fill_taken || (in.fill_valid && removes(in, in.fill_thread, in.fill_rob))) begin
      offer_valid = 1'b0;
    end

    count_idle_reads(out);
    foreach (models[i]) begin
      models[i].check_ready(out, in.pause, cycle);
      models[i].check_read_stage(out, cycle);
      models[i].step(in, out, cycle);
      if (models[i].failure == "") begin
        kept.push_back(models[i]);
      end else begin
        dropped.push_back($sformatf("[%s] %s", models[i].describe(), models[i].failure));
        if (trace) $display("  drop [%s] %s", models[i].describe(), models[i].failure);
      end
    end
    models = kept;
    if (models.size() == 0 && errors == 0) begin
      error("no reading of the open rules matches the design");
      foreach (dropped[i]) begin
        if (i < 16) $display("  dropped reading [%s]", dropped[dropped.size()-1-i]);
      end
    end

    // Keep a two-beat port free in the next select
    for (int p = 0; p < W; p++) blocked[p] = in.group[p] != null && in.group[p].two_beat;
    last_in = in;

    @(negedge vif.clk);
    cycle++;
    now = sample ();
  endtask

  // Apply reset and check the ready output around it
  task apply_reset(int cycles);
    arb_inputs in = new;
    vif.rst = 1'b1;
    last_in = null;
    for (int i = 0; i < cycles; i++) begin
      drive(in);
      #1;
      if (i > 0 && (vif.rd_valid != '0 || vif.fill_claim_valid))
        error("read stage or claim active in reset");
      if (i > 0 && vif.s_fill_ready) error("vif.s_fill_ready high in reset");
      hold_spec_next();
      @(negedge vif.clk);
      cycle++;
    end
    vif.rst = 1'b0;
    foreach (models[i]) models[i].reset();
    blocked = '{default: 0};
    offer_valid = 1'b0;
    pause_left = 0;
    drive(in);
    #1;
    if (vif.s_fill_ready) error("vif.s_fill_ready high in the first cycle after reset");
    if (vif.rd_valid != '0) error("vif.rd_valid high in the first cycle after reset");
    foreach (models[i]) models[i].step(in, sample (), cycle);
    hold_spec_next();
    @(negedge vif.clk);
    cycle++;
    now = sample ();
    if (!now.fill_ready) error("vif.s_fill_ready low in the second cycle after reset");
  endtask

  task run_random(int cycles);
    for (int i = 0; i < cycles; i++) begin
      arb_inputs in = new;
      for (int p = 0; p < W; p++) begin
        if (!blocked[p] && rng.chance(valid_pct)) in.group[p] = random_uop(p);
      end
      finish_group(in, 1'b1);
      add_controls(in, 1'b1);
      run_cycle(in);
    end
  endtask

  task idle(int cycles);
    for (int i = 0; i < cycles; i++) begin
      arb_inputs in = new;
      add_controls(in, 1'b0);
      run_cycle(in);
    end
  endtask

  // Run a prepared group with no random events
  task run_group(arb_inputs in);
    add_controls(in, 1'b0);
    run_cycle(in);
  endtask

  function void expect_flags(int port, bit read, bit write, bit hold, string what);
    if (!now.rd_valid[port]) begin
      error($sformatf("%s: port %0d empty in the read stage", what, port));
    end else if (now.rd_conflict_read[port] != read || now.rd_conflict_write[port] != write
                 || (!read && !write && now.rd_hold[port] != hold)) begin
      error($sformatf(
            "%s: port %0d conflict read %0d write %0d hold %0d, expected %0d %0d %0d",
            what,
            port,
            now.rd_conflict_read[port],
            now.rd_conflict_write[port],
            now.rd_hold[port],
            read,
            write,
            hold
            ));
    end else begin
      $display("  %s: port %0d as expected", what, port);
    end
  endfunction

  function void require(bit condition, string what);
    if (!condition) error($sformatf("test needs %s, which this build lacks", what));
  endfunction

  // Ports that can carry a class, in port order
  function void ports_of(int cls, ref int ports[$]);
    ports.delete();
    for (int p = 0; p < W; p++) begin
      if (port_mask(p) & (1 << cls)) ports.push_back(p);
    end
  endfunction

  // Fill bank 1 with operands in age order, oldest micro-op on the highest port
  //
  // Operand READ_PORTS (counting from zero) is the first one left over, so
  // the micro-op holding it is the only one killed.
  function void build_read_group(arb_inputs in, ref int victim, input int skipped_operand,
                                 input bit share_last);
    int alu[$];
    int operand = 0;
    int spare_bank = 2;
    ports_of(CLASS_ALU, alu);
    victim = -1;
    foreach (alu[i]) begin
      int p = alu[alu.size()-1-i];
      arb_uop u = blank(p, CLASS_ALU);
      u.age = i;
      for (int s = 0; s < 2; s++) begin
        if (operand <= READ_PORTS) begin
          int tag = make_tag(1, operand + 1);
          if (share_last && operand == READ_PORTS) tag = make_tag(1, 1);
          u.src_valid[s] = 1'b1;
          u.src_tag[s] = tag;
          u.skip[s] = operand == skipped_operand;
          if (operand == READ_PORTS) victim = p;
          operand++;
        end else begin
          u.src_valid[s] = 1'b1;
          u.src_tag[s] = make_tag(spare_bank, 0);
          spare_bank = (spare_bank + 1) % BANKS;
          if (spare_bank == 1) spare_bank = 2;
        end
      end
      in.group[p] = u;
    end
  endfunction

  task test_read_order();
    arb_inputs in = new;
    int victim;
    require(READ_PORTS > 1, "two or more read ports");
    $display("phase: %0d operands in bank 1, oldest micro-op on the highest ALU port",
             READ_PORTS + 1);
    build_read_group(in, victim, -1, 1'b0);
    run_group(in);
    for (int p = 0; p < W; p++) begin
      if (in.group[p] != null) expect_flags(p, p == victim, 1'b0, 1'b0, "read order");
    end
    idle(4);
  endtask

  task test_skip();
    arb_inputs in = new;
    int victim;
    require(READ_PORTS > 1, "two or more read ports");
    $display("phase: one bank-1 operand served by the bypass, BYPASS_SKIP=%0d", BYPASS_SKIP);
    build_read_group(in, victim, 0, 1'b0);
    run_group(in);
    for (int p = 0; p < W; p++) begin
      if (in.group[p] != null) begin
        expect_flags(p, BYPASS_SKIP == 0 && p == victim, 1'b0, 1'b0, "bypass skip");
      end
    end
    idle(4);
  endtask

  task test_share();
    arb_inputs in = new;
    arb_uop u;
    int victim;
    int alu[$];
    require(READ_PORTS > 1, "two or more read ports");
    $display("phase: the first left-over operand names a tag already counted, READ_SHARE=%0d",
             READ_SHARE);
    build_read_group(in, victim, -1, 1'b1);
    run_group(in);
    for (int p = 0; p < W; p++) begin
      if (in.group[p] != null) begin
        expect_flags(p, READ_SHARE == 0 && p == victim, 1'b0, 1'b0, "read sharing");
      end
    end
    idle(4);

    $display("phase: one micro-op names a tag twice as the last operands to fit");
    in = new;
    ports_of(CLASS_ALU, alu);
    for (int i = 0; i < READ_PORTS - 1 && i < alu.size() - 1; i++) begin
      u = blank(alu[i], CLASS_ALU);
      u.age = i;
      set_source(u, 0, make_tag(1, 10 + i));
      in.group[alu[i]] = u;
    end
    u = blank(alu[alu.size()-1], CLASS_ALU);
    u.age = W;
    set_source(u, 0, make_tag(1, 30));
    set_source(u, 1, make_tag(1, 30));
    in.group[u.port] = u;
    run_group(in);
    expect_flags(u.port, 1'b0, 1'b0, 1'b0, "tag named twice");
    idle(4);
  endtask

  task test_conflict_kill();
    arb_inputs in = new;
    arb_inputs next = new;
    int victim;
    int alu[$];
    require(READ_PORTS > 1, "two or more read ports");
    $display("phase: a read conflict, then a following group with no conflict of its own");
    build_read_group(in, victim, -1, 1'b0);
    run_group(in);
    expect_flags(victim, 1'b1, 1'b0, 1'b0, "conflict");
    ports_of(CLASS_ALU, alu);
    foreach (alu[i]) begin
      arb_uop u = blank(alu[i], CLASS_ALU);
      set_source(u, 0, make_tag((2 + i) % BANKS, 3));
      next.group[alu[i]] = u;
    end
    run_group(next);
    foreach (alu[i]) begin
      if (!next.ar_kill[alu[i]]) error("following group not killed by the testbench repair");
    end
    if (vif.rd_valid != '0) begin
      error($sformatf(
            "killed following group entered the read stage (vif.rd_valid %b)", vif.rd_valid));
    end else begin
      $display("  following group dropped");
    end
    idle(4);
  endtask

  // Place a write to bank 2 at column target on a port and cycle
  function arb_uop writer(int port, int cls, int tag_row);
    arb_uop u = blank(port, cls);
    set_dest(u, make_tag(2, tag_row));
    return u;
  endfunction

  // Fill write column X of bank 2, and X+1 too for a triple, then send ALU writes to X
  task test_write_slots(bit triple);
    int long_ports[$];
    int alu[$];
    int long_cls[W];
    int start = cycle;
    int target;
    int alu_cycle;
    int claims_x = 0;
    int claims_x1 = 0;
    arb_inputs plan[int];
    bit select_busy[int][int];
    bit result_busy[int][int];
    arb_uop claimants[$];

    // Find ports whose class is slower than the ALU
    for (int p = 0; p < W; p++) begin
      long_cls[p] = -1;
      if ((port_mask(p) & (1 << MASK_LOAD)) && LAT_LOAD > LAT_ALU) long_cls[p] = CLASS_LOAD;
      else if ((port_mask(p) & (1 << MASK_MUL)) && LAT_MUL > LAT_ALU) long_cls[p] = CLASS_MUL;
      if (long_cls[p] >= 0) long_ports.push_back(p);
    end
    require(long_ports.size() > 0, "a class slower than the ALU");
    target = start + 2 + LAT_MAX + 4;
    alu_cycle = target - 2 - LAT_ALU;

    // Claim column X, and X+1 for the triple, with earlier slow writes
    for (int pass = 0; pass < (triple ? 2 : 1); pass++) begin
      for (int k = 0; k < WRITE_PORTS; k++) begin
        bit placed = 1'b0;
        foreach (long_ports[i]) begin
          int p = long_ports[i];
          int lat = (long_cls[p] == CLASS_LOAD) ? LAT_LOAD : LAT_MUL;
          int when = target + pass - 2 - lat;
          if (placed || select_busy[p].exists(when) || result_busy[p].exists(target + pass))
            continue;
          if (!plan.exists(when)) plan[when] = new;
          plan[when].group[p] = writer(p, long_cls[p], 10 + 2 * k + pass);
          select_busy[p][when] = 1'b1;
          result_busy[p][target+pass] = 1'b1;
          placed = 1'b1;
          if (pass == 0) claims_x++;
          else claims_x1++;
        end
      end
    end
    require(claims_x == WRITE_PORTS && claims_x1 == (triple ? WRITE_PORTS : 0),
            "enough slow ports to fill the write columns");

    // Send ALU writes to X from ports with no result at X, youngest on the lowest port
    ports_of(CLASS_ALU, alu);
    if (!plan.exists(alu_cycle)) plan[alu_cycle] = new;
    foreach (alu[i]) begin
      int p = alu[i];
      arb_uop u;
      if (result_busy[p].exists(target) || select_busy[p].exists(alu_cycle)) continue;
      if (claimants.size() == WRITE_PORTS + 1) break;
      u = writer(p, CLASS_ALU, 20 + i);
      u.age = W - i;
      plan[alu_cycle].group[p] = u;
      claimants.push_front(u);
    end
    require(claimants.size() > (triple ? 0 : WRITE_PORTS), "enough ALU ports for the writes");
    claimants.sort(x) with (x.age);

    $display("phase: column %0d of bank 2 holds %0d earlier claims%s, %0d ALU writes aimed at it",
             target - start, claims_x, when(triple, ", and the next column too"), claimants.size());
    while (cycle <= alu_cycle) begin
      arb_inputs in;
      if (plan.exists(cycle)) in = plan[cycle];
      else in = new;
      foreach (in.group[p]) begin
        if (in.group[p] != null) in.group[p].entry = (cycle * W + p) % IQ_ENTRIES;
      end
      run_group(in);
    end

    // Older ALU writes take the hold slot until it is full, then the rest are killed
    foreach (claimants[i]) begin
      bit killed = triple || i >= WRITE_PORTS;
      expect_flags(claimants[i].port, 1'b0, killed, !killed,
                   triple ? "write triple" : "write hold");
    end
    idle(FILL_OFFSET + 2);
  endtask

  // Offer one fill and wait until it is taken
  task offer_fill(int thread, int rob, int tag, bit [63:0] data);
    offer = new;
    offer.thread = thread;
    offer.rob = rob;
    offer.tag = tag;
    offer.data = data;
    offer.dest_valid = data[0];
    offer_valid = 1'b1;
    for (int i = 0; i < 8 && offer_valid; i++) idle(1);
    if (offer_valid) error("fill not taken within 8 cycles");
  endtask

  task test_fill_column();
    int load[$];
    arb_inputs in;
    require(WRITE_PORTS == 1, "one write port per bank");
    require(LAT_LOAD == LAT_MAX, "loads of the longest latency");
    ports_of(CLASS_LOAD, load);
    $display("phase: a fill claims column %0d of bank 2", FILL_OFFSET);
    offer_fill(1 % THREADS, 5, make_tag(2, 7), 64'hF111);

    // Loads selected two cycles after the claim aim at the fill column
    $display("phase: loads reaching the fill column");
    idle(2);
    in = new;
    foreach (load[i]) begin
      arb_uop u;
      if (i > 1) break;
      u = writer(load[i], CLASS_LOAD, 40 + i);
      u.age = i;
      if (TWO_BEAT) begin
        set_source(u, 0, make_tag(3, 1));
        set_source(u, 1, make_tag(3, 2));
      end
      u.spec_self = 64'd1 << (load_index(load[i]) * SPEC_DEPTH);
      in.group[load[i]] = u;
    end
    run_group(in);
    foreach (load[i]) begin
      if (i > 1) break;
      expect_flags(load[i], 1'b0, i == 1, i == 0,
                   i == 0 ? "load at the fill column" : "second load at the fill column");
    end
    idle(FILL_OFFSET + 2);
  endtask

  task test_fill_handshake();
    arb_inputs in;
    $display("phase: one fill, claimed in the next cycle");
    offer_fill(0, 3, make_tag(4, 0), 64'h5);
    idle(2);

    $display("phase: pause claims and offer three fills");
    pause_on = 1'b1;
    idle(2);
    offer_fill(0, 20, make_tag(4, 1), 64'hA);
    offer_fill(0, 10, make_tag(4, 2), 64'hB);
    offer = new;
    offer.thread = 0;
    offer.rob = 11;
    offer.tag = make_tag(4, 3);
    offer.data = 64'hC;
    offer_valid = 1'b1;
    idle(3);
    if (!offer_valid) error("third fill taken with two fills held");
    else $display("  third fill waits with two held");

    // The flush keeps ROB ids up to 15, so it removes only the first fill
    $display("phase: flush the first fill's load");
    in = new;
    in.flush_valid = 1'b1;
    in.flush_thread = 0;
    in.flush_rob = 15;
    add_controls(in, 1'b0);
    run_cycle(in);
    idle(3);
    if (offer_valid) error("fill not taken after the flush freed a buffer entry");
    else $display("  third fill taken after the flush");

    $display("phase: release the pause, fills claimed in order");
    pause_on = 1'b0;
    idle(FILL_OFFSET + 4);
  endtask

  task test_two_beat();
    arb_inputs in;
    arb_uop u;
    arb_uop v;
    require(TWO_BEAT != 0, "one read port per bank");

    $display("phase: two-beat read, then a following micro-op in the same bank");
    in = new;
    u  = blank(0, CLASS_ALU);
    set_source(u, 0, make_tag(1, 2));
    set_source(u, 1, make_tag(1, 3));
    in.group[0] = u;
    run_group(in);
    if (!now.rd_valid[0] || now.rd_last[0]) error("first beat not shown with vif.rd_last low");
    in = new;
    v  = blank(1, CLASS_ALU);
    set_source(v, 0, make_tag(1, 5));
    v.age = 1;
    in.group[1] = v;
    run_group(in);
    if (!now.rd_valid[0] || !now.rd_last[0]) error("second beat not shown with vif.rd_last high");
    expect_flags(1, 1'b1, 1'b0, 1'b0, "bank busy with a second beat");
    idle(4);

    $display("phase: two-beat read, then a following micro-op in another bank");
    in = new;
    u  = blank(0, CLASS_ALU);
    set_source(u, 0, make_tag(1, 2));
    set_source(u, 1, make_tag(1, 3));
    in.group[0] = u;
    run_group(in);
    in = new;
    v  = blank(1, CLASS_ALU);
    set_source(v, 0, make_tag(2, 5));
    v.age = 1;
    in.group[1] = v;
    run_group(in);
    expect_flags(1, 1'b0, 1'b0, 1'b0, "other bank free");
    idle(4);

    $display("phase: two-beat read killed in its first beat");
    in = new;
    u  = blank(0, CLASS_ALU);
    set_source(u, 0, make_tag(1, 2));
    set_source(u, 1, make_tag(1, 3));
    in.group[0] = u;
    run_group(in);
    in = new;
    add_controls(in, 1'b0);
    in.rd_kill[0] = 1'b1;
    run_cycle(in);
    if (now.rd_valid[0]) error("second beat shown after a kill in the first beat");
    else $display("  second beat dropped");
    idle(4);
  endtask

  // Settings of the random tests
  function void set_mix(string name);
    valid_pct = 70;
    skip_pct  = 20;
    share_pct = 15;
    hot_pct   = 20;
    dest_pct  = 85;
    spec_pct  = 15;
    miss_pct  = 10;
    flush_pct = 3;
    fill_pct  = 20;
    pause_pct = 2;
    if (name == "random_hot") begin
      valid_pct = 95;
      hot_pct   = 70;
      skip_pct  = 10;
    end else if (name == "random_fill") begin
      fill_pct  = 70;
      pause_pct = 8;
      flush_pct = 6;
    end else if (name == "quiet") begin
      valid_pct = 0;
      skip_pct  = 0;
      share_pct = 0;
      fill_pct  = 0;
      flush_pct = 0;
      pause_pct = 0;
      miss_pct  = 0;
    end
  endfunction

  function new(virtual pyr_arb_if #(`PYR_UNIT_PARAMS) bus);
    vif = bus;
  endfunction

  task run();
    int cycles = 4000;
    int total;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "amber";
    void'($value$plusargs("cycles=%d", cycles));
    trace = $test$plusargs("trace");
    rng   = new({test_name, "/", seed_name});
    total = TWO_BEAT ? (1 << ARB_RULES) : (1 << ARB_RULES_ONE_BEAT);
    for (int r = 0; r < total; r++) begin
      arb_model m = new(r);
      models.push_back(m);
    end
    set_mix(test_name.substr(0, 5) == "random" ? test_name : "quiet");
    for (int t = 0; t < THREADS; t++) rob_next[t] = 16 * t;
    $display("pyr_arb test %s seed %s: W=%0d BANKS=%0d %0dR%0dW SKIP=%0d SHARE=%0d FILL_OFFSET=%0d",
             test_name, seed_name, W, BANKS, READ_PORTS, WRITE_PORTS, BYPASS_SKIP, READ_SHARE,
             FILL_OFFSET);

    @(negedge vif.clk);
    $display("phase: reset");
    apply_reset(4);

    case (test_name)
      "random", "random_hot", "random_fill": begin
        $display("phase: %0d random cycles", cycles / 2);
        run_random(cycles / 2);
        $display("phase: reset in mid-traffic");
        apply_reset(3);
        $display("phase: %0d random cycles", cycles / 2);
        run_random(cycles / 2);
      end
      "read_order": test_read_order();
      "skip": test_skip();
      "share": test_share();
      "conflict_kill": test_conflict_kill();
      "write_hold": test_write_slots(1'b0);
      "write_triple": test_write_slots(1'b1);
      "fill_column": test_fill_column();
      "fill_handshake": test_fill_handshake();
      "two_beat": test_two_beat();
      default: error($sformatf("unknown test %s", test_name));
    endcase
    idle(2);

    // Report the readings of the open rules the design still matches
    if (models.size() > 0 && models.size() < total) begin
      $display("open rules: %0d of %0d readings still match", models.size(), total);
      foreach (models[i]) begin
        if (i < 4) $display("  matching reading [%s]", models[i].describe());
      end
    end
    if (idle_reads > 0) begin
      error($sformatf("%0d file reads for sources whose valid bit is low", idle_reads));
    end
    if (late_flushes > 0) begin
      $display("note: %0d micro-ops dropped in arbitration for the last cycle's flush",
               late_flushes);
    end
    if (errors == 0) begin
      $display("PASS pyr_arb %s %s (%0d cycles)", test_name, seed_name, cycle);
    end else begin
      $display("FAIL pyr_arb %s %s: %0d errors", test_name, seed_name, errors);
    end
    $finish;
  endtask
endclass

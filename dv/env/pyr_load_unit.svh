// Load unit model

class pyr_load_op;
  pyr_uop uop;
  int thread;
  int rob;
  int tag;
  bit dest_valid;
  int port;
  bit hit;
  int delay;
  int ready_cycle;
  bit silent;
  bit [63:0] data;
endclass

class pyr_load_rule;
  int thread = -1;
  int rob = -1;
  int count = 1;
  bit hit;
  bit silent;
  int fill_delay = -1;
endclass

class pyr_load_unit;
  pyr_tb_cfg cfg;
  pyr_exec_unit exec;

  int hit_percent = 90;
  int fill_delay_max = 24;

  pyr_load_rule rules[$];
  pyr_load_op resolutions[longint];
  pyr_load_op fills[$];
  pyr_load_op offered;

  // Loads whose hit or miss was left off the port, for the test to handle
  pyr_load_op silenced[$];

  int loads;
  int misses;

  function new(pyr_tb_cfg cfg, pyr_exec_unit exec);
    this.cfg  = cfg;
    this.exec = exec;
  endfunction

  function void reset();
    resolutions.delete();
    fills.delete();
    silenced.delete();
    offered = null;
  endfunction

  // Force the outcome of coming loads of a thread, or of one ROB id
  function void force_outcome(int thread, int rob, bit hit, int fill_delay, int count);
    pyr_load_rule rule = new();
    rule.thread = thread;
    rule.rob = rob;
    rule.hit = hit;
    rule.fill_delay = fill_delay;
    rule.count = count;
    rules.push_back(rule);
  endfunction

  // Leave the hit or miss of coming loads off the port, and present their
  // result as for a hit. This breaks the load unit's rule on purpose.
  function void force_silent(int thread, int rob, int count);
    pyr_load_rule rule = new();
    rule.thread = thread;
    rule.rob = rob;
    rule.hit = 1;
    rule.silent = 1;
    rule.count = count;
    rules.push_back(rule);
  endfunction

  // Decide hit or miss and schedule the resolution
  function void issue(int cycle, int port, pyr_uop uop, int thread, int rob, int tag,
                      bit dest_valid, bit [63:0] op0, bit [63:0] op1);
    pyr_load_op op = new();
    longint k;
    int unsigned serial = (uop != null) ? uop.id : 0;
    op.uop = uop;
    op.thread = thread;
    op.rob = rob;
    op.tag = tag;
    op.dest_valid = dest_valid;
    op.port = port;
    op.data = pyr_load_value(op0, op1, serial, cfg.data_bits);
    op.hit = $urandom_range(99) < hit_percent;
    op.delay = $urandom_range(fill_delay_max);

    // Apply the first matching forced outcome
    foreach (rules[i]) begin
      if ((rules[i].thread < 0 || rules[i].thread == thread) &&
          (rules[i].rob < 0 || rules[i].rob == rob)) begin
        op.hit = rules[i].hit;
        op.silent = rules[i].silent;
        if (rules[i].fill_delay >= 0) op.delay = rules[i].fill_delay;
        if (rules[i].count > 0 && --rules[i].count == 0) rules.delete(i);
        break;
      end
    end

    if (uop != null) begin
      uop.load_hit   = int'(op.hit);
      uop.fill_delay = op.delay;
    end
    loads++;
    if (!op.hit) misses++;

    k = (longint'(cycle) + longint'(cfg.lat_load) - 2) * 16 + longint'(cfg.load_index(port));
    resolutions[k] = op;
    op.ready_cycle = cycle + cfg.lat_load + op.delay;
    if (op.hit) exec.schedule(cycle + cfg.lat_load, port, op.data);
  endfunction

  // Resolution due on a load port this cycle, and the fill it starts
  function pyr_load_op resolution(int cycle, int index);
    longint k = longint'(cycle) * 16 + longint'(index);
    pyr_load_op op;
    if (!resolutions.exists(k)) return null;
    op = resolutions[k];
    resolutions.delete(k);
    if (op.silent) begin
      silenced.push_back(op);
      return null;
    end
    if (!op.hit && op.uop != null && !op.uop.removed) fills.push_back(op);
    return op;
  endfunction

  // Fill to present, held until taken
  function pyr_load_op next_fill(int cycle);
    int best = -1;
    if (offered != null) return offered;
    foreach (fills[i]) begin
      if (fills[i].ready_cycle <= cycle && (best < 0 || fills[i].ready_cycle < fills[best].ready_cycle))
        best = i;
    end
    if (best < 0) return null;
    offered = fills[best];
    fills.delete(best);
    return offered;
  endfunction

  function void fill_taken();
    offered = null;
  endfunction

  // Forget fills of removed loads
  function void drop_removed();
    if (offered != null && offered.uop != null && offered.uop.removed) offered = null;
    for (int i = fills.size() - 1; i >= 0; i--) begin
      if (fills[i].uop != null && fills[i].uop.removed) fills.delete(i);
    end
  endfunction

  function int pending();
    return fills.size() + (offered != null) + resolutions.size();
  endfunction
endclass

// Arbitration stage reference

// Micro-op in the arbitration stage
class arb_uop;
  int port;
  int entry;
  int thread;
  int rob;
  int opcode;
  int cls;
  bit src_valid[2];
  int src_tag[2];
  bit dest_valid;
  int dest_tag;
  bit two_beat;
  bit [63:0] spec;
  bit [63:0] spec_self;
  int age;
  bit skip[2];

  function string describe();
    string beats = two_beat ? " two-beat" : " one-beat";
    return $sformatf(
        "port %0d entry %0d t%0d rob 0x%0h cls %0d src %s%0d/%s%0d dest %s%0d%s",
        port,
        entry,
        thread,
        rob,
        cls,
        src_valid[0] ? "" : "-",
        src_tag[0],
        src_valid[1] ? "" : "-",
        src_tag[1],
        dest_valid ? "" : "-",
        dest_tag,
        beats
    );
  endfunction
endclass

// Inputs of one cycle
class arb_inputs;
  arb_uop group[ISSUE_WIDTH];
  bit ar_kill[ISSUE_WIDTH];
  bit ar_flush[ISSUE_WIDTH];
  bit rd_kill[ISSUE_WIDTH];
  bit rd_flush[ISSUE_WIDTH];
  bit [63:0] spec_hit;
  bit pause;
  bit flush_valid;
  int flush_thread;
  int flush_rob;
  bit fill_valid;
  int fill_thread;
  int fill_rob;
  int fill_tag;
  bit [63:0] fill_data;
  bit fill_dest_valid;
  bit fill_taken;
endclass

// Outputs sampled in one cycle
class arb_outputs;
  bit rd_valid[ISSUE_WIDTH];
  bit rd_last[ISSUE_WIDTH];
  int rd_entry[ISSUE_WIDTH];
  int rd_thread[ISSUE_WIDTH];
  int rd_rob[ISSUE_WIDTH];
  int rd_opcode[ISSUE_WIDTH];
  int rd_class[ISSUE_WIDTH];
  bit rd_src_valid[ISSUE_WIDTH][2];
  int rd_src_tag[ISSUE_WIDTH][2];
  bit rd_dest_valid[ISSUE_WIDTH];
  int rd_dest_tag[ISSUE_WIDTH];
  bit rd_two_beat[ISSUE_WIDTH];
  bit rd_hold[ISSUE_WIDTH];
  bit rd_conflict_read[ISSUE_WIDTH];
  bit rd_conflict_write[ISSUE_WIDTH];
  bit [63:0] rd_spec[ISSUE_WIDTH];
  bit [63:0] rd_spec_self[ISSUE_WIDTH];
  bit slot_read[OPERANDS];
  int slot_port[OPERANDS];
  bit fill_ready;
  bit claim_valid;
  int claim_thread;
  int claim_rob;
  int claim_tag;
  bit [63:0] claim_data;
  bit claim_dest_valid;
endclass

// Fill held in the fill buffer
class arb_fill;
  int thread;
  int rob;
  int tag;
  bit [63:0] data;
  bit dest_valid;
endclass

// Expected read-stage content of one port
class arb_stage;
  arb_uop uop;
  bit second_beat;
  bit read_killed;
  bit write_killed;
  bit hold;
  bit [63:0] spec;
  int first_operand;
  int second_operand;
  bit reserves;
  int reserve_tag;
endclass

// Rules the specification leaves open
//
// Each model instance follows one combination. An instance is dropped at its
// first mismatch, and the test fails when none is left.
typedef enum int {
  RULE_KILLED_TAKE_PART = 0,
  RULE_FLUSHED_TAKE_PART = 1,
  RULE_READ_KILLED_CLAIM = 2,
  RULE_FILL_CLAIM_FLUSHED = 3,
  RULE_KILLED_CLAIMS_KEPT = 4,
  RULE_FILL_CLAIM_WAITS = 5,
  RULE_HOLDS_AFTER_FIRST_CLAIMS = 6,
  RULE_TWO_BEAT_SOURCE1_FIRST = 7,
  RULE_TWO_BEAT_KILLED_RESERVES = 8,
  RULE_TWO_BEAT_SHARE_SECOND = 9,
  RULE_TWO_BEAT_SKIP_AWARE = 10,
  RULE_TWO_BEAT_SPEC_UPDATE = 11,
  RULE_TWO_BEAT_RESERVE_IF_READ = 12
} arb_rule_e;

localparam int ARB_RULES = 13;
localparam int ARB_RULES_ONE_BEAT = 7;

function automatic string arb_rule_name(int rule);
  case (rule)
    RULE_KILLED_TAKE_PART: return "killed-in-arbitration micro-ops take ports and slots";
    RULE_FLUSHED_TAKE_PART: return "flushed-in-arbitration micro-ops take ports and slots";
    RULE_READ_KILLED_CLAIM: return "read-killed micro-ops claim write slots within their group";
    RULE_KILLED_CLAIMS_KEPT: return "claims of micro-ops killed in arbitration stay in the table";
    RULE_FILL_CLAIM_WAITS: return "no fill claims in a cycle whose flush removes the oldest fill";
    RULE_HOLDS_AFTER_FIRST_CLAIMS: return "the group's hold claims follow all of its first claims";
    RULE_FILL_CLAIM_FLUSHED: return "a fill removed in its claim cycle is still claimed";
    RULE_TWO_BEAT_SOURCE1_FIRST: return "two-beat reads source 1 first";
    RULE_TWO_BEAT_KILLED_RESERVES:
    return "a two-beat killed in its first beat keeps its second-beat port";
    RULE_TWO_BEAT_SHARE_SECOND: return "second-beat reads are shared like first-beat reads";
    RULE_TWO_BEAT_SKIP_AWARE:
    return "a two-beat with a skipped source reads the other in its first beat";
    RULE_TWO_BEAT_RESERVE_IF_READ:
    return "the second-beat port is kept only for an operand that reads";
    RULE_TWO_BEAT_SPEC_UPDATE: return "hits of the first read cycle clear the second beat's bits";
    default: return "unknown rule";
  endcase
endfunction

class arb_model;
  int rules;
  string failure;
  int held_start;
  int cycle_now;

  arb_stage rd[ISSUE_WIDTH];
  arb_fill held[$];
  int claims[int][int];
  bit pause_history[2];

  function new(int choice);
    rules = choice;
    reset();
  endfunction

  function bit rule(arb_rule_e which);
    return rules[which];
  endfunction

  function void reset();
    for (int p = 0; p < ISSUE_WIDTH; p++) rd[p] = null;
    held.delete();
    claims.delete();
    held_start = 0;
    pause_history = '{0, 0};
  endfunction

  function int latency(int cls);
    case (cls)
      CLASS_MUL: return LAT_MUL;
      CLASS_LOAD: return LAT_LOAD;
      default: return LAT_ALU;
    endcase
  endfunction

  function bit removes(arb_inputs in, int thread, int rob);
    int mask = (1 << (ROB_BITS - 1)) - 1;
    bit wrap_a = rob[ROB_BITS-1];
    bit wrap_b = in.flush_rob[ROB_BITS-1];
    if (!in.flush_valid || thread != in.flush_thread) return 0;
    if (wrap_a == wrap_b) return (rob & mask) > (in.flush_rob & mask);
    return (rob & mask) < (in.flush_rob & mask);
  endfunction

  function bit skipped(arb_uop u, int s);
    return BYPASS_SKIP != 0 && u.skip[s];
  endfunction

  function int count_in(ref int table_of[int][int], input int column, input int bank);
    if (!table_of.exists(column) || !table_of[column].exists(bank)) return 0;
    return table_of[column][bank];
  endfunction

  function int claim_count(int column, int bank);
    return count_in(claims, column, bank);
  endfunction

  function void claim(int column, int bank);
    claims[column][bank] = claim_count(column, bank) + 1;
  endfunction

  // Claim the first write slot of a micro-op, or its hold slot one cycle later
  function bit take_slot(ref int view[int][int], input arb_inputs in, input arb_uop u,
                         input arb_stage s, input int delay);
    int column = cycle_now + 2 + latency(u.cls) + (u.two_beat ? 1 : 0) + delay;
    int bank = u.dest_tag % BANKS;
    if (count_in(view, column, bank) >= WRITE_PORTS) return 0;
    view[column][bank] = count_in(view, column, bank) + 1;
    s.hold = delay != 0;

    // Keep the claim unless the micro-op dies in this cycle
    if (!(s.read_killed || in.ar_kill[u.port] || in.ar_flush[u.port]) || rule(
            RULE_KILLED_CLAIMS_KEPT
        )) begin
      claim(column, bank);
    end
    return 1;
  endfunction

  // Set the beats of a two-beat read
  function void plan_beats(arb_stage s);
    int first = rule(RULE_TWO_BEAT_SOURCE1_FIRST) ? 1 : 0;
    int second = 1 - first;
    arb_uop u = s.uop;
    s.first_operand = -1;
    s.second_operand = -1;
    s.reserves = 0;
    if (!u.two_beat) return;
    if (rule(RULE_TWO_BEAT_SKIP_AWARE)) begin
      if (!skipped(u, first)) s.first_operand = first;
      if (!skipped(u, second)) begin
        if (s.first_operand < 0) s.first_operand = second;
        else s.second_operand = second;
      end
    end else begin
      if (!skipped(u, first)) s.first_operand = first;
      if (!skipped(u, second)) s.second_operand = second;
    end
    s.reserves = !rule(RULE_TWO_BEAT_RESERVE_IF_READ) || s.second_operand >= 0;
    s.reserve_tag = (s.second_operand >= 0) ? u.src_tag[s.second_operand] : u.src_tag[second];
  endfunction

  // Advance one cycle and check the claim made in it
  function void step(arb_inputs in, arb_outputs out, int cycle);
    arb_stage next[ISSUE_WIDTH];
    arb_uop order[$];
    int reserve_bank = -1;
    int reserve_tag = -1;
    int granted[int];
    bit key_granted[string];

    cycle_now = cycle;

    // Find the port the second beat of a two-beat read still needs
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      arb_stage s = rd[p];
      if (s == null || !s.uop.two_beat || s.second_beat || !s.reserves) continue;
      if ((in.rd_kill[p] || in.rd_flush[p]) && !rule(RULE_TWO_BEAT_KILLED_RESERVES)) continue;
      reserve_tag  = s.reserve_tag;
      reserve_bank = reserve_tag % BANKS;
    end

    // Collect the micro-ops that take part, oldest first
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      arb_uop u = in.group[p];
      next[p] = null;
      if (u == null) continue;
      next[p] = new;
      next[p].uop = u;
      next[p].spec = u.spec & ~in.spec_hit;
      plan_beats(next[p]);
      if (in.ar_kill[p] && !rule(RULE_KILLED_TAKE_PART)) continue;
      if (in.ar_flush[p] && !rule(RULE_FLUSHED_TAKE_PART)) continue;
      order.push_back(u);
    end
    order.sort(x) with (x.age);

    // Grant bank read ports in age order, the first source before the second
    foreach (order[i]) begin
      arb_uop u = order[i];
      arb_stage s = next[u.port];
      int operands[$];

      if (u.two_beat) begin
        if (s.first_operand >= 0) operands.push_back(s.first_operand);
      end else begin
        for (int o = 0; o < 2; o++) begin
          if (!u.src_valid[o] || skipped(u, o)) continue;
          if (o == 1 && u.src_valid[0] && u.src_tag[0] == u.src_tag[1]) continue;
          operands.push_back(o);
        end
      end

      foreach (operands[k]) begin
        int tag = u.src_tag[operands[k]];
        int bank = tag % BANKS;
        int ports = READ_PORTS - ((bank == reserve_bank) ? 1 : 0);
        string key = READ_SHARE ? $sformatf("%0d", tag) : $sformatf("%0d/%0d", u.port, tag);
        if (READ_SHARE && rule(RULE_TWO_BEAT_SHARE_SECOND) && tag == reserve_tag) continue;
        if (key_granted.exists(key)) begin
          if (!key_granted[key]) s.read_killed = 1;
          continue;
        end
        if (!granted.exists(bank)) granted[bank] = 0;
        if (granted[bank] < ports) begin
          granted[bank]++;
          key_granted[key] = 1;
        end else begin
          key_granted[key] = 0;
          s.read_killed = 1;
        end
      end
    end

    // Grant the second beats of two-beat reads in age order, one cycle later
    begin
      int granted_second[int];
      bit second_granted[string];
      foreach (order[i]) begin
        arb_uop u = order[i];
        arb_stage s = next[u.port];
        int tag;
        int bank;
        string key;
        if (!u.two_beat || !s.reserves) continue;
        tag = s.reserve_tag;
        bank = tag % BANKS;
        key = (READ_SHARE && rule(RULE_TWO_BEAT_SHARE_SECOND)) ? $sformatf("%0d", tag) :
            $sformatf("%0d/%0d", u.port, tag);
        if (second_granted.exists(key)) begin
          if (!second_granted[key]) s.read_killed = 1;
          continue;
        end
        if (!granted_second.exists(bank)) granted_second[bank] = 0;
        second_granted[key] = granted_second[bank] < READ_PORTS;
        if (second_granted[key]) granted_second[bank]++;
        else s.read_killed = 1;
      end
    end

    // Claim write slots in age order after the claims already made
    begin
      int view[int][int];
      arb_uop losers[$];
      view = claims;
      foreach (order[i]) begin
        arb_uop   u = order[i];
        arb_stage s = next[u.port];
        if (!u.dest_valid) continue;
        if (s.read_killed && !rule(RULE_READ_KILLED_CLAIM)) continue;
        if (!take_slot(view, in, u, s, 0)) begin
          if (rule(RULE_HOLDS_AFTER_FIRST_CLAIMS)) losers.push_back(u);
          else if (!take_slot(view, in, u, s, 1)) s.write_killed = 1;
        end
      end
      foreach (losers[i]) begin
        if (!take_slot(view, in, losers[i], next[losers[i].port], 1)) begin
          next[losers[i].port].write_killed = 1;
        end
      end
    end

    step_fill(in, out, cycle);

    // Drop micro-ops killed or flushed in arbitration, and carry second beats
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      if (next[p] != null && (in.ar_kill[p] || in.ar_flush[p])) next[p] = null;
      if (next[p] == null && rd[p] != null && rd[p].uop.two_beat && !rd[p].second_beat
          && !in.rd_kill[p] && !in.rd_flush[p]) begin
        next[p] = new rd[p];
        next[p].second_beat = 1;
        if (rule(RULE_TWO_BEAT_SPEC_UPDATE)) next[p].spec = rd[p].spec & ~in.spec_hit;
      end
    end
    rd = next;

    // Forget columns already written
    begin
      int stale[$];
      foreach (claims[column]) begin
        if (column < cycle) stale.push_back(column);
      end
      foreach (stale[i]) claims.delete(stale[i]);
    end
  endfunction

  function bit same_claim(arb_fill f, arb_outputs out);
    return out.claim_thread == f.thread && out.claim_rob == f.rob && out.claim_tag == f.tag
        && out.claim_data == f.data && out.claim_dest_valid == f.dest_valid;
  endfunction

  // Claim the oldest held fill and take the offered one
  function void step_fill(arb_inputs in, arb_outputs out, int cycle);
    arb_fill claimed = null;
    int index = -1;
    arb_fill kept[$];

    held_start = held.size();
    if (rule(
            RULE_FILL_CLAIM_WAITS
        ) && !rule(
            RULE_FILL_CLAIM_FLUSHED
        ) && held.size() > 0 && removes(
            in, held[0].thread, held[0].rob
        )) begin
      index = -2;
    end
    if (!in.pause && index == -1) begin
      foreach (held[i]) begin
        if (index < 0 && (rule(
                RULE_FILL_CLAIM_FLUSHED
            ) || !removes(
                in, held[i].thread, held[i].rob
            ))) begin
          index = i;
        end
      end
    end

    if (index >= 0) claimed = held[index];
    else index = -1;
    if (claimed == null && out.claim_valid) begin
      note(cycle, "fill claimed with no fill due");
    end else if (claimed != null && !out.claim_valid) begin
      note(cycle, $sformatf(
           "fill t%0d rob 0x%0h tag %0d not claimed", claimed.thread, claimed.rob, claimed.tag));
    end else if (claimed != null && !same_claim(claimed, out)) begin
      note(cycle, $sformatf(
           "claimed t%0d rob 0x%0h tag %0d data %h dest %0d, expected t%0d rob 0x%0h tag %0d data %h dest %0d",
           out.claim_thread,
           out.claim_rob,
           out.claim_tag,
           out.claim_data,
           out.claim_dest_valid,
           claimed.thread,
           claimed.rob,
           claimed.tag,
           claimed.data,
           claimed.dest_valid
           ));
    end

    // Give the fill its column, which no micro-op can have claimed yet
    if (claimed != null) begin
      int column = cycle + FILL_OFFSET;
      if (claim_count(column, claimed.tag % BANKS) >= WRITE_PORTS) begin
        note(cycle, "fill column already full in the reference");
      end
      claim(column, claimed.tag % BANKS);
    end

    foreach (held[i]) begin
      if (i != index && !removes(in, held[i].thread, held[i].rob)) kept.push_back(held[i]);
    end
    if (in.fill_taken && !removes(in, in.fill_thread, in.fill_rob)) begin
      arb_fill f = new;
      f.thread = in.fill_thread;
      f.rob = in.fill_rob;
      f.tag = in.fill_tag;
      f.data = in.fill_data;
      f.dest_valid = in.fill_dest_valid;
      kept.push_back(f);
    end
    if (kept.size() > 2) note(cycle, "fill taken with two fills held");
    while (kept.size() > 2) void'(kept.pop_back());
    held = kept;
    pause_history = '{in.pause, pause_history[0]};
  endfunction

  // Check the ready output against the fills held at the start of the cycle
  function void check_ready(arb_outputs out, bit pause_now, int cycle);
    if (!out.fill_ready && held.size() < 2 && !pause_now && !pause_history[0]) begin
      note(cycle, $sformatf("s_fill_ready low with %0d fills held and no guard pause", held.size()
           ));
    end
  endfunction

  // Compare the read stage of this cycle
  function void check_read_stage(arb_outputs out, int cycle);
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      arb_stage s = rd[p];
      arb_uop u;
      bit survivor;

      if (s == null) begin
        if (out.rd_valid[p]) note(cycle, $sformatf("port %0d: rd_valid with no micro-op", p));
        continue;
      end
      u = s.uop;
      if (!out.rd_valid[p]) begin
        note(cycle, $sformatf("port %0d: rd_valid low for %s", p, u.describe()));
        continue;
      end

      // Check the payload
      if (out.rd_entry[p] != u.entry || out.rd_thread[p] != u.thread || out.rd_rob[p] != u.rob
          || out.rd_opcode[p] != u.opcode || out.rd_class[p] != u.cls
          || out.rd_dest_valid[p] != u.dest_valid
          || (u.dest_valid && out.rd_dest_tag[p] != u.dest_tag)
          || out.rd_two_beat[p] != u.two_beat) begin
        note(cycle, $sformatf("port %0d: payload differs from %s", p, u.describe()));
      end
      for (int o = 0; o < 2; o++) begin
        if (out.rd_src_valid[p][o] != u.src_valid[o]
            || (u.src_valid[o] && out.rd_src_tag[p][o] != u.src_tag[o])) begin
          note(cycle, $sformatf("port %0d: source %0d differs from %s", p, o, u.describe()));
        end
      end
      if (out.rd_last[p] != (!u.two_beat || s.second_beat)) begin
        note(cycle, $sformatf(
             "port %0d: rd_last %0d in beat %0d", p, out.rd_last[p], s.second_beat ? 2 : 1));
      end
      if (out.rd_spec[p] != s.spec || out.rd_spec_self[p] != u.spec_self) begin
        note(cycle, $sformatf(
             "port %0d: rd_spec %h/%h, expected %h/%h",
             p,
             out.rd_spec[p],
             out.rd_spec_self[p],
             s.spec,
             u.spec_self
             ));
      end

      // Check the conflict decision, made once in the first beat
      if (s.second_beat) begin
        if (out.rd_conflict_read[p] || out.rd_conflict_write[p]) begin
          note(cycle, $sformatf("port %0d: conflict flagged in the second beat", p));
        end
      end else if (out.rd_conflict_read[p] != s.read_killed
                   || out.rd_conflict_write[p] != s.write_killed) begin
        note(cycle, $sformatf(
             "port %0d: conflict read %0d write %0d, expected %0d %0d for %s",
             p,
             out.rd_conflict_read[p],
             out.rd_conflict_write[p],
             s.read_killed,
             s.write_killed,
             u.describe()
             ));
      end
      survivor = !s.read_killed && !s.write_killed;
      if (survivor && u.dest_valid && out.rd_hold[p] != s.hold) begin
        note(cycle, $sformatf(
             "port %0d: rd_hold %0d, expected %0d for %s", p, out.rd_hold[p], s.hold, u.describe()
             ));
      end

      // Check which operand slots read the file
      if (survivor) begin
        for (int o = 0; o < 2; o++) begin
          bit expected;
          if (u.two_beat) begin
            expected = (s.second_beat ? s.second_operand : s.first_operand) == o;
          end else begin
            expected = u.src_valid[o] && !skipped(u, o);
          end
          if (!u.src_valid[o]) continue;
          if (out.slot_read[2*p+o] != expected) begin
            note(cycle, $sformatf(
                 "port %0d: rd_slot_read[%0d] %0d, expected %0d for %s",
                 p,
                 2 * p + o,
                 out.slot_read[2*p+o],
                 expected,
                 u.describe()
                 ));
          end
        end
      end
    end

    // Without read sharing, two micro-ops never read through one port
    if (!READ_SHARE) begin
      for (int a = 0; a < OPERANDS; a++) begin
        for (int b = a + 1; b < OPERANDS; b++) begin
          if (a / 2 != b / 2 && out.slot_read[a] && out.slot_read[b]
              && out.slot_port[a] == out.slot_port[b]
              && survives(
                  a / 2
              ) && survives(
                  b / 2
              )) begin
            note(
                cycle, $sformatf(
                "slots %0d and %0d share bank port %0d without read sharing", a, b, out.slot_port[a]
                ));
          end
        end
      end
    end
  endfunction

  function bit survives(int p);
    return rd[p] != null && !rd[p].read_killed && !rd[p].write_killed;
  endfunction

  function void note(int cycle, string text);
    if (failure == "") failure = $sformatf("cycle %0d: %s", cycle, text);
  endfunction

  function string describe();
    string text = "";
    for (int r = 0; r < ARB_RULES; r++) begin
      if (rules[r]) text = {text, (text == "") ? "" : "; ", arb_rule_name(r)};
    end
    return (text == "") ? "no optional rule" : text;
  endfunction
endclass

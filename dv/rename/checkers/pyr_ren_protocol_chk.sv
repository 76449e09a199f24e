// Rename port protocol checker

module pyr_ren_protocol_chk #(
    parameter THREADS = 4,
    parameter AREGS = 32,
    parameter PREGS = 512,
    parameter WIDTH = 8,
    parameter ROB_BITS = 8,
    parameter CKPTS = 8,
    parameter WR_LANES = 17,
    parameter OP_BITS = 8
) (
    input wire clk,
    input wire rst,

    // Rename input
    input wire [WIDTH-1:0] s_ren_valid,
    input wire [THREADS-1:0] s_ren_ready,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_ren_thread,
    input wire [WIDTH-1:0] s_ren_src0_valid,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src0_areg,
    input wire [WIDTH-1:0] s_ren_src1_valid,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src1_areg,
    input wire [WIDTH-1:0] s_ren_dest_valid,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_dest_areg,

    // Dispatch
    input wire [WIDTH-1:0] m_disp_valid,
    input wire [WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] m_disp_thread,
    input wire [WIDTH*ROB_BITS-1:0] m_disp_rob,
    input wire [WIDTH-1:0] m_disp_dest_valid,
    input wire [WIDTH*$clog2(PREGS)-1:0] m_disp_dest_tag,

    // Written tags
    input wire [WR_LANES-1:0] s_wr_valid,
    input wire [WR_LANES*$clog2(PREGS)-1:0] s_wr_tag,

    // Commit
    input wire [WIDTH-1:0] s_cmt_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_cmt_thread,
    input wire [WIDTH*ROB_BITS-1:0] s_cmt_rob,

    // Flush
    input wire s_flush_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob
);

  `include "pyr_ren_defs.vh"

  localparam NEVER = -1;

  // Rules, each with its own name for +ren_expect
  typedef enum int {
    REN_GAP,
    REN_NOT_READY,
    REN_AREG,
    REN_UNWRITTEN,
    CMT_GAP,
    CMT_ORDER,
    CMT_UNSHOWN,
    CMT_EXCESS,
    FLUSH_WINDOW,
    FLUSH_UNSHOWN,
    WR_FREE
  } rule_e;

  localparam RULES = 11;

  function automatic string rule_name(input int rule);
    case (rule)
      REN_GAP: return "ren_gap";
      REN_NOT_READY: return "ren_not_ready";
      REN_AREG: return "ren_areg";
      REN_UNWRITTEN: return "ren_unwritten";
      CMT_GAP: return "cmt_gap";
      CMT_ORDER: return "cmt_order";
      CMT_UNSHOWN: return "cmt_unshown";
      CMT_EXCESS: return "cmt_excess";
      FLUSH_WINDOW: return "flush_window";
      FLUSH_UNSHOWN: return "flush_unshown";
      default: return "wr_free";
    endcase
  endfunction

  // A tag as seen from the ports: held by a micro-op shown or by a map,
  // free, or removed by a flush and waiting for a release the ports do not
  // show
  typedef enum logic [1:0] {
    TAG_HELD,
    TAG_FREE,
    TAG_REMOVED
  } tag_state_e;

  // One micro-op in flight, by log index
  typedef struct {
    bit dest;
    logic [AREG_BITS-1:0] areg;
    bit shown;
    bit known;
    logic [TAG_BITS-1:0] tag;
    int renamed;
  } entry_t;

  // Model of every thread
  entry_t entry[THREADS][LOG_DEPTH];
  logic [ROB_BITS-1:0] next_id[THREADS];
  logic [ROB_BITS-1:0] last_id[THREADS];
  bit [AREGS-1:0] cmt_written[THREADS];
  bit [AREGS-1:0] spec_written[THREADS];
  logic [TAG_BITS-1:0] cmap_tag[THREADS][AREGS];
  bit cmap_known[THREADS][AREGS];

  // Tags
  tag_state_e tag_state[PREGS];
  int tag_free_from[PREGS];
  int tag_write[PREGS];

  // Flush taken in this cycle
  bit flush_take;
  int flush_thread;
  logic [ROB_BITS-1:0] flush_id;

  int cycle;
  int groups_seen;
  int reads_seen;
  int commits_seen;
  int flushes_seen;
  int writes_seen;
  int fired[RULES];
  bit expected[RULES];

  // Count an error, or a note when the test expects the rule
  task automatic report(input int rule, input string text);
    fired[rule] = fired[rule] + 1;
    if (expected[rule]) begin
      $display("[protocol] note, expected %s: cycle %0d, %s", rule_name(rule), cycle, text);
    end else begin
      $error("[protocol] %s: cycle %0d, %s", rule_name(rule), cycle, text);
    end
  endtask

  // Read the rules a test expects, as +ren_expect=rule[,rule]
  task automatic expect_rule(input string name);
    for (int rule = 0; rule < RULES; rule++) begin
      if (rule_name(rule) == name) begin
        expected[rule] = 1'b1;
        $display("[protocol] expecting %s to fire", name);
        return;
      end
    end
    $fatal(1, "[protocol] +ren_expect names no rule: %s", name);
  endtask

  initial begin
    string list;
    int start;
    if ($value$plusargs("ren_expect=%s", list)) begin
      start = 0;
      for (int i = 0; i <= list.len(); i++) begin
        if (i == list.len() || list[i] == ",") begin
          expect_rule(list.substr(start, i - 1));
          start = i + 1;
        end
      end
    end
  end

  // Fields
  function automatic bit areg_ok(input logic [AREG_BITS-1:0] areg);
    return int'(areg) < AREGS;
  endfunction

  function automatic int log_index(input logic [ROB_BITS-1:0] id);
    return int'(id) % LOG_DEPTH;
  endfunction

  function automatic int leading_slots(input logic [WIDTH-1:0] valid);
    for (int i = 0; i < WIDTH; i++) begin
      if (!valid[i]) return i;
    end
    return WIDTH;
  endfunction

  function automatic int in_flight(input int thread);
    return int'(ROB_BITS'(next_id[thread] - last_id[thread] - 1'b1));
  endfunction

  // Operands out of range
  logic [WIDTH-1:0] areg_bad;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      areg_bad[i] = s_ren_valid[i] &&
          ((s_ren_src0_valid[i] && !areg_ok(s_ren_src0_areg[i*AREG_BITS+:AREG_BITS])) ||
           (s_ren_src1_valid[i] && !areg_ok(s_ren_src1_areg[i*AREG_BITS+:AREG_BITS])) ||
           (s_ren_dest_valid[i] && !areg_ok(s_ren_dest_areg[i*AREG_BITS+:AREG_BITS])));
    end
  end

  logic ren_thread_ready;

  assign ren_thread_ready = int'(s_ren_thread) < THREADS && s_ren_ready[s_ren_thread];

  // Group shape and ready-before-valid
  ren_gap :
  assert property (@(posedge clk) disable iff (rst) (s_ren_valid & (s_ren_valid + 1'b1)) == '0)
  else report(REN_GAP, $sformatf("rename valid %b has a gap", s_ren_valid));

  ren_not_ready :
  assert property (@(posedge clk) disable iff (rst) |s_ren_valid |-> ren_thread_ready)
  else
    report(REN_NOT_READY, $sformatf(
           "group offered for thread %0d, ready bits %b", s_ren_thread, s_ren_ready));

  ren_areg :
  assert property (@(posedge clk) disable iff (rst) areg_bad == '0)
  else report(REN_AREG, $sformatf("register number of %0d or above in slots %b", AREGS, areg_bad));

  cmt_gap :
  assert property (@(posedge clk) disable iff (rst) (s_cmt_valid & (s_cmt_valid + 1'b1)) == '0)
  else report(CMT_GAP, $sformatf("commit valid %b has a gap", s_cmt_valid));

  // Return the tags of the reset map and free every other tag
  task automatic reset_model();
    for (int t = 0; t < THREADS; t++) begin
      next_id[t] = '0;
      last_id[t] = '1;
      cmt_written[t] = '0;
      spec_written[t] = '0;
      for (int a = 0; a < AREGS; a++) begin
        cmap_tag[t][a]   = TAG_BITS'(t * AREGS + a);
        cmap_known[t][a] = 1'b1;
      end
      for (int i = 0; i < LOG_DEPTH; i++) begin
        entry[t][i] = '{default: 0};
      end
    end
    for (int tag = 0; tag < PREGS; tag++) begin
      tag_state[tag] = (tag < THREADS * AREGS) ? TAG_HELD : TAG_FREE;
      tag_free_from[tag] = 0;
      tag_write[tag] = NEVER;
    end
    flush_take = 1'b0;
  endtask

  // Move a committed micro-op into the committed map
  task automatic retire(input int thread, input logic [ROB_BITS-1:0] id);
    int a;
    int old;
    if (!entry[thread][log_index(id)].dest) return;
    a = int'(entry[thread][log_index(id)].areg);
    cmt_written[thread][a] = 1'b1;

    // Free the old tag from the end of the next cycle
    if (cmap_known[thread][a]) begin
      old = int'(cmap_tag[thread][a]);
      tag_state[old] = TAG_FREE;
      tag_free_from[old] = cycle + 2;
      tag_write[old] = NEVER;
    end
    cmap_tag[thread][a]   = entry[thread][log_index(id)].tag;
    cmap_known[thread][a] = entry[thread][log_index(id)].known;
  endtask

  // Commit the thread's oldest micro-ops
  task automatic check_commit();
    int thread;
    int slots;
    int count;
    logic [ROB_BITS-1:0] id;
    logic [ROB_BITS-1:0] seen;
    if (s_cmt_valid == '0) return;
    if (int'(s_cmt_thread) >= THREADS) begin
      report(CMT_EXCESS, $sformatf("commit names thread %0d", s_cmt_thread));
      return;
    end
    thread = int'(s_cmt_thread);
    slots  = leading_slots(s_cmt_valid);
    count  = slots;
    if (slots > in_flight(thread)) begin
      report(CMT_EXCESS, $sformatf(
             "thread %0d commits %0d micro-ops with %0d in flight", thread, slots, in_flight(thread)
             ));
      count = in_flight(thread);
    end

    for (int k = 0; k < count; k++) begin
      id   = ROB_BITS'(last_id[thread] + 1'b1 + ROB_BITS'(k));
      seen = s_cmt_rob[k*ROB_BITS+:ROB_BITS];
      if (seen != id) begin
        report(CMT_ORDER, $sformatf(
               "thread %0d slot %0d commits id %0d, oldest in flight is %0d", thread, k, seen, id));
      end
      if (!entry[thread][log_index(id)].shown) begin
        report(CMT_UNSHOWN, $sformatf("thread %0d commits id %0d before it is shown", thread, id));
      end
      retire(thread, id);
    end
    commits_seen += count;
    last_id[thread] = ROB_BITS'(last_id[thread] + ROB_BITS'(count));
  endtask

  // Check the flush against the window left by this cycle's commits
  task automatic check_flush();
    int thread;
    logic [ROB_BITS-1:0] offset;
    logic [ROB_BITS-1:0] span;
    flush_take = 1'b0;
    if (!s_flush_valid) return;
    if (int'(s_flush_thread) >= THREADS) begin
      report(FLUSH_WINDOW, $sformatf("flush names thread %0d", s_flush_thread));
      return;
    end
    thread = int'(s_flush_thread);
    offset = ROB_BITS'(s_flush_rob - last_id[thread]);
    span   = ROB_BITS'(next_id[thread] - last_id[thread]);
    if (offset >= span) begin
      report(FLUSH_WINDOW, $sformatf(
             "thread %0d flush at id %0d, window %0d to %0d",
             thread,
             s_flush_rob,
             last_id[thread],
             ROB_BITS'(next_id[thread] - 1'b1)
             ));
      return;
    end
    if (offset != 0 && !entry[thread][log_index(s_flush_rob)].shown) begin
      report(FLUSH_UNSHOWN, $sformatf(
             "thread %0d flush at id %0d, not yet shown", thread, s_flush_rob));
    end
    flush_take = 1'b1;
    flushes_seen++;
    flush_thread = thread;
    flush_id = s_flush_rob;
  endtask

  // Check the reads of a kept group and enter its micro-ops
  task automatic check_rename();
    int thread;
    int slots;
    int index;
    bit [AREGS-1:0] written;
    bit reading;
    logic [AREG_BITS-1:0] src[2];
    logic [AREG_BITS-1:0] dest;
    if (!s_ren_valid[0] || !ren_thread_ready) return;
    thread = int'(s_ren_thread);
    if (flush_take && flush_thread == thread) return;
    slots   = leading_slots(s_ren_valid);
    written = spec_written[thread];
    groups_seen++;

    for (int i = 0; i < slots; i++) begin
      src[0] = s_ren_src0_areg[i*AREG_BITS+:AREG_BITS];
      src[1] = s_ren_src1_areg[i*AREG_BITS+:AREG_BITS];
      dest   = s_ren_dest_areg[i*AREG_BITS+:AREG_BITS];
      for (int s = 0; s < 2; s++) begin
        reading = (s == 0 ? s_ren_src0_valid[i] : s_ren_src1_valid[i]) && areg_ok(src[s]);
        if (reading) reads_seen++;
        if (reading && !written[src[s]]) begin
          report(REN_UNWRITTEN, $sformatf(
                 "thread %0d id %0d source %0d reads register %0d, never written",
                 thread,
                 ROB_BITS'(next_id[thread] + ROB_BITS'(i)),
                 s,
                 src[s]
                 ));
        end
      end

      // Enter the slot after its sources, which read the mapping before it
      index = log_index(ROB_BITS'(next_id[thread] + ROB_BITS'(i)));
      entry[thread][index] = '{default: 0};
      entry[thread][index].dest = s_ren_dest_valid[i] && areg_ok(dest);
      entry[thread][index].areg = dest;
      entry[thread][index].renamed = cycle;
      if (entry[thread][index].dest) written[dest] = 1'b1;
    end
    spec_written[thread] = written;
    next_id[thread] = ROB_BITS'(next_id[thread] + ROB_BITS'(slots));
  endtask

  // Record shown micro-ops and their tags
  task automatic apply_shows();
    int thread;
    int index;
    int tag;
    logic [ROB_BITS-1:0] id;
    for (int k = 0; k < WIDTH; k++) begin
      if (!m_disp_valid[k]) continue;
      thread = int'(m_disp_thread[k*THREAD_BITS+:THREAD_BITS]);
      id = m_disp_rob[k*ROB_BITS+:ROB_BITS];
      if (thread >= THREADS || int'(ROB_BITS'(id - last_id[thread] - 1'b1)) >= in_flight(
              thread
          )) begin
        continue;
      end
      index = log_index(id);
      entry[thread][index].shown = 1'b1;
      if (!m_disp_dest_valid[k]) continue;
      tag = int'(m_disp_dest_tag[k*TAG_BITS+:TAG_BITS]);
      entry[thread][index].known = 1'b1;
      entry[thread][index].tag = TAG_BITS'(tag);

      // Settle an earlier write of the tag, which was free if the tag was
      // taken again at or after it
      if (tag_write[tag] != NEVER && tag_write[tag] <= entry[thread][index].renamed) begin
        report(WR_FREE, $sformatf(
               "tag %0d was written in cycle %0d while free, then taken in cycle %0d",
               tag,
               tag_write[tag],
               entry[thread][index].renamed
               ));
      end
      tag_write[tag] = NEVER;
      tag_state[tag] = TAG_HELD;
    end
  endtask

  // Remove the micro-ops younger than the flushed id
  task automatic apply_flush();
    int removed;
    int kept;
    int index;
    bit [AREGS-1:0] written;
    if (!flush_take) return;
    removed = int'(ROB_BITS'(next_id[flush_thread] - flush_id - 1'b1));
    for (int j = 1; j <= removed; j++) begin
      index = log_index(ROB_BITS'(flush_id + ROB_BITS'(j)));
      if (entry[flush_thread][index].dest && entry[flush_thread][index].known) begin
        tag_state[entry[flush_thread][index].tag] = TAG_REMOVED;
        tag_write[entry[flush_thread][index].tag] = NEVER;
      end
      entry[flush_thread][index] = '{default: 0};
    end
    next_id[flush_thread] = ROB_BITS'(flush_id + 1'b1);

    // Rebuild the written registers from the micro-ops that stay
    written = cmt_written[flush_thread];
    kept = int'(ROB_BITS'(flush_id - last_id[flush_thread]));
    for (int j = 1; j <= kept; j++) begin
      index = log_index(ROB_BITS'(last_id[flush_thread] + ROB_BITS'(j)));
      if (entry[flush_thread][index].dest) written[entry[flush_thread][index].areg] = 1'b1;
    end
    spec_written[flush_thread] = written;
  endtask

  // Hold back each write of a free tag until the tag is shown again
  task automatic check_written();
    int tag;
    for (int l = 0; l < WR_LANES; l++) begin
      if (!s_wr_valid[l]) continue;
      tag = int'(s_wr_tag[l*TAG_BITS+:TAG_BITS]);
      writes_seen++;
      if (tag_state[tag] != TAG_FREE || cycle < tag_free_from[tag]) continue;
      if (tag_write[tag] == NEVER) tag_write[tag] = cycle;
    end
  endtask

  // Step the model, in the order the events take effect
  always @(posedge clk) begin
    if (rst) begin
      reset_model();
    end else begin
      check_commit();
      check_flush();
      check_rename();
      apply_shows();
      apply_flush();
      check_written();
    end
    cycle = cycle + 1;
  end

  // Check that every expected rule fired
  final begin
    int waiting;
    $display("[protocol] %0d groups with %0d reads, %0d commits, %0d flushes, %0d written tags",
             groups_seen, reads_seen, commits_seen, flushes_seen, writes_seen);
    waiting = 0;
    for (int tag = 0; tag < PREGS; tag++) begin
      if (tag_write[tag] != NEVER) waiting++;
    end
    if (waiting > 0) begin
      $display("[protocol] %0d writes of free tags left unsettled, their tags never shown again",
               waiting);
    end
    for (int rule = 0; rule < RULES; rule++) begin
      if (expected[rule] && fired[rule] == 0) begin
        $error("[protocol] %s was expected and never fired", rule_name(rule));
      end else if (expected[rule]) begin
        $display("[protocol] %s fired %0d times, as expected", rule_name(rule), fired[rule]);
      end
    end
  end

endmodule

// Cover points

module pyr_cover #(
    parameter THREADS = 4,
    parameter PREGS = 512,
    parameter BANKS = 16,
    parameter READ_PORTS = 4,
    parameter WRITE_PORTS = 2,
    parameter ISSUE_WIDTH = 8,
    parameter DATA_BITS = 64,
    parameter IQ_ENTRIES = 64,
    parameter IQ_THREAD_CAP = 32,
    parameter LAT_ALU = 1,
    parameter LAT_MUL = 3,
    parameter LAT_LOAD = 4,
    parameter BYPASS_SKIP = 1,
    parameter READ_SHARE = 1,
    parameter [3*ISSUE_WIDTH-1:0] PORT_CLASSES = 24'o44211111,
    parameter ROB_BITS = 8,
    parameter OP_BITS = 8,
    parameter GUARD_KILLS = 4,
    parameter GUARD_WAIT = 64
) (
    input wire clk,
    input wire rst,

    // Dispatch
    input wire [ISSUE_WIDTH-1:0] s_disp_valid,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] s_disp_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] s_disp_rob,

    // Issue ports
    input wire [ISSUE_WIDTH-1:0] m_issue_valid,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] m_issue_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] m_issue_rob,
    input wire [ISSUE_WIDTH*2-1:0] m_issue_class,

    // Fill and flush
    input wire s_fill_valid,
    input wire s_fill_ready,
    input wire s_flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Queue entries
    input wire [IQ_ENTRIES-1:0] entry_valid,
    input wire [IQ_ENTRIES-1:0] entry_flush,
    input wire [IQ_ENTRIES*pyr_index_bits(THREADS)-1:0] entry_thread,

    // Issue group
    input wire [ISSUE_WIDTH-1:0] ar_valid,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] ar_thread,
    input wire [ISSUE_WIDTH*2-1:0] ar_class,
    input wire [ISSUE_WIDTH-1:0] ar_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_src0_tag,
    input wire [ISSUE_WIDTH-1:0] ar_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_src1_tag,
    input wire [2*ISSUE_WIDTH-1:0] ar_skip,

    // Read stage
    input wire [ISSUE_WIDTH-1:0] rd_valid,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] rd_thread,
    input wire [ISSUE_WIDTH*2-1:0] rd_class,
    input wire [ISSUE_WIDTH-1:0] rd_two_beat,
    input wire [ISSUE_WIDTH-1:0] rd_hold,
    input wire [ISSUE_WIDTH-1:0] rd_conflict_read,
    input wire [ISSUE_WIDTH-1:0] rd_conflict_write,
    input wire [2*ISSUE_WIDTH-1:0] rd_slot_read,
    input wire [2*ISSUE_WIDTH*$clog2(BANKS*READ_PORTS)-1:0] rd_slot_port,

    // Repair
    input wire [ISSUE_WIDTH-1:0] ar_kill,
    input wire [ISSUE_WIDTH-1:0] ar_flush,
    input wire [ISSUE_WIDTH-1:0] rd_kill,
    input wire [ISSUE_WIDTH-1:0] rd_flush,
    input wire [ISSUE_WIDTH-1:0] rd_pass,
    input wire [4*pyr_load_ports(PORT_CLASSES)-1:0] spec_hit,
    input wire [4*pyr_load_ports(PORT_CLASSES)-1:0] spec_miss,

    // Write lanes
    input wire [2*ISSUE_WIDTH:0] wr_valid,
    input wire [(2*ISSUE_WIDTH+1)*$clog2(PREGS)-1:0] wr_tag,

    // Progress guard
    input wire guard_active
);

  `include "pyr_defs.vh"

  // Compare ROB ids with their wrap bit
  function automatic logic rob_younger(input logic [ROB_BITS-1:0] a, input logic [ROB_BITS-1:0] b);
    if (a[ROB_BITS-1] == b[ROB_BITS-1]) begin
      return a[ROB_BITS-2:0] > b[ROB_BITS-2:0];
    end
    return a[ROB_BITS-2:0] < b[ROB_BITS-2:0];
  endfunction

  // Test whether this cycle's flush removes a micro-op
  function automatic logic removed(input logic [THREAD_BITS-1:0] thread,
                                   input logic [ROB_BITS-1:0] rob);
    return s_flush_valid && thread == s_flush_thread && rob_younger(rob, s_flush_rob);
  endfunction

  localparam HOLD_LANE = ISSUE_WIDTH;
  localparam FILL_WRITE_LANE = 2 * ISSUE_WIDTH;
  localparam CLASSES = 3;
  localparam FLIGHT = LAT_MAX;

  // Kill causes by class
  //
  // A micro-op killed for several causes counts under the first of read,
  // write, group and miss, as the perf_ outputs do.
  logic any_conflict;
  logic [ISSUE_WIDTH-1:0] kill_read;
  logic [ISSUE_WIDTH-1:0] kill_write;
  logic [ISSUE_WIDTH-1:0] kill_group;
  logic [ISSUE_WIDTH-1:0] kill_miss_read;
  logic [ISSUE_WIDTH-1:0] kill_miss_arb;
  logic [CLASSES-1:0] class_kill_read;
  logic [CLASSES-1:0] class_kill_write;
  logic [CLASSES-1:0] class_kill_group;
  logic [CLASSES-1:0] class_kill_miss;

  always_comb begin
    any_conflict = |(rd_valid & ~rd_flush & (rd_conflict_read | rd_conflict_write));
    kill_read = rd_kill & rd_conflict_read;
    kill_write = rd_kill & ~rd_conflict_read & rd_conflict_write;
    kill_group = ar_kill & {ISSUE_WIDTH{any_conflict}};
    kill_miss_read = rd_kill & ~rd_conflict_read & ~rd_conflict_write;
    kill_miss_arb = ar_kill & ~{ISSUE_WIDTH{any_conflict}};
    class_kill_read = '0;
    class_kill_write = '0;
    class_kill_group = '0;
    class_kill_miss = '0;
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      for (int c = 0; c < CLASSES; c++) begin
        if (rd_class[p*CLASS_BITS+:CLASS_BITS] == c[CLASS_BITS-1:0]) begin
          class_kill_read[c] |= kill_read[p];
          class_kill_write[c] |= kill_write[p];
          class_kill_miss[c] |= kill_miss_read[p];
        end
        if (ar_class[p*CLASS_BITS+:CLASS_BITS] == c[CLASS_BITS-1:0]) begin
          class_kill_group[c] |= kill_group[p];
          class_kill_miss[c] |= kill_miss_arb[p];
        end
      end
    end
  end

  // Read sharing between micro-ops
  logic shared_read;

  always_comb begin
    shared_read = 1'b0;
    for (int a = 0; a < 2 * ISSUE_WIDTH; a++) begin
      for (int b = a + 2 - a % 2; b < 2 * ISSUE_WIDTH; b++) begin
        if (rd_valid[a/2] && rd_valid[b/2] && rd_slot_read[a] && rd_slot_read[b]
            && rd_slot_port[a*BANK_PORT_BITS+:BANK_PORT_BITS]
            == rd_slot_port[b*BANK_PORT_BITS+:BANK_PORT_BITS]) begin
          shared_read = 1'b1;
        end
      end
    end
  end

  // Skipped operands, one and two cycles after arbitration
  //
  // The bypass source of a skipped operand is found from the write lanes: a
  // direct write in its read or issue-port cycle, a held write in its read
  // cycle, or a fill write in either.
  logic [2*ISSUE_WIDTH-1:0] skip_now;
  logic [2*ISSUE_WIDTH*TAG_BITS-1:0] skip_tag_now;
  logic [2*ISSUE_WIDTH-1:0] skip_read_reg;
  logic [2*ISSUE_WIDTH*TAG_BITS-1:0] skip_read_tag_reg;
  logic [2*ISSUE_WIDTH-1:0] skip_issue_reg;
  logic [2*ISSUE_WIDTH*TAG_BITS-1:0] skip_issue_tag_reg;

  always_comb begin
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      skip_now[2*p] = BYPASS_SKIP != 0 && ar_valid[p] && !ar_flush[p] && ar_src0_valid[p]
          && ar_skip[2*p];
      skip_now[2*p+1] = BYPASS_SKIP != 0 && ar_valid[p] && !ar_flush[p] && ar_src1_valid[p]
          && ar_skip[2*p+1];
      skip_tag_now[2*p*TAG_BITS+:TAG_BITS] = ar_src0_tag[p*TAG_BITS+:TAG_BITS];
      skip_tag_now[(2*p+1)*TAG_BITS+:TAG_BITS] = ar_src1_tag[p*TAG_BITS+:TAG_BITS];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      skip_read_reg  <= '0;
      skip_issue_reg <= '0;
    end else begin
      skip_read_reg  <= skip_now;
      skip_issue_reg <= skip_read_reg;
    end
    skip_read_tag_reg  <= skip_tag_now;
    skip_issue_tag_reg <= skip_read_tag_reg;
  end

  // Match skipped operands against a range of write lanes
  function automatic logic lane_match(input logic [2*ISSUE_WIDTH-1:0] skipped,
                                      input logic [2*ISSUE_WIDTH*TAG_BITS-1:0] tags,
                                      input int first, input int last);
    for (int o = 0; o < 2 * ISSUE_WIDTH; o++) begin
      for (int l = first; l <= last; l++) begin
        if (skipped[o] && wr_valid[l]
            && wr_tag[l*TAG_BITS+:TAG_BITS] == tags[o*TAG_BITS+:TAG_BITS]) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  logic skipped_result_read;
  logic skipped_result_issue;
  logic skipped_hold;
  logic skipped_fill_read;
  logic skipped_fill_issue;

  always_comb begin
    skipped_result_read = lane_match(skip_read_reg, skip_read_tag_reg, 0, ISSUE_WIDTH - 1);
    skipped_hold = lane_match(skip_read_reg, skip_read_tag_reg, HOLD_LANE, FILL_WRITE_LANE - 1);
    skipped_fill_read =
        lane_match(skip_read_reg, skip_read_tag_reg, FILL_WRITE_LANE, FILL_WRITE_LANE);
    skipped_result_issue = lane_match(skip_issue_reg, skip_issue_tag_reg, 0, ISSUE_WIDTH - 1);
    skipped_fill_issue =
        lane_match(skip_issue_reg, skip_issue_tag_reg, FILL_WRITE_LANE, FILL_WRITE_LANE);
  end

  // Fill against two fixed-latency writes in one bank
  //
  // A fixed-latency write that lost its slot to the fill is seen on its hold
  // lane one cycle later, so the cycle of the fill write is judged one cycle
  // late.
  logic [BANKS-1:0] fill_bank_reg;
  logic [BANKS*2-1:0] direct_bank_reg;
  logic [BANKS*2-1:0] direct_bank_now;
  logic fill_contended;

  // Count the writes of a range of lanes to one bank
  function automatic int bank_writes(input logic [BANK_BITS-1:0] bank, input int first,
                                     input int last);
    int writes = 0;
    for (int l = first; l <= last; l++) begin
      if (wr_valid[l] && wr_tag[l*TAG_BITS+:BANK_BITS] == bank) writes++;
    end
    return writes;
  endfunction

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      automatic int direct = bank_writes(BANK_BITS'(b), 0, ISSUE_WIDTH - 1);
      direct_bank_now[2*b+:2] = (direct > 1) ? 2'd2 : 2'(direct);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      fill_bank_reg   <= '0;
      direct_bank_reg <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        fill_bank_reg[b] <= wr_valid[FILL_WRITE_LANE]
            && wr_tag[FILL_WRITE_LANE*TAG_BITS+:BANK_BITS] == b[BANK_BITS-1:0];
      end
      direct_bank_reg <= direct_bank_now;
    end
  end

  always_comb begin
    fill_contended = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      automatic int held = bank_writes(BANK_BITS'(b), HOLD_LANE, FILL_WRITE_LANE - 1);
      if (fill_bank_reg[b] && int'(direct_bank_reg[2*b+:2]) + held >= 2) fill_contended = 1'b1;
    end
  end

  // Issued micro-ops before their result cycle
  int issue_latency[ISSUE_WIDTH];

  always_comb begin
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      issue_latency[p] = pyr_latency(m_issue_class[p*CLASS_BITS+:CLASS_BITS]);
    end
  end

  logic [ISSUE_WIDTH*FLIGHT-1:0] flight_valid_reg;
  logic [ISSUE_WIDTH*FLIGHT*THREAD_BITS-1:0] flight_thread_reg;
  logic [ISSUE_WIDTH*FLIGHT*ROB_BITS-1:0] flight_rob_reg;
  logic [ISSUE_WIDTH*FLIGHT*LAT_BITS-1:0] flight_left_reg;

  always_ff @(posedge clk) begin
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      for (int k = FLIGHT - 1; k > 0; k--) begin
        flight_valid_reg[p*FLIGHT+k] <= flight_valid_reg[p*FLIGHT+k-1]
            && flight_left_reg[(p*FLIGHT+k-1)*LAT_BITS+:LAT_BITS] > 1;
        flight_thread_reg[(p*FLIGHT+k)*THREAD_BITS+:THREAD_BITS] <=
            flight_thread_reg[(p*FLIGHT+k-1)*THREAD_BITS+:THREAD_BITS];
        flight_rob_reg[(p*FLIGHT+k)*ROB_BITS+:ROB_BITS] <=
            flight_rob_reg[(p*FLIGHT+k-1)*ROB_BITS+:ROB_BITS];
        flight_left_reg[(p*FLIGHT+k)*LAT_BITS+:LAT_BITS] <=
            flight_left_reg[(p*FLIGHT+k-1)*LAT_BITS+:LAT_BITS] - 1'b1;
      end
      flight_valid_reg[p*FLIGHT] <= m_issue_valid[p] && issue_latency[p] > 1;
      flight_thread_reg[p*FLIGHT*THREAD_BITS+:THREAD_BITS] <=
          m_issue_thread[p*THREAD_BITS+:THREAD_BITS];
      flight_rob_reg[p*FLIGHT*ROB_BITS+:ROB_BITS] <= m_issue_rob[p*ROB_BITS+:ROB_BITS];
      flight_left_reg[p*FLIGHT*LAT_BITS+:LAT_BITS] <= LAT_BITS'(issue_latency[p] - 1);
    end
    if (rst) flight_valid_reg <= '0;
  end

  // Flushes by stage, and a flush meeting a kill
  logic flushed_dispatch;
  logic flushed_flight;
  logic flushed_kill;

  always_comb begin
    flushed_dispatch = 1'b0;
    flushed_flight = 1'b0;
    flushed_kill = 1'b0;
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      if (s_disp_valid[p] && removed(
              s_disp_thread[p*THREAD_BITS+:THREAD_BITS], s_disp_rob[p*ROB_BITS+:ROB_BITS]
          )) begin
        flushed_dispatch = 1'b1;
      end
      if (m_issue_valid[p] && removed(
              m_issue_thread[p*THREAD_BITS+:THREAD_BITS], m_issue_rob[p*ROB_BITS+:ROB_BITS]
          )) begin
        flushed_flight = 1'b1;
      end
      for (int k = 0; k < FLIGHT; k++) begin
        if (flight_valid_reg[p*FLIGHT+k] && removed(
                flight_thread_reg[(p*FLIGHT+k)*THREAD_BITS+:THREAD_BITS],
                flight_rob_reg[(p*FLIGHT+k)*ROB_BITS+:ROB_BITS]
            )) begin
          flushed_flight = 1'b1;
        end
      end
      if (s_flush_valid && rd_kill[p]
          && rd_thread[p*THREAD_BITS+:THREAD_BITS] == s_flush_thread) begin
        flushed_kill = 1'b1;
      end
      if (s_flush_valid && ar_kill[p]
          && ar_thread[p*THREAD_BITS+:THREAD_BITS] == s_flush_thread) begin
        flushed_kill = 1'b1;
      end
      if (rd_flush[p] && (rd_conflict_read[p] || rd_conflict_write[p])) begin
        flushed_kill = 1'b1;
      end
    end
  end

  // Queue occupancy against the dispatch ready limits
  logic queue_crowded;
  logic [THREADS-1:0] thread_capped;

  always_comb begin
    int total;
    int held  [THREADS];
    total = 0;
    for (int t = 0; t < THREADS; t++) held[t] = 0;
    for (int e = 0; e < IQ_ENTRIES; e++) begin
      if (entry_valid[e]) begin
        total++;
        for (int t = 0; t < THREADS; t++) begin
          if (entry_thread[e*THREAD_BITS+:THREAD_BITS] == t[THREAD_BITS-1:0]) held[t]++;
        end
      end
    end
    queue_crowded = total > IQ_ENTRIES - ISSUE_WIDTH;
    for (int t = 0; t < THREADS; t++) thread_capped[t] = held[t] > IQ_THREAD_CAP - ISSUE_WIDTH;
  end

  // Guard edges
  logic guard_active_reg;

  always_ff @(posedge clk) begin
    guard_active_reg <= !rst && guard_active;
  end

  // Cover groups
  //
  // Read the bins from the coverage data file, because get_coverage()
  // returns 0 under this Verilator.
  typedef enum int {
    CAUSE_READ,
    CAUSE_WRITE,
    CAUSE_GROUP,
    CAUSE_MISS
  } cause_e;

  typedef enum int {
    SOURCE_RESULT_READ,
    SOURCE_RESULT_ISSUE,
    SOURCE_HOLD,
    SOURCE_FILL_READ,
    SOURCE_FILL_ISSUE
  } source_e;

  typedef enum int {
    STAGE_DISPATCH,
    STAGE_QUEUE,
    STAGE_ARBITRATION,
    STAGE_READ,
    STAGE_IN_FLIGHT
  } stage_e;

  typedef enum int {
    EVENT_READ_SHARE,
    EVENT_TWO_BEAT_READ,
    EVENT_FILL_CONTENTION,
    EVENT_WRITE_HOLD,
    EVENT_WRITE_KILL,
    EVENT_GUARD_ENTRY,
    EVENT_GUARD_EXIT,
    EVENT_FLUSH_WITH_KILL,
    EVENT_QUEUE_FULL,
    EVENT_FILL_BUFFER_FULL
  } event_e;

  covergroup kill_cg with function sample (cause_e cause, int class_code);
    cause_cp: coverpoint cause {
      bins read = {CAUSE_READ};
      bins write = {CAUSE_WRITE};
      bins group = {CAUSE_GROUP};
      bins miss = {CAUSE_MISS};
    }
    class_cp: coverpoint class_code {
      bins alu = {CLASS_ALU}; bins mul = {CLASS_MUL}; bins load = {CLASS_LOAD};
    }
    cause_class: cross cause_cp, class_cp;
  endgroup

  covergroup load_cg with function sample (int load_port, bit hit);
    port_cp: coverpoint load_port {bins port[] = {[0 : LOAD_PORTS - 1]};}
    outcome_cp: coverpoint hit {bins miss = {1'b0}; bins hit = {1'b1};}
    port_outcome: cross port_cp, outcome_cp;
  endgroup

  covergroup skip_cg with function sample (source_e source);
    source_cp: coverpoint source {
      bins result_read = {SOURCE_RESULT_READ};
      bins result_issue = {SOURCE_RESULT_ISSUE};
      bins hold = {SOURCE_HOLD};
      bins fill_read = {SOURCE_FILL_READ};
      bins fill_issue = {SOURCE_FILL_ISSUE};
    }
  endgroup

  covergroup flush_cg with function sample (stage_e stage);
    stage_cp: coverpoint stage {
      bins dispatch = {STAGE_DISPATCH};
      bins queue = {STAGE_QUEUE};
      bins arbitration = {STAGE_ARBITRATION};
      bins read = {STAGE_READ};
      bins in_flight = {STAGE_IN_FLIGHT};
    }
  endgroup

  covergroup event_cg with function sample (event_e kind);
    event_cp: coverpoint kind {
      bins read_share = {EVENT_READ_SHARE};
      bins two_beat_read = {EVENT_TWO_BEAT_READ};
      bins fill_contention = {EVENT_FILL_CONTENTION};
      bins write_hold = {EVENT_WRITE_HOLD};
      bins write_kill = {EVENT_WRITE_KILL};
      bins guard_entry = {EVENT_GUARD_ENTRY};
      bins guard_exit = {EVENT_GUARD_EXIT};
      bins flush_with_kill = {EVENT_FLUSH_WITH_KILL};
      bins queue_full = {EVENT_QUEUE_FULL};
      bins fill_buffer_full = {EVENT_FILL_BUFFER_FULL};
    }
  endgroup

  covergroup cap_cg with function sample (int thread);
    thread_cp: coverpoint thread {bins thread[] = {[0 : THREADS - 1]};}
  endgroup

  kill_cg  kills = new();
  load_cg  loads = new();
  skip_cg  skips = new();
  flush_cg flushes = new();
  event_cg events = new();
  cap_cg   caps = new();

  // Sample every event of the cycle
  always_ff @(posedge clk) begin
    if (!rst) begin
      for (int c = 0; c < CLASSES; c++) begin
        if (class_kill_read[c]) kills.sample(CAUSE_READ, c);
        if (class_kill_write[c]) kills.sample(CAUSE_WRITE, c);
        if (class_kill_group[c]) kills.sample(CAUSE_GROUP, c);
        if (class_kill_miss[c]) kills.sample(CAUSE_MISS, c);
      end
      for (int n = 0; n < LOAD_PORTS; n++) begin
        if (|spec_hit[n*SPEC_DEPTH+:SPEC_DEPTH]) loads.sample(n, 1'b1);
        if (|spec_miss[n*SPEC_DEPTH+:SPEC_DEPTH]) loads.sample(n, 1'b0);
      end
      if (skipped_result_read) skips.sample(SOURCE_RESULT_READ);
      if (skipped_result_issue) skips.sample(SOURCE_RESULT_ISSUE);
      if (skipped_hold) skips.sample(SOURCE_HOLD);
      if (skipped_fill_read) skips.sample(SOURCE_FILL_READ);
      if (skipped_fill_issue) skips.sample(SOURCE_FILL_ISSUE);
      if (flushed_dispatch) flushes.sample(STAGE_DISPATCH);
      if (|entry_flush) flushes.sample(STAGE_QUEUE);
      if (|ar_flush) flushes.sample(STAGE_ARBITRATION);
      if (|rd_flush) flushes.sample(STAGE_READ);
      if (flushed_flight) flushes.sample(STAGE_IN_FLIGHT);
      for (int t = 0; t < THREADS; t++) begin
        if (thread_capped[t]) caps.sample(t);
      end
      if (shared_read) events.sample(EVENT_READ_SHARE);
      if (|(rd_pass & rd_two_beat)) events.sample(EVENT_TWO_BEAT_READ);
      if (fill_contended) events.sample(EVENT_FILL_CONTENTION);
      if (|(rd_pass & rd_hold)) events.sample(EVENT_WRITE_HOLD);
      if (|kill_write) events.sample(EVENT_WRITE_KILL);
      if (guard_active && !guard_active_reg) events.sample(EVENT_GUARD_ENTRY);
      if (!guard_active && guard_active_reg) events.sample(EVENT_GUARD_EXIT);
      if (flushed_kill) events.sample(EVENT_FLUSH_WITH_KILL);
      if (queue_crowded) events.sample(EVENT_QUEUE_FULL);
      if (s_fill_valid && !s_fill_ready) events.sample(EVENT_FILL_BUFFER_FULL);
    end
  end

endmodule

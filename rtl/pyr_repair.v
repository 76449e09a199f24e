// Kill, release and load resolution

module pyr_repair #(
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

    // Arbitration stage
    input wire [ISSUE_WIDTH-1:0] ar_valid,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] ar_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] ar_rob,
    input wire [ISSUE_WIDTH*2-1:0] ar_class,
    input wire [ISSUE_WIDTH-1:0] ar_dest_valid,
    input wire [ISSUE_WIDTH-1:0] ar_two_beat,
    input wire [ISSUE_WIDTH-1:0] ar_dropped,

    // Select
    input wire [ISSUE_WIDTH*4*pyr_load_ports(PORT_CLASSES)-1:0] sel_spec,

    // Read stage
    input wire [ISSUE_WIDTH-1:0] rd_valid,
    input wire [ISSUE_WIDTH-1:0] rd_last,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] rd_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] rd_rob,
    input wire [ISSUE_WIDTH*2-1:0] rd_class,
    input wire [ISSUE_WIDTH-1:0] rd_dest_valid,
    input wire [ISSUE_WIDTH-1:0] rd_two_beat,
    input wire [ISSUE_WIDTH*4*pyr_load_ports(PORT_CLASSES)-1:0] rd_spec_next,
    input wire [ISSUE_WIDTH*4*pyr_load_ports(PORT_CLASSES)-1:0] rd_spec_self,
    input wire [ISSUE_WIDTH-1:0] rd_conflict_read,
    input wire [ISSUE_WIDTH-1:0] rd_conflict_write,
    input wire rd_conflict_any,

    // Load resolution
    input wire [pyr_load_ports(PORT_CLASSES)-1:0] s_ldres_valid,
    input wire [pyr_load_ports(PORT_CLASSES)-1:0] s_ldres_hit,

    // Flush
    input wire s_flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Repair
    output wire [ISSUE_WIDTH-1:0] ar_kill,
    output wire [ISSUE_WIDTH-1:0] ar_flush,
    output wire [ISSUE_WIDTH-1:0] rd_kill,
    output wire [ISSUE_WIDTH-1:0] rd_flush,
    output wire [ISSUE_WIDTH-1:0] rd_pass,
    output wire [ISSUE_WIDTH*2-1:0] wake_withdraw,
    output wire [ISSUE_WIDTH*pyr_largest(LAT_ALU, LAT_MUL, LAT_LOAD)-1:0] bcast_cancel,
    output wire [4*pyr_load_ports(PORT_CLASSES)-1:0] spec_hit,
    output wire [4*pyr_load_ports(PORT_CLASSES)-1:0] spec_miss,

    // Kill events
    output wire [  $clog2(ISSUE_WIDTH+1)-1:0] perf_kill_read,
    output wire [  $clog2(ISSUE_WIDTH+1)-1:0] perf_kill_write,
    output wire [  $clog2(ISSUE_WIDTH+1)-1:0] perf_kill_group,
    output wire [$clog2(2*ISSUE_WIDTH+1)-1:0] perf_kill_miss
);

  `include "pyr_defs.vh"

  // Cycles since select of each stage
  localparam SINCE_ARB = 1;
  localparam SINCE_READ = 2;

  localparam LOAD_STAGES = LAT_LOAD - 1;

  // The oldest broadcast a kill can reach is that of a latency LAT_MIN
  // micro-op in the read stage, and the furthest pending one is a two-beat
  // LAT_MAX micro-op in arbitration. Both must fit the repair vectors.
  generate
    if (SINCE_READ + 1 - LAT_MIN > WAKE_AGES) begin : g_check_wake_ages
      pyr_repair_wake_ages_too_few_for_latency check ();
    end
    if (LAT_MAX - 1 + TWO_BEAT - SINCE_ARB >= CANCEL_SLOTS) begin : g_check_cancel_slots
      pyr_repair_cancel_slots_too_few_for_latency check ();
    end
  endgenerate

  // Count set bits of a port vector
  function [COUNT_BITS-1:0] count_ones;
    input [ISSUE_WIDTH-1:0] bits;
    integer k;
    begin
      count_ones = {COUNT_BITS{1'b0}};
      for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin
        count_ones = count_ones + {{(COUNT_BITS - 1) {1'b0}}, bits[k]};
      end
    end
  endfunction

  // Class of a micro-op on a port, a constant when the port carries one class
  function [CLASS_BITS-1:0] port_class;
    input integer port;
    input [CLASS_BITS-1:0] class_code;
    begin
      case (PORT_CLASSES[port*MASK_BITS+:MASK_BITS])
        3'b001:  port_class = CLASS_ALU;
        3'b010:  port_class = CLASS_MUL;
        3'b100:  port_class = CLASS_LOAD;
        default: port_class = class_code;
      endcase
    end
  endfunction

  // Cycle after select in which a micro-op broadcasts
  function integer broadcast_cycle;
    input [CLASS_BITS-1:0] class_code;
    input two_beat;
    begin
      broadcast_cycle = pyr_latency(class_code) - 1 + (two_beat ? 1 : 0);
    end
  endfunction

  // Withdraw a broadcast made age cycles ago
  function [WAKE_AGES-1:0] withdraw_mask;
    input integer due;
    integer age;
    begin
      withdraw_mask = {WAKE_AGES{1'b0}};
      for (age = 1; age <= WAKE_AGES; age = age + 1) begin
        withdraw_mask[age-1] = (due == -age);
      end
    end
  endfunction

  // Cancel a broadcast due in the future
  function [CANCEL_SLOTS-1:0] cancel_mask;
    input integer due;
    integer slot;
    begin
      cancel_mask = {CANCEL_SLOTS{1'b0}};
      for (slot = 0; slot < CANCEL_SLOTS; slot = slot + 1) begin
        cancel_mask[slot] = (due == slot);
      end
    end
  endfunction

  // Compare both stages with the flush of this cycle
  wire [ISSUE_WIDTH-1:0] ar_flush_match;
  wire [ISSUE_WIDTH-1:0] rd_flush_match;

  pyr_flush #(
      .THREADS(THREADS),
      .PREGS(PREGS),
      .BANKS(BANKS),
      .READ_PORTS(READ_PORTS),
      .WRITE_PORTS(WRITE_PORTS),
      .ISSUE_WIDTH(ISSUE_WIDTH),
      .DATA_BITS(DATA_BITS),
      .IQ_ENTRIES(IQ_ENTRIES),
      .IQ_THREAD_CAP(IQ_THREAD_CAP),
      .LAT_ALU(LAT_ALU),
      .LAT_MUL(LAT_MUL),
      .LAT_LOAD(LAT_LOAD),
      .BYPASS_SKIP(BYPASS_SKIP),
      .READ_SHARE(READ_SHARE),
      .PORT_CLASSES(PORT_CLASSES),
      .ROB_BITS(ROB_BITS),
      .OP_BITS(OP_BITS),
      .GUARD_KILLS(GUARD_KILLS),
      .GUARD_WAIT(GUARD_WAIT),
      .ITEMS(ISSUE_WIDTH)
  ) u_ar_flush (
      .flush_valid(s_flush_valid),
      .flush_thread(s_flush_thread),
      .flush_rob(s_flush_rob),
      .item_thread(ar_thread),
      .item_rob(ar_rob),
      .item_flush(ar_flush_match)
  );

  pyr_flush #(
      .THREADS(THREADS),
      .PREGS(PREGS),
      .BANKS(BANKS),
      .READ_PORTS(READ_PORTS),
      .WRITE_PORTS(WRITE_PORTS),
      .ISSUE_WIDTH(ISSUE_WIDTH),
      .DATA_BITS(DATA_BITS),
      .IQ_ENTRIES(IQ_ENTRIES),
      .IQ_THREAD_CAP(IQ_THREAD_CAP),
      .LAT_ALU(LAT_ALU),
      .LAT_MUL(LAT_MUL),
      .LAT_LOAD(LAT_LOAD),
      .BYPASS_SKIP(BYPASS_SKIP),
      .READ_SHARE(READ_SHARE),
      .PORT_CLASSES(PORT_CLASSES),
      .ROB_BITS(ROB_BITS),
      .OP_BITS(OP_BITS),
      .GUARD_KILLS(GUARD_KILLS),
      .GUARD_WAIT(GUARD_WAIT),
      .ITEMS(ISSUE_WIDTH)
  ) u_rd_flush (
      .flush_valid(s_flush_valid),
      .flush_thread(s_flush_thread),
      .flush_rob(s_flush_rob),
      .item_thread(rd_thread),
      .item_rob(rd_rob),
      .item_flush(rd_flush_match)
  );

  // Add the micro-ops that the scheduler found removed by the flush of their
  // select cycle
  assign ar_flush = (ar_valid & ar_flush_match) | ar_dropped;
  assign rd_flush = rd_valid & rd_flush_match;

  // Kill conflicts, the following group and misses
  //
  // Kills and passes ignore the flush of their own cycle, to keep the top-level
  // inputs off the paths into select. Every unit that takes them also takes
  // the flush, and the flush wins.
  reg  [  SPEC_BITS-1:0] spec_hit_reg;
  reg  [  SPEC_BITS-1:0] spec_miss_reg;
  wire [  SPEC_BITS-1:0] resolve_hit;
  wire [  SPEC_BITS-1:0] resolve_miss;

  // Conflict bits are only ever set for micro-ops in the read stage. The
  // following group is killed from their OR as registered in pyr_arb, because
  // a reduction over every port here misses the withdrawal budget.
  wire [ISSUE_WIDTH-1:0] rd_conflict = rd_conflict_read | rd_conflict_write;
  wire [ISSUE_WIDTH-1:0] ar_miss_next;
  wire [ISSUE_WIDTH-1:0] rd_miss_next;
  reg  [ISSUE_WIDTH-1:0] ar_miss_reg;
  reg  [ISSUE_WIDTH-1:0] rd_miss_reg;

  // Find the misses of both stages a cycle ahead
  //
  // A stage's miss is the match of the speculation bits that it holds in the
  // next cycle with the resolutions that spec_miss_reg takes at the same edge.
  // Those bits are sel_spec for the arbitration stage and rd_spec_next from
  // pyr_arb for the read stage, where the arbitration-stage micro-op or a held
  // second beat moves in. Both kills then start at flops rather than at the
  // end of a reduction.
  genvar i;
  generate
    for (i = 0; i < ISSUE_WIDTH; i = i + 1) begin : g_miss
      assign ar_miss_next[i] = |(sel_spec[i*SPEC_BITS+:SPEC_BITS] & resolve_miss);
      assign rd_miss_next[i] = |(rd_spec_next[i*SPEC_BITS+:SPEC_BITS] & resolve_miss);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      ar_miss_reg <= {ISSUE_WIDTH{1'b0}};
      rd_miss_reg <= {ISSUE_WIDTH{1'b0}};
    end else begin
      ar_miss_reg <= ar_miss_next;
      rd_miss_reg <= rd_miss_next;
    end
  end

  // A micro-op removed by the flush of its select cycle (ar_dropped, from the
  // scheduler's registered copy of that flush) is also marked killed, so that
  // it takes no part in arbitration. Its broadcasts are not withdrawn here,
  // because every micro-op they woke is removed by the same flush.
  wire [ISSUE_WIDTH-1:0] ar_hit = {ISSUE_WIDTH{rd_conflict_any}} | ar_miss_reg;
  wire [ISSUE_WIDTH-1:0] ar_repair = ar_valid & ar_hit;
  wire [ISSUE_WIDTH-1:0] ar_writer = ar_valid & ar_dest_valid;

  assign rd_kill = rd_valid & (rd_conflict | rd_miss_reg);
  assign ar_kill = ar_repair | ar_dropped;
  assign rd_pass = rd_valid & rd_last & ~rd_kill;

  // Withdraw or cancel the broadcasts of killed micro-ops
  generate
    for (i = 0; i < ISSUE_WIDTH; i = i + 1) begin : g_broadcast
      wire [CLASS_BITS-1:0] ar_class_code = port_class(i, ar_class[i*CLASS_BITS+:CLASS_BITS]);
      wire [CLASS_BITS-1:0] rd_class_code = port_class(i, rd_class[i*CLASS_BITS+:CLASS_BITS]);
      wire ar_broadcast_killed = ar_hit[i] & ar_writer[i];
      wire rd_broadcast_killed = rd_kill[i] & rd_dest_valid[i];
      wire ar_beats = (TWO_BEAT != 0) & ar_two_beat[i];
      wire rd_beats = (TWO_BEAT != 0) & rd_two_beat[i];
      wire rd_second_beat = rd_beats & rd_last[i];

      wire [WAKE_AGES-1:0] ar_withdraw = withdraw_mask(
          broadcast_cycle(ar_class_code, ar_beats) - SINCE_ARB
      );
      wire [WAKE_AGES-1:0] rd_withdraw = withdraw_mask(
          broadcast_cycle(rd_class_code, rd_beats) - SINCE_READ - (rd_second_beat ? 1 : 0)
      );
      wire [CANCEL_SLOTS-1:0] ar_cancel = cancel_mask(
          broadcast_cycle(ar_class_code, ar_beats) - SINCE_ARB
      );
      wire [CANCEL_SLOTS-1:0] rd_cancel = cancel_mask(
          broadcast_cycle(rd_class_code, rd_beats) - SINCE_READ - (rd_second_beat ? 1 : 0)
      );

      assign wake_withdraw[i*WAKE_AGES+:WAKE_AGES] =
          ({WAKE_AGES{ar_broadcast_killed}} & ar_withdraw) |
          ({WAKE_AGES{rd_broadcast_killed}} & rd_withdraw);
      assign bcast_cancel[i*CANCEL_SLOTS+:CANCEL_SLOTS] =
          ({CANCEL_SLOTS{ar_broadcast_killed}} & ar_cancel) |
          ({CANCEL_SLOTS{rd_broadcast_killed}} & rd_cancel);
    end
  endgenerate

  // Track each load from its issue port to its resolution
  generate
    for (i = 0; i < ISSUE_WIDTH; i = i + 1) begin : g_load
      if (PORT_CLASSES[i*MASK_BITS+MASK_LOAD]) begin : g_port
        localparam LOAD_INDEX = pyr_load_index(PORT_CLASSES, i);
        localparam LAST = LOAD_STAGES - 1;

        reg [LOAD_STAGES-1:0] stage_valid_reg;
        reg [LOAD_STAGES*SPEC_DEPTH-1:0] stage_slot_reg;
        reg [LOAD_STAGES*THREAD_BITS-1:0] stage_thread_reg;
        reg [LOAD_STAGES*ROB_BITS-1:0] stage_rob_reg;

        wire [LOAD_STAGES-1:0] removed;

        pyr_flush #(
            .THREADS(THREADS),
            .PREGS(PREGS),
            .BANKS(BANKS),
            .READ_PORTS(READ_PORTS),
            .WRITE_PORTS(WRITE_PORTS),
            .ISSUE_WIDTH(ISSUE_WIDTH),
            .DATA_BITS(DATA_BITS),
            .IQ_ENTRIES(IQ_ENTRIES),
            .IQ_THREAD_CAP(IQ_THREAD_CAP),
            .LAT_ALU(LAT_ALU),
            .LAT_MUL(LAT_MUL),
            .LAT_LOAD(LAT_LOAD),
            .BYPASS_SKIP(BYPASS_SKIP),
            .READ_SHARE(READ_SHARE),
            .PORT_CLASSES(PORT_CLASSES),
            .ROB_BITS(ROB_BITS),
            .OP_BITS(OP_BITS),
            .GUARD_KILLS(GUARD_KILLS),
            .GUARD_WAIT(GUARD_WAIT),
            .ITEMS(LOAD_STAGES)
        ) u_load_flush (
            .flush_valid(s_flush_valid),
            .flush_thread(s_flush_thread),
            .flush_rob(s_flush_rob),
            .item_thread(stage_thread_reg),
            .item_rob(stage_rob_reg),
            .item_flush(removed)
        );

        // Shift the delay line, dropping flushed loads
        wire enter = rd_pass[i] & ~rd_flush[i] & (rd_class[i*CLASS_BITS+:CLASS_BITS] == CLASS_LOAD);
        wire [LOAD_STAGES-1:0] stage_valid_next;
        wire [LOAD_STAGES*SPEC_DEPTH-1:0] stage_slot_next;
        wire [LOAD_STAGES*THREAD_BITS-1:0] stage_thread_next;
        wire [LOAD_STAGES*ROB_BITS-1:0] stage_rob_next;

        assign stage_valid_next = {stage_valid_reg[LAST-1:0] & ~removed[LAST-1:0], enter};
        assign stage_slot_next = {
          stage_slot_reg[LAST*SPEC_DEPTH-1:0],
          rd_spec_self[i*SPEC_BITS+LOAD_INDEX*SPEC_DEPTH+:SPEC_DEPTH]
        };
        assign stage_thread_next = {
          stage_thread_reg[LAST*THREAD_BITS-1:0], rd_thread[i*THREAD_BITS+:THREAD_BITS]
        };
        assign stage_rob_next = {stage_rob_reg[LAST*ROB_BITS-1:0], rd_rob[i*ROB_BITS+:ROB_BITS]};

        always @(posedge clk) begin
          if (rst) begin
            stage_valid_reg <= {LOAD_STAGES{1'b0}};
          end else begin
            stage_valid_reg <= stage_valid_next;
          end
        end

        always @(posedge clk) begin
          stage_slot_reg   <= stage_slot_next;
          stage_thread_reg <= stage_thread_next;
          stage_rob_reg    <= stage_rob_next;
        end

        // Sample the hit or miss at the last stage. A load the load unit
        // leaves unresolved is taken as a hit, so its slot is freed and it
        // completes from its result lane.
        wire resolve = stage_valid_reg[LAST] & ~removed[LAST];
        wire hit = ~s_ldres_valid[LOAD_INDEX] | s_ldres_hit[LOAD_INDEX];
        wire [SPEC_DEPTH-1:0] slot = stage_slot_reg[LAST*SPEC_DEPTH+:SPEC_DEPTH];

        assign resolve_hit[LOAD_INDEX*SPEC_DEPTH+:SPEC_DEPTH] = {SPEC_DEPTH{resolve & hit}} & slot;
        assign resolve_miss[LOAD_INDEX*SPEC_DEPTH+:SPEC_DEPTH] = {SPEC_DEPTH{resolve & ~hit}} & slot;
      end
    end
  endgenerate

  // Apply resolutions a cycle after they are sampled. One of a load that the
  // flush of that cycle removes still applies, because every micro-op it
  // touches is removed by the same flush.
  always @(posedge clk) begin
    if (rst) begin
      spec_hit_reg  <= {SPEC_BITS{1'b0}};
      spec_miss_reg <= {SPEC_BITS{1'b0}};
    end else begin
      spec_hit_reg  <= resolve_hit;
      spec_miss_reg <= resolve_miss;
    end
  end

  assign spec_hit  = spec_hit_reg;
  assign spec_miss = spec_miss_reg;

  // Count kills by their first cause, leaving out micro-ops the flush removes
  wire [ISSUE_WIDTH-1:0] rd_killed = rd_kill & ~rd_flush;
  wire [ISSUE_WIDTH-1:0] ar_killed = ar_kill & ~ar_flush;
  wire [ISSUE_WIDTH-1:0] kill_read = rd_killed & rd_conflict_read;
  wire [ISSUE_WIDTH-1:0] kill_write = rd_killed & ~rd_conflict_read & rd_conflict_write;
  wire [ISSUE_WIDTH-1:0] kill_group = ar_killed & {ISSUE_WIDTH{rd_conflict_any}};
  wire [ISSUE_WIDTH-1:0] kill_miss_read = rd_killed & ~rd_conflict;
  wire [ISSUE_WIDTH-1:0] kill_miss_arb = ar_killed & ~{ISSUE_WIDTH{rd_conflict_any}};

  reg [COUNT_BITS-1:0] perf_kill_read_reg;
  reg [COUNT_BITS-1:0] perf_kill_write_reg;
  reg [COUNT_BITS-1:0] perf_kill_group_reg;
  reg [COUNT_BITS:0] perf_kill_miss_reg;

  // A miss can kill in both stages, up to twice the issue width, which is why
  // its count is one bit wider than the others
  wire [COUNT_BITS-1:0] miss_read_count = count_ones(kill_miss_read);
  wire [COUNT_BITS-1:0] miss_arb_count = count_ones(kill_miss_arb);
  wire [COUNT_BITS:0] miss_count = {1'b0, miss_read_count} + {1'b0, miss_arb_count};

  always @(posedge clk) begin
    if (rst) begin
      perf_kill_read_reg  <= {COUNT_BITS{1'b0}};
      perf_kill_write_reg <= {COUNT_BITS{1'b0}};
      perf_kill_group_reg <= {COUNT_BITS{1'b0}};
      perf_kill_miss_reg  <= {(COUNT_BITS + 1) {1'b0}};
    end else begin
      perf_kill_read_reg  <= count_ones(kill_read);
      perf_kill_write_reg <= count_ones(kill_write);
      perf_kill_group_reg <= count_ones(kill_group);
      perf_kill_miss_reg  <= miss_count;
    end
  end

  assign perf_kill_read  = perf_kill_read_reg;
  assign perf_kill_write = perf_kill_write_reg;
  assign perf_kill_group = perf_kill_group_reg;
  assign perf_kill_miss  = perf_kill_miss_reg;

endmodule

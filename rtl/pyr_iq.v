// Issue queue entries

module pyr_iq #(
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
    output wire [THREADS-1:0] s_disp_ready,
    input wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_disp_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] s_disp_rob,
    input wire [ISSUE_WIDTH*OP_BITS-1:0] s_disp_opcode,
    input wire [ISSUE_WIDTH*2-1:0] s_disp_class,
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src0_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src1_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_dest_tag,

    // Flush
    input wire s_flush_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Binding and select from pyr_sched
    input wire [ISSUE_WIDTH*$clog2(ISSUE_WIDTH)-1:0] disp_port,
    input wire [ISSUE_WIDTH-1:0] disp_two_beat,
    input wire [IQ_ENTRIES-1:0] sel_grant,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] ar_entry,

    // Kills and releases
    input wire [ISSUE_WIDTH-1:0] ar_kill,
    input wire [ISSUE_WIDTH-1:0] rd_kill,
    input wire [ISSUE_WIDTH-1:0] rd_pass,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] rd_entry,

    // Allocation and entry contents to pyr_sched
    output wire [ISSUE_WIDTH-1:0] disp_write,
    output wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] disp_entry,
    output wire [IQ_ENTRIES-1:0] entry_valid,
    output wire [IQ_ENTRIES-1:0] entry_waiting,
    output wire [IQ_ENTRIES-1:0] entry_flush,
    output wire [IQ_ENTRIES*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] entry_thread,
    output wire [IQ_ENTRIES*ROB_BITS-1:0] entry_rob,
    output wire [IQ_ENTRIES*OP_BITS-1:0] entry_opcode,
    output wire [IQ_ENTRIES*2-1:0] entry_class,
    output wire [IQ_ENTRIES-1:0] entry_src0_valid,
    output wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_src0_tag,
    output wire [IQ_ENTRIES-1:0] entry_src1_valid,
    output wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_src1_tag,
    output wire [IQ_ENTRIES-1:0] entry_dest_valid,
    output wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_dest_tag,
    output wire [IQ_ENTRIES*$clog2(ISSUE_WIDTH)-1:0] entry_port,
    output wire [IQ_ENTRIES-1:0] entry_two_beat,
    output wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES+1)-1:0] port_count
);

  `include "pyr_defs.vh"

  localparam FREE_GROUP = 8;
  localparam FREE_GROUPS = IQ_ENTRIES / FREE_GROUP;
  localparam [OCCUPANCY_BITS-1:0] READY_ENTRIES =
      IQ_THREAD_CAP[OCCUPANCY_BITS-1:0] - ISSUE_WIDTH[OCCUPANCY_BITS-1:0];
  localparam [OCCUPANCY_BITS-1:0] READY_FREE = ISSUE_WIDTH[OCCUPANCY_BITS-1:0];

  // Count the set bits below a position
  function [OCCUPANCY_BITS-1:0] count_below;
    input [IQ_ENTRIES-1:0] bits;
    input integer width;
    integer k;
    begin
      count_below = {OCCUPANCY_BITS{1'b0}};
      for (k = 0; k < width; k = k + 1) begin
        count_below = count_below + {{(OCCUPANCY_BITS - 1) {1'b0}}, bits[k]};
      end
    end
  endfunction

  // Count set bits of an entry vector
  function [OCCUPANCY_BITS-1:0] count_entries;
    input [IQ_ENTRIES-1:0] bits;
    integer k;
    begin
      count_entries = {OCCUPANCY_BITS{1'b0}};
      for (k = 0; k < IQ_ENTRIES; k = k + 1) begin
        count_entries = count_entries + {{(OCCUPANCY_BITS - 1) {1'b0}}, bits[k]};
      end
    end
  endfunction

  // Index of the set bit of a one-hot entry vector
  function [ENTRY_BITS-1:0] entry_index;
    input [IQ_ENTRIES-1:0] onehot;
    integer k;
    begin
      entry_index = {ENTRY_BITS{1'b0}};
      for (k = 0; k < IQ_ENTRIES; k = k + 1) begin
        if (onehot[k]) begin
          entry_index = entry_index | k[ENTRY_BITS-1:0];
        end
      end
    end
  endfunction

  reg [IQ_ENTRIES-1:0] valid_reg;
  reg [IQ_ENTRIES-1:0] window_reg;
  reg [IQ_ENTRIES-1:0] flushed_reg;
  reg [THREAD_BITS-1:0] flushed_thread_reg;
  reg [OCCUPANCY_BITS-1:0] free_count_reg;
  reg [THREADS*OCCUPANCY_BITS-1:0] thread_count_reg;
  reg [ISSUE_WIDTH*OCCUPANCY_BITS-1:0] port_count_reg;
  reg [THREADS-1:0] ready_reg;

  reg [IQ_ENTRIES*THREAD_BITS-1:0] thread_reg;
  reg [IQ_ENTRIES*ROB_BITS-1:0] rob_reg;
  reg [IQ_ENTRIES*OP_BITS-1:0] opcode_reg;
  reg [IQ_ENTRIES*CLASS_BITS-1:0] class_reg;
  reg [IQ_ENTRIES-1:0] src0_valid_reg;
  reg [IQ_ENTRIES*TAG_BITS-1:0] src0_tag_reg;
  reg [IQ_ENTRIES-1:0] src1_valid_reg;
  reg [IQ_ENTRIES*TAG_BITS-1:0] src1_tag_reg;
  reg [IQ_ENTRIES-1:0] dest_valid_reg;
  reg [IQ_ENTRIES*TAG_BITS-1:0] dest_tag_reg;
  reg [IQ_ENTRIES*PORT_BITS-1:0] port_reg;
  reg [IQ_ENTRIES-1:0] two_beat_reg;

  wire [IQ_ENTRIES-1:0] free = ~valid_reg;

  // Rank free entries in groups of eight, then across groups
  reg [FREE_GROUPS*OCCUPANCY_BITS-1:0] group_base;
  reg [IQ_ENTRIES*OCCUPANCY_BITS-1:0] free_rank;
  integer g;
  integer e;

  always @(*) begin
    group_base = {FREE_GROUPS * OCCUPANCY_BITS{1'b0}};
    for (g = 1; g < FREE_GROUPS; g = g + 1) begin
      group_base[g*OCCUPANCY_BITS+:OCCUPANCY_BITS] =
          group_base[(g-1)*OCCUPANCY_BITS+:OCCUPANCY_BITS]
          + count_below(free >> ((g - 1) * FREE_GROUP), FREE_GROUP);
    end
    for (e = 0; e < IQ_ENTRIES; e = e + 1) begin
      free_rank[e*OCCUPANCY_BITS+:OCCUPANCY_BITS] =
          group_base[(e/FREE_GROUP)*OCCUPANCY_BITS+:OCCUPANCY_BITS]
          + count_below(free >> ((e / FREE_GROUP) * FREE_GROUP), e % FREE_GROUP);
    end
  end

  // Give the k-th valid slot the k-th free entry
  wire [ISSUE_WIDTH-1:0] slot_flush;
  wire [ISSUE_WIDTH*IQ_ENTRIES-1:0] slot_target;
  wire [IQ_ENTRIES-1:0] alloc;

  genvar k;
  generate
    for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_slot
      wire [OCCUPANCY_BITS-1:0] slot_rank = count_below(
          {{(IQ_ENTRIES - ISSUE_WIDTH) {1'b0}}, s_disp_valid}, k
      );
      reg [IQ_ENTRIES-1:0] target;

      always @(*) begin
        for (e = 0; e < IQ_ENTRIES; e = e + 1) begin
          target[e] = free[e] & (free_rank[e*OCCUPANCY_BITS+:OCCUPANCY_BITS] == slot_rank);
        end
      end

      assign slot_target[k*IQ_ENTRIES+:IQ_ENTRIES] = target;
      assign disp_write[k] = s_disp_valid[k] & ~slot_flush[k] & (|target);
      assign disp_entry[k*ENTRY_BITS+:ENTRY_BITS] = entry_index(target);
    end
  endgenerate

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
  ) u_slot_flush (
      .flush_valid(s_flush_valid),
      .flush_thread(s_flush_thread),
      .flush_rob(s_flush_rob),
      .item_thread(s_disp_thread),
      .item_rob(s_disp_rob),
      .item_flush(slot_flush)
  );

  // Write the payload of each allocated entry
  reg [IQ_ENTRIES-1:0] alloc_vec;
  reg [IQ_ENTRIES*THREAD_BITS-1:0] thread_next;
  reg [IQ_ENTRIES*ROB_BITS-1:0] rob_next;
  reg [IQ_ENTRIES*OP_BITS-1:0] opcode_next;
  reg [IQ_ENTRIES*CLASS_BITS-1:0] class_next;
  reg [IQ_ENTRIES-1:0] src0_valid_next;
  reg [IQ_ENTRIES*TAG_BITS-1:0] src0_tag_next;
  reg [IQ_ENTRIES-1:0] src1_valid_next;
  reg [IQ_ENTRIES*TAG_BITS-1:0] src1_tag_next;
  reg [IQ_ENTRIES-1:0] dest_valid_next;
  reg [IQ_ENTRIES*TAG_BITS-1:0] dest_tag_next;
  reg [IQ_ENTRIES*PORT_BITS-1:0] port_next;
  reg [IQ_ENTRIES-1:0] two_beat_next;
  integer s;

  always @(*) begin
    alloc_vec = {IQ_ENTRIES{1'b0}};
    thread_next = thread_reg;
    rob_next = rob_reg;
    opcode_next = opcode_reg;
    class_next = class_reg;
    src0_valid_next = src0_valid_reg;
    src0_tag_next = src0_tag_reg;
    src1_valid_next = src1_valid_reg;
    src1_tag_next = src1_tag_reg;
    dest_valid_next = dest_valid_reg;
    dest_tag_next = dest_tag_reg;
    port_next = port_reg;
    two_beat_next = two_beat_reg;
    for (e = 0; e < IQ_ENTRIES; e = e + 1) begin
      for (s = 0; s < ISSUE_WIDTH; s = s + 1) begin
        if (disp_write[s] && slot_target[s*IQ_ENTRIES+e]) begin
          alloc_vec[e] = 1'b1;
          thread_next[e*THREAD_BITS+:THREAD_BITS] = s_disp_thread[s*THREAD_BITS+:THREAD_BITS];
          rob_next[e*ROB_BITS+:ROB_BITS] = s_disp_rob[s*ROB_BITS+:ROB_BITS];
          opcode_next[e*OP_BITS+:OP_BITS] = s_disp_opcode[s*OP_BITS+:OP_BITS];
          class_next[e*CLASS_BITS+:CLASS_BITS] = s_disp_class[s*CLASS_BITS+:CLASS_BITS];
          src0_valid_next[e] = s_disp_src0_valid[s];
          src0_tag_next[e*TAG_BITS+:TAG_BITS] = s_disp_src0_tag[s*TAG_BITS+:TAG_BITS];
          src1_valid_next[e] = s_disp_src1_valid[s];
          src1_tag_next[e*TAG_BITS+:TAG_BITS] = s_disp_src1_tag[s*TAG_BITS+:TAG_BITS];
          dest_valid_next[e] = s_disp_dest_valid[s];
          dest_tag_next[e*TAG_BITS+:TAG_BITS] = s_disp_dest_tag[s*TAG_BITS+:TAG_BITS];
          port_next[e*PORT_BITS+:PORT_BITS] = disp_port[s*PORT_BITS+:PORT_BITS];
          two_beat_next[e] = disp_two_beat[s];
        end
      end
    end
  end

  assign alloc = alloc_vec;

  always @(posedge clk) begin
    thread_reg <= thread_next;
    rob_reg <= rob_next;
    opcode_reg <= opcode_next;
    class_reg <= class_next;
    src0_valid_reg <= src0_valid_next;
    src0_tag_reg <= src0_tag_next;
    src1_valid_reg <= src1_valid_next;
    src1_tag_reg <= src1_tag_next;
    dest_valid_reg <= dest_valid_next;
    dest_tag_reg <= dest_tag_next;
    port_reg <= port_next;
    two_beat_reg <= two_beat_next;
  end

  // Compare every entry with the flush
  wire [IQ_ENTRIES-1:0] entry_flush_match;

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
      .ITEMS(IQ_ENTRIES)
  ) u_entry_flush (
      .flush_valid(s_flush_valid),
      .flush_thread(s_flush_thread),
      .flush_rob(s_flush_rob),
      .item_thread(thread_reg),
      .item_rob(rob_reg),
      .item_flush(entry_flush_match)
  );

  // Decode releases and returns by entry
  reg [IQ_ENTRIES-1:0] release_vec;
  reg [IQ_ENTRIES-1:0] return_vec;
  integer p;

  always @(*) begin
    release_vec = {IQ_ENTRIES{1'b0}};
    return_vec  = {IQ_ENTRIES{1'b0}};
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      if (rd_pass[p]) begin
        release_vec[rd_entry[p*ENTRY_BITS+:ENTRY_BITS]] = 1'b1;
      end
      if (rd_kill[p]) begin
        return_vec[rd_entry[p*ENTRY_BITS+:ENTRY_BITS]] = 1'b1;
      end
      if (ar_kill[p]) begin
        return_vec[ar_entry[p*ENTRY_BITS+:ENTRY_BITS]] = 1'b1;
      end
    end
  end

  // Update the entry states
  wire [IQ_ENTRIES-1:0] flushed = valid_reg & entry_flush_match & ~release_vec;
  wire [IQ_ENTRIES-1:0] stay = valid_reg & ~release_vec & ~flushed;
  wire [IQ_ENTRIES-1:0] valid_next = stay | alloc;
  wire [IQ_ENTRIES-1:0] window_next = stay & ((window_reg & ~return_vec) | sel_grant);

  always @(posedge clk) begin
    if (rst) begin
      valid_reg   <= {IQ_ENTRIES{1'b0}};
      window_reg  <= {IQ_ENTRIES{1'b0}};
      flushed_reg <= {IQ_ENTRIES{1'b0}};
    end else begin
      valid_reg   <= valid_next;
      window_reg  <= window_next;
      flushed_reg <= flushed;
    end
  end

  always @(posedge clk) begin
    flushed_thread_reg <= s_flush_thread;
  end

  // Count allocations and releases by thread and port
  reg [COUNT_BITS-1:0] alloc_total;
  reg [COUNT_BITS-1:0] release_total;
  reg [THREADS*COUNT_BITS-1:0] alloc_thread;
  reg [THREADS*COUNT_BITS-1:0] release_thread;
  reg [ISSUE_WIDTH*COUNT_BITS-1:0] alloc_port;
  integer t;

  always @(*) begin
    alloc_total = {COUNT_BITS{1'b0}};
    release_total = {COUNT_BITS{1'b0}};
    alloc_thread = {THREADS * COUNT_BITS{1'b0}};
    release_thread = {THREADS * COUNT_BITS{1'b0}};
    alloc_port = {ISSUE_WIDTH * COUNT_BITS{1'b0}};
    for (s = 0; s < ISSUE_WIDTH; s = s + 1) begin
      if (disp_write[s]) begin
        alloc_total = alloc_total + 1'b1;
        for (t = 0; t < THREADS; t = t + 1) begin
          if (s_disp_thread[s*THREAD_BITS+:THREAD_BITS] == t[THREAD_BITS-1:0]) begin
            alloc_thread[t*COUNT_BITS+:COUNT_BITS] = alloc_thread[t*COUNT_BITS+:COUNT_BITS] + 1'b1;
          end
        end
        for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
          if (disp_port[s*PORT_BITS+:PORT_BITS] == p[PORT_BITS-1:0]) begin
            alloc_port[p*COUNT_BITS+:COUNT_BITS] = alloc_port[p*COUNT_BITS+:COUNT_BITS] + 1'b1;
          end
        end
      end
      if (rd_pass[s]) begin
        release_total = release_total + 1'b1;
        for (t = 0; t < THREADS; t = t + 1) begin
          if (thread_reg[rd_entry[s*ENTRY_BITS+:ENTRY_BITS]*THREAD_BITS+:THREAD_BITS] == t[THREAD_BITS-1:0]) begin
            release_thread[t*COUNT_BITS+:COUNT_BITS] =
                release_thread[t*COUNT_BITS+:COUNT_BITS] + 1'b1;
          end
        end
      end
    end
  end

  // Credit flushed entries to the free and thread counts one cycle late, to
  // keep the popcount off the ready path. Ready is only pessimistic for that
  // cycle. The port counts take the credit at once, because the group
  // dispatched in the next cycle is bound from them.
  reg [ISSUE_WIDTH*OCCUPANCY_BITS-1:0] flushed_port;
  wire [OCCUPANCY_BITS-1:0] flushed_total = count_entries(flushed_reg);

  always @(*) begin
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      flushed_port[p*OCCUPANCY_BITS+:OCCUPANCY_BITS] =
          count_entries(flushed & port_match(p[PORT_BITS-1:0]));
    end
  end

  // Mark the entries bound to one port
  function [IQ_ENTRIES-1:0] port_match;
    input [PORT_BITS-1:0] port;
    integer m;
    begin
      for (m = 0; m < IQ_ENTRIES; m = m + 1) begin
        port_match[m] = (port_reg[m*PORT_BITS+:PORT_BITS] == port);
      end
    end
  endfunction

  // Project the counts to the next cycle
  wire [OCCUPANCY_BITS-1:0] free_count_next = free_count_reg + flushed_total
      + {{(OCCUPANCY_BITS - COUNT_BITS) {1'b0}}, release_total}
      - {{(OCCUPANCY_BITS - COUNT_BITS) {1'b0}}, alloc_total};
  reg [THREADS*OCCUPANCY_BITS-1:0] thread_count_next;
  reg [ISSUE_WIDTH*OCCUPANCY_BITS-1:0] port_count_next;
  reg [THREADS-1:0] ready_next;

  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      thread_count_next[t*OCCUPANCY_BITS+:OCCUPANCY_BITS] =
          thread_count_reg[t*OCCUPANCY_BITS+:OCCUPANCY_BITS]
          + {{(OCCUPANCY_BITS - COUNT_BITS) {1'b0}}, alloc_thread[t*COUNT_BITS+:COUNT_BITS]}
          - {{(OCCUPANCY_BITS - COUNT_BITS) {1'b0}}, release_thread[t*COUNT_BITS+:COUNT_BITS]}
          - ((flushed_thread_reg == t[THREAD_BITS-1:0]) ? flushed_total : {OCCUPANCY_BITS{1'b0}});
      ready_next[t] = (free_count_next >= READY_FREE)
          & (thread_count_next[t*OCCUPANCY_BITS+:OCCUPANCY_BITS] <= READY_ENTRIES);
    end
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      port_count_next[p*OCCUPANCY_BITS+:OCCUPANCY_BITS] =
          port_count_reg[p*OCCUPANCY_BITS+:OCCUPANCY_BITS]
          + {{(OCCUPANCY_BITS - COUNT_BITS) {1'b0}}, alloc_port[p*COUNT_BITS+:COUNT_BITS]}
          - {{(OCCUPANCY_BITS - 1) {1'b0}}, rd_pass[p]}
          - flushed_port[p*OCCUPANCY_BITS+:OCCUPANCY_BITS];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      free_count_reg <= IQ_ENTRIES[OCCUPANCY_BITS-1:0];
      thread_count_reg <= {THREADS * OCCUPANCY_BITS{1'b0}};
      port_count_reg <= {ISSUE_WIDTH * OCCUPANCY_BITS{1'b0}};
      ready_reg <= {THREADS{1'b0}};
    end else begin
      free_count_reg <= free_count_next;
      thread_count_reg <= thread_count_next;
      port_count_reg <= port_count_next;
      ready_reg <= ready_next;
    end
  end

  // Gate ready with reset, which the register alone misses in the first
  // reset cycle
  assign s_disp_ready = ready_reg & {THREADS{~rst}};

  // Outputs
  assign entry_valid = valid_reg;
  assign entry_waiting = valid_reg & ~window_reg;
  assign entry_flush = valid_reg & entry_flush_match;
  assign entry_thread = thread_reg;
  assign entry_rob = rob_reg;
  assign entry_opcode = opcode_reg;
  assign entry_class = class_reg;
  assign entry_src0_valid = src0_valid_reg;
  assign entry_src0_tag = src0_tag_reg;
  assign entry_src1_valid = src1_valid_reg;
  assign entry_src1_tag = src1_tag_reg;
  assign entry_dest_valid = dest_valid_reg;
  assign entry_dest_tag = dest_tag_reg;
  assign entry_port = port_reg;
  assign entry_two_beat = two_beat_reg;
  assign port_count = port_count_reg;

endmodule

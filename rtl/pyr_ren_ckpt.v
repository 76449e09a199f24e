// Checkpoint rings

module pyr_ren_ckpt #(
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

    // Checkpoint taken by the renamed group
    input wire ren_keep,
    input wire [pyr_ren_index_bits(THREADS)-1:0] ren_thread,
    input wire ckpt_req,
    input wire [ROB_BITS-1:0] ren_rob,
    input wire [AREGS*$clog2(PREGS)-1:0] snapshot,

    // Flush and in-order release
    input wire flush_take,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,
    input wire [THREADS*ROB_BITS-1:0] head,

    // Restore point, the cycle after the flush
    output wire restore_valid,
    output wire [pyr_ren_index_bits(THREADS)-1:0] restore_thread,
    output wire restore_ckpt,
    output wire [ROB_BITS-1:0] restore_first,
    output wire [AREGS*$clog2(PREGS)-1:0] restore_map,

    // Events
    output wire perf_ckpt_miss
);

  `include "pyr_ren_defs.vh"

  localparam ENTRIES = THREADS * CKPTS;
  localparam [THREADS-1:0] FIRST_THREAD = 1;
  localparam [CKPTS-1:0] FIRST_ENTRY = 1;
  localparam [31:0] LAST_INDEX = CKPTS - 1;
  localparam [CKPT_BITS-1:0] LAST_ENTRY = LAST_INDEX[CKPT_BITS-1:0];

  genvar t;
  genvar e;

  // Every entry, thread-major
  wire [ENTRIES*ROB_BITS-1:0] entry_first;
  wire [ENTRIES*MAP_BITS-1:0] entry_map;
  wire [ENTRIES-1:0] flush_pick;
  wire [THREADS-1:0] thread_full;

  reg restore_valid_reg;
  reg [THREAD_BITS-1:0] restore_thread_reg;
  reg restore_ckpt_reg;
  reg [ENTRIES-1:0] restore_pick_reg;
  reg miss_reg;

  // Decode the threads
  wire ren_ckpt = ren_keep & ckpt_req;
  wire [THREADS-1:0] ren_onehot = FIRST_THREAD << ren_thread;
  wire [THREADS-1:0] flush_onehot = {THREADS{flush_take}} & (FIRST_THREAD << s_flush_thread);

  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      // The valid entries form one run in age order that ends just before the tail, so the
      // ring keeps no head pointer.
      reg [CKPTS-1:0] valid_reg;
      reg [CKPT_BITS-1:0] tail_reg;

      wire [ROB_BITS-1:0] thread_head = head[t*ROB_BITS+:ROB_BITS];
      wire [CKPTS-1:0] tail_onehot = FIRST_ENTRY << tail_reg;
      wire full = |(valid_reg & tail_onehot);
      wire flushing = flush_onehot[t];
      wire allocate = ren_ckpt & ren_onehot[t] & ~full;

      // Classify the entries against the head and the flush
      wire [CKPTS-1:0] live;
      wire [CKPTS-1:0] reach;
      wire [CKPTS-1:0] stay;
      wire [CKPTS-1:0] pick;
      wire [CKPTS*CKPT_BITS-1:0] pick_index;
      wire [CKPTS*CKPT_BITS-1:0] pick_after;

      for (e = 0; e < CKPTS; e = e + 1) begin : g_entry
        localparam [31:0] NEXT = (e == CKPTS - 1) ? 0 : e + 1;
        localparam [31:0] INDEX = e;

        reg  [ROB_BITS-1:0] first_reg;
        reg  [MAP_BITS-1:0] snapshot_reg;

        wire [ROB_BITS-1:0] before_first = first_reg - 1'b1;

        // Release an entry once the head passes its first id. It is also left out of the
        // search, because the committed map is then a later restore point.
        assign live[e] = valid_reg[e] & ~older(first_reg, thread_head);

        // Compare with r through first - 1 to keep the increment off the flush path
        assign reach[e] = live[e] & ~older(s_flush_rob, before_first);
        assign stay[e] = live[e] & ~older(s_flush_rob, first_reg);

        // Pick the newest entry in reach, the last before a gap or the tail
        assign pick[e] = reach[e] & (~reach[NEXT] | tail_onehot[NEXT]);
        assign pick_index[e*CKPT_BITS+:CKPT_BITS] = {CKPT_BITS{pick[e]}} & INDEX[CKPT_BITS-1:0];
        assign pick_after[e*CKPT_BITS+:CKPT_BITS] = {CKPT_BITS{pick[e]}} & NEXT[CKPT_BITS-1:0];

        always @(posedge clk) begin
          if (allocate & tail_onehot[e]) begin
            first_reg <= ren_rob;
            snapshot_reg <= snapshot;
          end
        end

        assign entry_first[(t*CKPTS+e)*ROB_BITS+:ROB_BITS] = first_reg;
        assign entry_map[(t*CKPTS+e)*MAP_BITS+:MAP_BITS]   = snapshot_reg;
      end

      // Cut the ring back after the picked entry, or before it when its group is removed
      wire found = |pick;
      wire pick_stays = |(pick & stay);
      wire [CKPT_BITS-1:0] pick_at = or_index(pick_index);
      wire [CKPT_BITS-1:0] pick_next = or_index(pick_after);
      wire [CKPT_BITS-1:0] tail_flush = ~found ? tail_reg : pick_stays ? pick_next : pick_at;

      // Advance the tail on an allocation
      wire [CKPT_BITS-1:0] tail_step = (tail_reg == LAST_ENTRY)
          ? {CKPT_BITS{1'b0}} : tail_reg + 1'b1;

      wire [CKPTS-1:0] valid_next = flushing ? stay : live | ({CKPTS{allocate}} & tail_onehot);
      wire [CKPT_BITS-1:0] tail_next = flushing ? tail_flush : allocate ? tail_step : tail_reg;

      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= {CKPTS{1'b0}};
          tail_reg  <= {CKPT_BITS{1'b0}};
        end else begin
          valid_reg <= valid_next;
          tail_reg  <= tail_next;
        end
      end

      assign thread_full[t] = full;
      assign flush_pick[t*CKPTS+:CKPTS] = {CKPTS{flushing}} & pick;
    end
  endgenerate

  // Hold the search result for the restore in the next cycle
  always @(posedge clk) begin
    if (rst) begin
      restore_valid_reg <= 1'b0;
      restore_thread_reg <= {THREAD_BITS{1'b0}};
      restore_ckpt_reg <= 1'b0;
      restore_pick_reg <= {ENTRIES{1'b0}};
      miss_reg <= 1'b0;
    end else begin
      restore_valid_reg <= flush_take;
      restore_thread_reg <= s_flush_thread;
      restore_ckpt_reg <= |flush_pick;
      restore_pick_reg <= flush_pick;
      miss_reg <= ren_ckpt & |(ren_onehot & thread_full);
    end
  end

  // Read the picked entry
  assign restore_valid = restore_valid_reg;
  assign restore_thread = restore_thread_reg;
  assign restore_ckpt = restore_ckpt_reg;
  assign restore_first = select_first(restore_pick_reg, entry_first);
  assign restore_map = select_map(restore_pick_reg, entry_map);
  assign perf_ckpt_miss = miss_reg;

  // Age compare with the wrap bit, a strictly older than b
  function older;
    input [ROB_BITS-1:0] a;
    input [ROB_BITS-1:0] b;
    begin
      if (a[ROB_BITS-1] == b[ROB_BITS-1]) begin
        older = a[LOG_BITS-1:0] < b[LOG_BITS-1:0];
      end else begin
        older = a[LOG_BITS-1:0] > b[LOG_BITS-1:0];
      end
    end
  endfunction

  // OR of one-hot masked fields
  function [CKPT_BITS-1:0] or_index;
    input [CKPTS*CKPT_BITS-1:0] fields;
    integer n;
    begin
      or_index = {CKPT_BITS{1'b0}};
      for (n = 0; n < CKPTS; n = n + 1) begin
        or_index = or_index | fields[n*CKPT_BITS+:CKPT_BITS];
      end
    end
  endfunction

  function [ROB_BITS-1:0] select_first;
    input [ENTRIES-1:0] onehot;
    input [ENTRIES*ROB_BITS-1:0] fields;
    integer n;
    begin
      select_first = {ROB_BITS{1'b0}};
      for (n = 0; n < ENTRIES; n = n + 1) begin
        select_first = select_first | ({ROB_BITS{onehot[n]}} & fields[n*ROB_BITS+:ROB_BITS]);
      end
    end
  endfunction

  function [MAP_BITS-1:0] select_map;
    input [ENTRIES-1:0] onehot;
    input [ENTRIES*MAP_BITS-1:0] fields;
    integer n;
    begin
      select_map = {MAP_BITS{1'b0}};
      for (n = 0; n < ENTRIES; n = n + 1) begin
        select_map = select_map | ({MAP_BITS{onehot[n]}} & fields[n*MAP_BITS+:MAP_BITS]);
      end
    end
  endfunction

endmodule

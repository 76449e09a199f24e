// Rename log and recovery

module pyr_ren_log #(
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

    // Rename
    output wire [THREADS-1:0] s_ren_ready,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_ren_thread,
    input wire [WIDTH-1:0] slot_valid,
    input wire [WIDTH-1:0] dest_use,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_dest_areg,
    input wire [WIDTH*$clog2(PREGS)-1:0] new_tag,
    input wire [WIDTH*$clog2(PREGS)-1:0] old_tag,
    output wire ren_keep,
    output wire [ROB_BITS-1:0] ren_rob,

    // Ready terms
    input wire free_room_next,
    input wire out_room_next,

    // Commit
    input wire [WIDTH-1:0] s_cmt_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_cmt_thread,
    output wire [WIDTH-1:0] cmt_write_valid,
    output wire [pyr_ren_index_bits(THREADS)-1:0] cmt_write_thread,
    output wire [WIDTH*$clog2(AREGS)-1:0] cmt_write_areg,
    output wire [WIDTH*$clog2(PREGS)-1:0] cmt_write_tag,
    output wire [WIDTH*$clog2(PREGS)-1:0] cmt_free_tag,

    // Flush
    input wire s_flush_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,
    output wire flush_take,
    output wire [THREADS*ROB_BITS-1:0] head,

    // Restore point
    input wire restore_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] restore_thread,
    input wire restore_ckpt,
    input wire [ROB_BITS-1:0] restore_first,

    // Redo walk
    output wire [THREADS*WIDTH-1:0] redo_valid,
    output wire [THREADS*WIDTH*$clog2(AREGS)-1:0] redo_areg,
    output wire [THREADS*WIDTH*$clog2(PREGS)-1:0] redo_tag,

    // Release walk
    output wire [2*WIDTH-1:0] rec_push_valid,
    output wire [2*WIDTH*$clog2(PREGS)-1:0] rec_push_tag,

    // Events
    output wire [$clog2(WIDTH+1)-1:0] perf_renamed,
    output wire [THREADS-1:0] perf_stall_free,
    output wire [THREADS-1:0] perf_stall_log,
    output wire [THREADS-1:0] perf_stall_recover,
    output wire [THREADS-1:0] perf_stall_down,
    output wire [THREADS-1:0] perf_walk
);

  `include "pyr_ren_defs.vh"

  // Entry i of a thread sits in bank i mod LOG_BANKS, so W consecutive
  // entries fall in distinct banks
  localparam LOG_BANKS = 1 << SLOT_BITS;
  localparam ROW_BITS = LOG_BITS - SLOT_BITS;
  localparam ROWS = 1 << ROW_BITS;
  localparam THREAD_BANKS = THREADS * LOG_BANKS;

  // Entry fields written at rename and read by commit, redo and release
  localparam REN_FIELD_BITS = 1 + AREG_BITS + 2 * TAG_BITS;
  localparam REDO_FIELD_BITS = 1 + AREG_BITS + TAG_BITS;
  localparam WALK_FIELD_BITS = 1 + TAG_BITS;

  localparam [LOG_BITS-1:0] WIDTH_INDEX = WIDTH[LOG_BITS-1:0];

  genvar t;
  genvar b;
  genvar j;
  genvar k;
  genvar g;

  // Log entries, at [t * LOG_DEPTH + i] for thread t and index i
  reg [THREADS*LOG_DEPTH-1:0] entry_dest_reg;
  wire [THREADS*LOG_DEPTH-1:0] entry_dest_next;
  reg [THREADS*LOG_DEPTH-1:0] entry_release_reg;
  wire [THREADS*LOG_DEPTH-1:0] entry_release_next;
  reg [THREADS*LOG_DEPTH*AREG_BITS-1:0] entry_areg_reg;
  wire [THREADS*LOG_DEPTH*AREG_BITS-1:0] entry_areg_next;
  reg [THREADS*LOG_DEPTH*TAG_BITS-1:0] entry_tag_reg;
  wire [THREADS*LOG_DEPTH*TAG_BITS-1:0] entry_tag_next;
  reg [THREADS*LOG_DEPTH*TAG_BITS-1:0] entry_old_reg;
  wire [THREADS*LOG_DEPTH*TAG_BITS-1:0] entry_old_next;

  // Oldest id in flight and next id of each thread
  reg [THREADS*ROB_BITS-1:0] head_reg;
  wire [THREADS*ROB_BITS-1:0] head_next;
  reg [THREADS*ROB_BITS-1:0] tail_reg;
  wire [THREADS*ROB_BITS-1:0] tail_next;

  // Ready bits, and the terms that set them, for the stall events
  reg [THREADS-1:0] ready_reg;
  wire [THREADS-1:0] ready_next;
  reg free_room_reg;
  reg out_room_reg;
  reg [THREADS-1:0] log_room_reg;
  wire [THREADS-1:0] log_room_next;
  reg [THREADS-1:0] recover_clear_reg;
  wire [THREADS-1:0] recover_clear_next;

  // Commit stage
  reg [WIDTH-1:0] cmt_valid_reg;
  reg [THREAD_BITS-1:0] cmt_thread_reg;
  reg [WIDTH*AREG_BITS-1:0] cmt_areg_reg;
  reg [WIDTH*TAG_BITS-1:0] cmt_tag_reg;
  reg [WIDTH*TAG_BITS-1:0] cmt_old_reg;

  // Events
  reg [COUNT_BITS-1:0] perf_renamed_reg;
  reg [THREADS-1:0] perf_stall_free_reg;
  reg [THREADS-1:0] perf_stall_log_reg;
  reg [THREADS-1:0] perf_stall_recover_reg;
  reg [THREADS-1:0] perf_stall_down_reg;
  reg [THREADS-1:0] perf_walk_reg;

  // Decode the committing thread
  wire [THREADS-1:0] cmt_select;

  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_decode
      localparam [THREAD_BITS-1:0] THREAD = t;

      assign cmt_select[t] = (s_cmt_thread == THREAD) & ~rst;
    end
  endgenerate

  // Decode the renaming thread and select its next id. The port wires of
  // s_ren_thread go only to this kept module and to pyr_ren_log_flush,
  // because a decode shared with the log writes put ren_rob at the far end of
  // their buffer tree.
  wire [THREADS-1:0] ren_select;

  pyr_ren_log_pick #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_pick (
      .thread(s_ren_thread),
      .tail  (tail_reg),
      .select(ren_select),
      .rob   (ren_rob)
  );

  // Take the group and step the pointers. This is a module of its own so
  // that synthesis keeps its logic apart from the log writes. It also gives
  // the flush bounds, which come from registers.
  wire [THREADS-1:0] offered_thread;
  wire [COUNT_BITS-1:0] ren_count;
  wire [WIDTH-1:0] cmt_lane;
  wire [THREADS*ROB_BITS-1:0] window_first;
  wire [THREADS*ROB_BITS-1:0] window_last;
  wire [THREADS-1:0] window_wrap;
  wire [THREADS*WIDTH*ROB_BITS-1:0] lane_id;
  wire [THREADS*WIDTH-1:0] lane_live;
  wire [THREADS-1:0] flushed_thread;
  wire [THREADS*ROB_BITS-1:0] tail_grown;

  pyr_ren_log_take #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_take (
      .rst(rst),
      .head(head_reg),
      .tail(tail_reg),
      .ready(ready_reg),
      .ren_select(ren_select),
      .slot_valid(slot_valid),
      .offered(offered_thread),
      .ren_count(ren_count),
      .s_cmt_valid(s_cmt_valid),
      .cmt_select(cmt_select),
      .cmt_lane(cmt_lane),
      .s_flush_rob(s_flush_rob),
      .window_first(window_first),
      .window_last(window_last),
      .window_wrap(window_wrap),
      .lane_id(lane_id),
      .lane_live(lane_live),
      .flushed(flushed_thread),
      .head_next(head_next),
      .tail_next(tail_next),
      .tail_grown(tail_grown),
      .log_room_next(log_room_next)
  );

  // Take the flush and keep the group. The flush and commit ports and
  // s_ren_thread meet only the compares and selects of this kept module, so
  // it decodes both threads again, and its outputs drive flush_take and
  // ren_keep with nothing else on those wires.
  pyr_ren_log_flush #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_flush (
      .rst(rst),
      .s_flush_valid(s_flush_valid),
      .s_flush_thread(s_flush_thread),
      .s_flush_rob(s_flush_rob),
      .window_first(window_first),
      .window_last(window_last),
      .window_wrap(window_wrap),
      .s_cmt_valid(s_cmt_valid),
      .s_cmt_thread(s_cmt_thread),
      .lane_id(lane_id),
      .lane_live(lane_live),
      .s_ren_thread(s_ren_thread),
      .slot_first(slot_valid[0]),
      .ready(ready_reg),
      .flushed(flushed_thread),
      .flush_take(flush_take),
      .ren_keep(ren_keep)
  );

  wire [THREADS-1:0] kept_thread = offered_thread & ~flushed_thread;

  // Decode the bank of slot 0 from each thread's tail
  wire [LOG_BANKS-1:0] ren_start;
  wire [LOG_BANKS*WIDTH-1:0] ren_lane;

  generate
    for (b = 0; b < LOG_BANKS; b = b + 1) begin : g_ren_start
      localparam [SLOT_BITS-1:0] BANK = b;

      wire [THREADS-1:0] tail_start;

      for (t = 0; t < THREADS; t = t + 1) begin : g_thread
        assign tail_start[t] = (tail_reg[t*ROB_BITS+:SLOT_BITS] == BANK);
      end

      assign ren_start[b] = |(ren_select & tail_start);

      for (k = 0; k < WIDTH; k = k + 1) begin : g_lane
        localparam [SLOT_BITS-1:0] LANE = k;
        localparam [SLOT_BITS-1:0] LOW = BANK - LANE;

        assign ren_lane[b*WIDTH+k] = ren_start[LOW];
      end
    end
  endgenerate

  // Rotate the slots into the banks from the tail
  wire [WIDTH*REN_FIELD_BITS-1:0] ren_slot_field;
  wire [LOG_BANKS-1:0] ren_bank_valid;
  wire [LOG_BANKS*REN_FIELD_BITS-1:0] ren_bank_field;

  generate
    for (k = 0; k < WIDTH; k = k + 1) begin : g_ren_slot
      assign ren_slot_field[k*REN_FIELD_BITS+:REN_FIELD_BITS] = {
        old_tag[k*TAG_BITS+:TAG_BITS],
        new_tag[k*TAG_BITS+:TAG_BITS],
        s_ren_dest_areg[k*AREG_BITS+:AREG_BITS],
        dest_use[k]
      };
    end

    for (b = 0; b < LOG_BANKS; b = b + 1) begin : g_ren_bank
      wire [WIDTH-1:0] lane = ren_lane[b*WIDTH+:WIDTH];
      reg [REN_FIELD_BITS-1:0] field;
      integer i;

      always @* begin
        field = {REN_FIELD_BITS{1'b0}};
        for (i = 0; i < WIDTH; i = i + 1) begin
          field = field | ({REN_FIELD_BITS{lane[i]}}
              & ren_slot_field[i*REN_FIELD_BITS+:REN_FIELD_BITS]);
        end
      end

      assign ren_bank_valid[b] = |(lane & slot_valid);
      assign ren_bank_field[b*REN_FIELD_BITS+:REN_FIELD_BITS] = field;
    end
  endgenerate

  // Walks of every thread
  wire [THREADS-1:0] walk_request;
  wire [THREADS-1:0] grant_first;
  wire [THREADS-1:0] grant_second;
  wire [THREADS-1:0] walk_grant = grant_first | grant_second;
  wire [THREADS*WIDTH-1:0] walk_lane;
  wire [THREADS*LOG_BITS-1:0] walk_index;
  wire [THREADS-1:0] recover_next;
  wire [THREADS-1:0] walk_clear_next;
  wire [THREADS-1:0] walk_step;

  // Entry fields for the read ports
  wire [THREADS*LOG_DEPTH*REN_FIELD_BITS-1:0] cmt_entries;
  wire [THREADS*LOG_DEPTH*REDO_FIELD_BITS-1:0] redo_entries;
  wire [THREADS*LOG_DEPTH*WALK_FIELD_BITS-1:0] walk_entries;

  // Rows that each thread writes, commits and releases in each bank
  wire [THREAD_BANKS*ROW_BITS-1:0] ren_row;
  wire [THREAD_BANKS*ROW_BITS-1:0] cmt_row;
  wire [THREAD_BANKS*ROW_BITS-1:0] walk_row;
  wire [THREAD_BANKS-1:0] ren_bank_write;
  wire [THREAD_BANKS-1:0] ren_bank_keep;
  wire [THREAD_BANKS-1:0] cmt_bank_clear;
  wire [THREAD_BANKS-1:0] walk_bank_clear;
  wire [THREADS*LOG_BITS-1:0] head_index;

  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      localparam [THREAD_BITS-1:0] THREAD = t;

      wire [ROB_BITS-1:0] head_id = head_reg[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] tail_id = tail_reg[t*ROB_BITS+:ROB_BITS];
      wire offered = offered_thread[t];
      wire kept = kept_thread[t];
      wire flushed = flushed_thread[t];

      assign head_index[t*LOG_BITS+:LOG_BITS] = head_id[LOG_BITS-1:0];

      // Sequence the restore, the redo and the release walk
      wire [LOG_BITS-1:0] redo_index;
      wire [WIDTH-1:0] redo_lane;

      pyr_ren_log_seq #(
          .THREADS(THREADS),
          .AREGS(AREGS),
          .PREGS(PREGS),
          .WIDTH(WIDTH),
          .ROB_BITS(ROB_BITS),
          .CKPTS(CKPTS),
          .WR_LANES(WR_LANES),
          .OP_BITS(OP_BITS)
      ) u_seq (
          .clk(clk),
          .rst(rst),
          .head(head_id),
          .tail(tail_id),
          .tail_grown(tail_grown[t*ROB_BITS+:ROB_BITS]),
          .flush(flushed),
          .flush_rob(s_flush_rob),
          .restore(restore_valid & (restore_thread == THREAD)),
          .restore_ckpt(restore_ckpt),
          .restore_first(restore_first),
          .redo_index(redo_index),
          .redo_lane(redo_lane),
          .walk_request(walk_request[t]),
          .walk_grant(walk_grant[t]),
          .walk_index(walk_index[t*LOG_BITS+:LOG_BITS]),
          .walk_lane(walk_lane[t*WIDTH+:WIDTH]),
          .recover_next(recover_next[t]),
          .walk_clear_next(walk_clear_next[t]),
          .walk_step(walk_step[t])
      );

      assign recover_clear_next[t] = ~recover_next[t] & walk_clear_next[t];

      // Read the redo entries of the thread
      wire [WIDTH*REDO_FIELD_BITS-1:0] redo_field;

      pyr_ren_log_read #(
          .THREADS(THREADS),
          .AREGS(AREGS),
          .PREGS(PREGS),
          .WIDTH(WIDTH),
          .ROB_BITS(ROB_BITS),
          .CKPTS(CKPTS),
          .WR_LANES(WR_LANES),
          .OP_BITS(OP_BITS),
          .SOURCES(1),
          .FIELD_BITS(REDO_FIELD_BITS)
      ) u_redo_read (
          .entries(redo_entries[t*LOG_DEPTH*REDO_FIELD_BITS+:LOG_DEPTH*REDO_FIELD_BITS]),
          .start  (redo_index),
          .lanes  (redo_field)
      );

      for (k = 0; k < WIDTH; k = k + 1) begin : g_redo_lane
        wire [REDO_FIELD_BITS-1:0] field = redo_field[k*REDO_FIELD_BITS+:REDO_FIELD_BITS];

        assign redo_valid[t*WIDTH+k] = redo_lane[k] & field[0];
        assign redo_areg[(t*WIDTH+k)*AREG_BITS+:AREG_BITS] = field[1+:AREG_BITS];
        assign redo_tag[(t*WIDTH+k)*TAG_BITS+:TAG_BITS] = field[1+AREG_BITS+:TAG_BITS];
      end

      // Place the writes and clears of the thread in bank rows
      wire [LOG_BITS-1:0] walk_first = walk_index[t*LOG_BITS+:LOG_BITS];
      wire [LOG_BANKS-1:0] cmt_bank_valid = lanes_to_banks(head_id[SLOT_BITS-1:0], cmt_lane);
      wire [LOG_BANKS-1:0] walk_bank_valid = lanes_to_banks(
          walk_first[SLOT_BITS-1:0], walk_lane[t*WIDTH+:WIDTH]
      );

      for (b = 0; b < LOG_BANKS; b = b + 1) begin : g_bank
        localparam TB = t * LOG_BANKS + b;
        localparam [SLOT_BITS-1:0] BANK = b;

        assign ren_row[TB*ROW_BITS+:ROW_BITS] = bank_row(tail_id[LOG_BITS-1:0], BANK);
        assign cmt_row[TB*ROW_BITS+:ROW_BITS] = bank_row(head_id[LOG_BITS-1:0], BANK);
        assign walk_row[TB*ROW_BITS+:ROW_BITS] = bank_row(walk_first, BANK);
        assign ren_bank_write[TB] = offered & ren_bank_valid[b];
        assign ren_bank_keep[TB] = kept & ren_bank_valid[b];
        assign cmt_bank_clear[TB] = cmt_select[t] & cmt_bank_valid[b];
        assign walk_bank_clear[TB] = walk_grant[t] & walk_bank_valid[b];
      end
    end
  endgenerate

  // Write, commit and release each entry. Only the destination and release
  // bits wait for the flush decision. The other fields of a dropped group
  // land beyond the tail, in entries that hold nothing, because the ready bit
  // keeps the release walk at least W entries ahead.
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_entry_thread
      for (j = 0; j < ROWS; j = j + 1) begin : g_row
        localparam [ROW_BITS-1:0] ROW = j;

        for (b = 0; b < LOG_BANKS; b = b + 1) begin : g_bank
          localparam E = t * LOG_DEPTH + j * LOG_BANKS + b;
          localparam TB = t * LOG_BANKS + b;

          wire row_match = (ren_row[TB*ROW_BITS+:ROW_BITS] == ROW);
          wire write = ren_bank_write[TB] & row_match;
          wire keep = ren_bank_keep[TB] & row_match;
          wire commit = cmt_bank_clear[TB] & (cmt_row[TB*ROW_BITS+:ROW_BITS] == ROW);
          wire freed = walk_bank_clear[TB] & (walk_row[TB*ROW_BITS+:ROW_BITS] == ROW);
          wire [REN_FIELD_BITS-1:0] field = ren_bank_field[b*REN_FIELD_BITS+:REN_FIELD_BITS];

          assign entry_dest_next[E] = keep ? field[0] : entry_dest_reg[E];
          assign entry_release_next[E] = keep ? field[0] : entry_release_reg[E] & ~commit & ~freed;
          assign entry_areg_next[E*AREG_BITS+:AREG_BITS] =
              write ? field[1+:AREG_BITS] : entry_areg_reg[E*AREG_BITS+:AREG_BITS];
          assign entry_tag_next[E*TAG_BITS+:TAG_BITS] =
              write ? field[1+AREG_BITS+:TAG_BITS] : entry_tag_reg[E*TAG_BITS+:TAG_BITS];
          assign entry_old_next[E*TAG_BITS+:TAG_BITS] =
              write ? field[1+AREG_BITS+TAG_BITS+:TAG_BITS] : entry_old_reg[E*TAG_BITS+:TAG_BITS];

          // Pack the fields for the read ports
          assign cmt_entries[E*REN_FIELD_BITS+:REN_FIELD_BITS] = {
            entry_old_reg[E*TAG_BITS+:TAG_BITS],
            entry_tag_reg[E*TAG_BITS+:TAG_BITS],
            entry_areg_reg[E*AREG_BITS+:AREG_BITS],
            entry_dest_reg[E]
          };
          assign redo_entries[E*REDO_FIELD_BITS+:REDO_FIELD_BITS] = {
            entry_tag_reg[E*TAG_BITS+:TAG_BITS],
            entry_areg_reg[E*AREG_BITS+:AREG_BITS],
            entry_dest_reg[E]
          };
          assign walk_entries[E*WALK_FIELD_BITS+:WALK_FIELD_BITS] = {
            entry_tag_reg[E*TAG_BITS+:TAG_BITS], entry_release_reg[E]
          };
        end
      end
    end
  endgenerate

  // Read the committed entries into the commit stage
  wire [THREADS*WIDTH*REN_FIELD_BITS-1:0] cmt_source_field;
  wire [WIDTH*REN_FIELD_BITS-1:0] cmt_field = pick_lanes(cmt_select, cmt_source_field);

  pyr_ren_log_read #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS),
      .SOURCES(THREADS),
      .FIELD_BITS(REN_FIELD_BITS)
  ) u_cmt_read (
      .entries(cmt_entries),
      .start  (head_index),
      .lanes  (cmt_source_field)
  );

  reg [WIDTH-1:0] cmt_valid_next;
  reg [WIDTH*AREG_BITS-1:0] cmt_areg_next;
  reg [WIDTH*TAG_BITS-1:0] cmt_tag_next;
  reg [WIDTH*TAG_BITS-1:0] cmt_old_next;
  integer c;

  always @* begin
    for (c = 0; c < WIDTH; c = c + 1) begin
      cmt_valid_next[c] = cmt_lane[c] & cmt_field[c*REN_FIELD_BITS];
      cmt_areg_next[c*AREG_BITS+:AREG_BITS] = cmt_field[c*REN_FIELD_BITS+1+:AREG_BITS];
      cmt_tag_next[c*TAG_BITS+:TAG_BITS] = cmt_field[c*REN_FIELD_BITS+1+AREG_BITS+:TAG_BITS];
      cmt_old_next[c*TAG_BITS+:TAG_BITS] =
          cmt_field[c*REN_FIELD_BITS+1+AREG_BITS+TAG_BITS+:TAG_BITS];
    end
  end

  assign cmt_write_valid = cmt_valid_reg;
  assign cmt_write_thread = cmt_thread_reg;
  assign cmt_write_areg = cmt_areg_reg;
  assign cmt_write_tag = cmt_tag_reg;
  assign cmt_free_tag = cmt_old_reg;
  assign head = head_reg;

  // Grant the release lanes, urgent walks first, then by flush age
  generate
    if (THREADS > 1) begin : g_grant
      wire [THREADS-1:0] walk_urgent;

      // Find the walks fewer than W entries ahead of their tail
      for (t = 0; t < THREADS; t = t + 1) begin : g_urgent
        wire [LOG_BITS-1:0] tail_index = tail_reg[t*ROB_BITS+:LOG_BITS];
        wire [LOG_BITS-1:0] ahead = walk_index[t*LOG_BITS+:LOG_BITS] - tail_index;

        assign walk_urgent[t] = (ahead < WIDTH_INDEX);
      end

      pyr_ren_log_grant #(
          .THREADS(THREADS),
          .AREGS(AREGS),
          .PREGS(PREGS),
          .WIDTH(WIDTH),
          .ROB_BITS(ROB_BITS),
          .CKPTS(CKPTS),
          .WR_LANES(WR_LANES),
          .OP_BITS(OP_BITS)
      ) u_grant (
          .clk(clk),
          .rst(rst),
          .flush(flushed_thread),
          .request(walk_request),
          .urgent(walk_urgent),
          .grant_first(grant_first),
          .grant_second(grant_second)
      );
    end else begin : g_single
      assign grant_first  = walk_request;
      assign grant_second = 1'b0;
    end
  endgenerate

  // Read every walk, then pick the two granted walks and push the tags still
  // held. The pick is the last AND-OR because the grant arrives late.
  wire [THREADS*WIDTH*WALK_FIELD_BITS-1:0] walk_source_field;

  pyr_ren_log_read #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS),
      .SOURCES(THREADS),
      .FIELD_BITS(WALK_FIELD_BITS)
  ) u_walk_read (
      .entries(walk_entries),
      .start  (walk_index),
      .lanes  (walk_source_field)
  );

  // Keep the lanes of each walk that hold a tag to push
  wire [THREADS*WIDTH-1:0] walk_push;
  wire [THREADS*WIDTH*TAG_BITS-1:0] walk_tag;

  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_walk_lane
      for (k = 0; k < WIDTH; k = k + 1) begin : g_lane
        localparam L = t * WIDTH + k;

        assign walk_push[L] = walk_lane[L] & walk_source_field[L*WALK_FIELD_BITS];
        assign walk_tag[L*TAG_BITS+:TAG_BITS] = walk_source_field[L*WALK_FIELD_BITS+1+:TAG_BITS];
      end
    end
  endgenerate

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_walk
      wire [THREADS-1:0] granted = (g == 0) ? grant_first : grant_second;
      reg [WIDTH-1:0] push;
      reg [WIDTH*TAG_BITS-1:0] tag;
      integer i;

      always @* begin
        push = {WIDTH{1'b0}};
        tag  = {(WIDTH * TAG_BITS) {1'b0}};
        for (i = 0; i < THREADS; i = i + 1) begin
          push = push | ({WIDTH{granted[i]}} & walk_push[i*WIDTH+:WIDTH]);
          tag = tag | ({(WIDTH * TAG_BITS) {granted[i]}} & walk_tag[i*WIDTH*TAG_BITS+:WIDTH*TAG_BITS]);
        end
      end

      assign rec_push_valid[g*WIDTH+:WIDTH] = push;
      assign rec_push_tag[g*WIDTH*TAG_BITS+:WIDTH*TAG_BITS] = tag;
    end
  endgenerate

  // Raise the ready bit when no term holds it low
  assign ready_next = ~recover_next & log_room_next & walk_clear_next
      & {THREADS{free_room_next & out_room_next}};

  // Gate ready with reset because the register still shows its old value in
  // the first reset cycle.
  assign s_ren_ready = ready_reg & {THREADS{~rst}};

  assign perf_renamed = perf_renamed_reg;
  assign perf_stall_free = perf_stall_free_reg;
  assign perf_stall_log = perf_stall_log_reg;
  assign perf_stall_recover = perf_stall_recover_reg;
  assign perf_stall_down = perf_stall_down_reg;
  assign perf_walk = perf_walk_reg;

  always @(posedge clk) begin
    if (rst) begin
      entry_dest_reg <= {(THREADS * LOG_DEPTH) {1'b0}};
      entry_release_reg <= {(THREADS * LOG_DEPTH) {1'b0}};
      head_reg <= {(THREADS * ROB_BITS) {1'b0}};
      tail_reg <= {(THREADS * ROB_BITS) {1'b0}};
      ready_reg <= {THREADS{1'b0}};
      free_room_reg <= 1'b1;
      out_room_reg <= 1'b1;
      log_room_reg <= {THREADS{1'b1}};
      recover_clear_reg <= {THREADS{1'b1}};
      cmt_valid_reg <= {WIDTH{1'b0}};
      perf_renamed_reg <= {COUNT_BITS{1'b0}};
      perf_stall_free_reg <= {THREADS{1'b0}};
      perf_stall_log_reg <= {THREADS{1'b0}};
      perf_stall_recover_reg <= {THREADS{1'b0}};
      perf_stall_down_reg <= {THREADS{1'b0}};
      perf_walk_reg <= {THREADS{1'b0}};
    end else begin
      entry_dest_reg <= entry_dest_next;
      entry_release_reg <= entry_release_next;
      head_reg <= head_next;
      tail_reg <= tail_next;
      ready_reg <= ready_next;
      free_room_reg <= free_room_next;
      out_room_reg <= out_room_next;
      log_room_reg <= log_room_next;
      recover_clear_reg <= recover_clear_next;
      cmt_valid_reg <= cmt_valid_next;
      perf_renamed_reg <= |kept_thread ? ren_count : {COUNT_BITS{1'b0}};
      perf_stall_free_reg <= ~ready_reg & {THREADS{~free_room_reg}};
      perf_stall_log_reg <= ~ready_reg & ~log_room_reg;
      perf_stall_recover_reg <= ~ready_reg & ~recover_clear_reg;
      perf_stall_down_reg <= ~ready_reg & {THREADS{~out_room_reg}};
      perf_walk_reg <= walk_step;
    end
  end

  always @(posedge clk) begin
    entry_areg_reg <= entry_areg_next;
    entry_tag_reg <= entry_tag_next;
    entry_old_reg <= entry_old_next;
    cmt_thread_reg <= s_cmt_thread;
    cmt_areg_reg <= cmt_areg_next;
    cmt_tag_reg <= cmt_tag_next;
    cmt_old_reg <= cmt_old_next;
  end

  // Select the commit lanes of the thread picked by a one-hot vector
  function [WIDTH*REN_FIELD_BITS-1:0] pick_lanes;
    input [THREADS-1:0] select;
    input [THREADS*WIDTH*REN_FIELD_BITS-1:0] lanes;
    integer i;
    begin
      pick_lanes = {(WIDTH * REN_FIELD_BITS) {1'b0}};
      for (i = 0; i < THREADS; i = i + 1) begin
        pick_lanes = pick_lanes | ({(WIDTH * REN_FIELD_BITS) {select[i]}}
            & lanes[i*WIDTH*REN_FIELD_BITS+:WIDTH*REN_FIELD_BITS]);
      end
    end
  endfunction

  // Mark the banks of the lanes that start at a given entry
  function [LOG_BANKS-1:0] lanes_to_banks;
    input [SLOT_BITS-1:0] low;
    input [WIDTH-1:0] lane_valid;
    integer i;
    reg [SLOT_BITS-1:0] bank;
    begin
      lanes_to_banks = {LOG_BANKS{1'b0}};
      for (i = 0; i < WIDTH; i = i + 1) begin
        bank = low + i[SLOT_BITS-1:0];
        lanes_to_banks[bank] = lane_valid[i];
      end
    end
  endfunction

  // Find the row of a bank among the entries from a start
  function [ROW_BITS-1:0] bank_row;
    input [LOG_BITS-1:0] start;
    input [SLOT_BITS-1:0] bank;
    reg [SLOT_BITS-1:0] lane;
    reg wrap;
    begin
      lane = bank - start[SLOT_BITS-1:0];
      wrap = (lane > ~start[SLOT_BITS-1:0]);
      bank_row = start[LOG_BITS-1:SLOT_BITS] + {{(ROW_BITS - 1) {1'b0}}, wrap};
    end
  endfunction

endmodule

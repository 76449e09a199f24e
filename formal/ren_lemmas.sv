// Rename engine helper invariants

module pyr_ren_formal_lemmas #(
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

    // Ids kept by the harness
    input wire [THREADS*ROB_BITS-1:0] env_head,
    input wire [THREADS*ROB_BITS-1:0] env_tail,
    input wire [THREADS*ROB_BITS-1:0] env_shown,

    // Log pointers, entries and ready bits
    input wire [THREADS*ROB_BITS-1:0] log_head_reg,
    input wire [THREADS*ROB_BITS-1:0] log_tail_reg,
    input wire [THREADS*(1<<(ROB_BITS-1))-1:0] entry_dest_reg,
    input wire [THREADS*(1<<(ROB_BITS-1))-1:0] entry_release_reg,
    input wire [THREADS-1:0] ready_reg,

    // Release walk of each thread
    input wire [THREADS*ROB_BITS-1:0] walk_head,
    input wire [THREADS*ROB_BITS-1:0] walk_end,

    // Free list count
    input wire [$clog2(PREGS-THREADS*AREGS+1)-1:0] free_count_reg
);

  `include "pyr_ren_defs.vh"

  // Pointers agree with the harness
  ren_head_same :
  assert property (@(posedge clk) rst || env_head == log_head_reg);

  ren_tail_same :
  assert property (@(posedge clk) rst || env_tail == log_tail_reg);

  // A ready thread can take W tags
  ren_ready_room :
  assert property (@(posedge clk) rst || ready_reg == '0 || int'(free_count_reg) >= WIDTH);

  genvar t;
  genvar i;
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      wire [ROB_BITS-1:0] head = env_head[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] used = env_tail[t*ROB_BITS+:ROB_BITS] - head;
      wire [ROB_BITS-1:0] seen = env_shown[t*ROB_BITS+:ROB_BITS] - head;
      wire [ROB_BITS-1:0] walk_from = walk_head[t*ROB_BITS+:ROB_BITS] - head;
      wire [ROB_BITS-1:0] walk_to = walk_end[t*ROB_BITS+:ROB_BITS] - head;

      ren_in_flight :
      assert property (@(posedge clk) rst || (used <= IN_FLIGHT && seen <= used));

      // Entries in flight hold their tag exactly when they have a
      // destination, and a release bit elsewhere lies in the walk
      for (i = 0; i < LOG_DEPTH; i = i + 1) begin : g_entry
        localparam E = t * LOG_DEPTH + i;

        wire [ROB_BITS-1:0] offset = {1'b0, LOG_BITS'(i - int'(head[LOG_BITS-1:0]))};
        wire in_flight = offset < used;
        wire in_walk = walk_from != walk_to && offset >= walk_from && offset < walk_to;

        ren_entry_release :
        assert property (@(posedge clk)
            rst || (in_flight ? entry_release_reg[E] == entry_dest_reg[E]
            : !entry_release_reg[E] || in_walk));
      end
    end
  endgenerate

endmodule

// Helper invariants of the recovery proof

module pyr_ren_formal_recover_lemmas #(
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

    // Recovery followed by the property
    input wire [THREADS-1:0] active,
    input wire [THREADS*5-1:0] age,
    input wire [THREADS*ROB_BITS-1:0] flush_id,
    input wire [THREADS*ROB_BITS-1:0] redo,
    input wire free_room_q,
    input wire out_room_q,

    // Log pointers and registered ready terms
    input wire [THREADS*ROB_BITS-1:0] log_head_reg,
    input wire [THREADS*ROB_BITS-1:0] log_tail_reg,
    input wire [THREADS-1:0] ready_reg,
    input wire [THREADS-1:0] recover_clear_reg,
    input wire [THREADS-1:0] log_room_reg,
    input wire free_room_reg,
    input wire out_room_reg,

    // Restore point and sequencer of each thread
    input wire restore_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] restore_thread,
    input wire [THREADS-1:0] restore_wait,
    input wire [THREADS-1:0] redo_active,
    input wire [THREADS*ROB_BITS-1:0] redo_head,
    input wire [THREADS*ROB_BITS-1:0] redo_stop,
    input wire [THREADS*ROB_BITS-1:0] walk_head,
    input wire [THREADS*ROB_BITS-1:0] walk_end
);

  `include "pyr_ren_defs.vh"

  localparam [ROB_BITS-1:0] WIDTH_ID = WIDTH;
  localparam [31:0] ROOM_VALUE = IN_FLIGHT - WIDTH;

  // Skip the first cycle after reset, whose ready bits come from reset
  reg [1:0] settle = 2'b00;
  wire settled = settle[1];

  always @(posedge clk) settle <= rst ? 2'b00 : {settle[0], 1'b1};

  // Ready bits follow their registered terms
  ren_ready_terms :
  assert property (@(posedge clk)
      rst || !settled
      || ready_reg == (recover_clear_reg & log_room_reg & {THREADS{free_room_reg & out_room_reg}}));

  ren_room_terms :
  assert property (@(posedge clk)
      rst || !settled || (free_room_q == free_room_reg && out_room_q == out_room_reg));

  genvar t;
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      wire [4:0] thread_age = age[t*5+:5];
      wire [ROB_BITS-1:0] stop = flush_id[t*ROB_BITS+:ROB_BITS] + 1'b1;
      wire [ROB_BITS-1:0] tail = log_tail_reg[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] used = tail - log_head_reg[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] redo_left =
          redo_stop[t*ROB_BITS+:ROB_BITS] - redo_head[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] walk_ahead = walk_head[t*ROB_BITS+:ROB_BITS] - tail;
      wire walk_done = walk_head[t*ROB_BITS+:ROB_BITS] == walk_end[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS:0] redo_steps = redo[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS+4:0] redo_room = WIDTH * (redo_steps + 2 - thread_age);

      ren_log_room :
      assert property (@(posedge clk) rst || log_room_reg[t] == (used <= ROOM_VALUE));

      // A running walk lies between the tail and the furthest removed entry,
      // and a clear ready term keeps it a group ahead
      wire [ROB_BITS-1:0] head = log_head_reg[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] walk_from = walk_head[t*ROB_BITS+:ROB_BITS] - head;
      wire [ROB_BITS-1:0] walk_to = walk_end[t*ROB_BITS+:ROB_BITS] - head;

      ren_walk_range :
      assert property (@(posedge clk)
          rst || (used <= IN_FLIGHT
          && (walk_done || (walk_from >= used && walk_to >= walk_from && walk_to <= IN_FLIGHT))));

      ren_walk_clear :
      assert property (@(posedge clk)
          rst || !recover_clear_reg[t] || walk_done || walk_ahead >= WIDTH_ID);

      // The flushed thread takes no group, and its redo ends at the flush
      ren_recover_tail :
      assert property (@(posedge clk)
          rst || !active[t] || (tail == stop && redo_stop[t*ROB_BITS+:ROB_BITS] == stop));

      // Restore in the cycle after the flush
      ren_recover_restore :
      assert property (@(posedge clk)
          rst || !active[t] || thread_age != 1
          || (restore_wait[t] && !redo_active[t] && restore_valid && int'(restore_thread) == t
          && walk_head[t*ROB_BITS+:ROB_BITS] == stop));

      // Redo within its cycles, and the walk one group ahead once it has lanes
      ren_recover_redo :
      assert property (@(posedge clk)
          rst || !active[t] || thread_age < 2
          || (!restore_wait[t] && (!redo_active[t] || ({1'b0, redo_left} <= redo_room
          && thread_age <= redo_steps + 1))));

      ren_recover_walk :
      assert property (@(posedge clk)
          rst || !active[t] || thread_age < 3 || walk_done || walk_ahead >= WIDTH_ID);

      ren_recover_walk_start :
      assert property (@(posedge clk)
          rst || !active[t] || thread_age != 2 || walk_done
          || walk_head[t*ROB_BITS+:ROB_BITS] == stop);
    end
  endgenerate

endmodule

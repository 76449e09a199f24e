// Flush recovery checker

module pyr_ren_recover_chk #(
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

    // Rename and flush ports
    input wire [THREADS-1:0] s_ren_ready,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_ren_thread,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Group and its log writes
    input wire [WIDTH-1:0] slot_valid,
    input wire ren_keep,
    input wire [ROB_BITS-1:0] ren_rob,
    input wire [THREADS*(1<<(ROB_BITS-1))-1:0] entry_release_reg,

    // Flush and restore point
    input wire flush_take,
    input wire [THREADS*ROB_BITS-1:0] head,
    input wire restore_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] restore_thread,
    input wire restore_ckpt,
    input wire [ROB_BITS-1:0] restore_first,

    // Ready terms
    input wire free_room_next,
    input wire out_room_next,
    input wire [THREADS*ROB_BITS-1:0] log_head_reg,
    input wire [THREADS*ROB_BITS-1:0] log_tail_reg
);

  `include "pyr_ren_defs.vh"

  int cycle;
  int recovered[THREADS];
  int longest[THREADS];
  int held_cycles[THREADS];
  int groups_checked;

  // Room terms of the previous cycle
  logic free_room_q;
  logic out_room_q;

  always @(posedge clk) begin
    free_room_q <= free_room_next;
    out_room_q <= out_room_next;
    cycle <= cycle + 1;
  end

  for (genvar t = 0; t < THREADS; t++) begin : g_thread
    logic [ROB_BITS-1:0] log_head;
    logic [ROB_BITS-1:0] log_tail;
    logic log_room;
    logic held;

    assign log_head = log_head_reg[t*ROB_BITS+:ROB_BITS];
    assign log_tail = log_tail_reg[t*ROB_BITS+:ROB_BITS];
    assign log_room = int'(ROB_BITS'(log_tail - log_head)) + WIDTH <= IN_FLIGHT;
    assign held = !free_room_q || !out_room_q || !log_room;

    // Low in the cycle after the flush
    recover_start :
    assert property (@(posedge clk) disable iff (rst)
        flush_take && int'(s_flush_thread) == t |=> !s_ren_ready[t])
    else
      $error(
          "[recover] recover_start: cycle %0d, thread %0d ready in the cycle after its flush",
          cycle,
          t
      );

    // Redo walk length from the restore point, known in the cycle after the flush
    logic active;
    int age;
    int redo_reg;
    logic [ROB_BITS-1:0] flush_id;
    logic [ROB_BITS-1:0] restore_start;
    logic restored;
    int redo_entries;
    int redo;
    int bound;

    assign restored = restore_valid && int'(restore_thread) == t;
    assign restore_start = (restored && restore_ckpt) ? restore_first : head[t*ROB_BITS+:ROB_BITS];
    assign redo_entries = int'(ROB_BITS'(flush_id + 1'b1 - restore_start));
    assign redo = (age == 1) ? (redo_entries + WIDTH - 1) / WIDTH : redo_reg;
    assign bound = 2 + ((redo > 1) ? redo : 1);

    always @(posedge clk) begin
      if (rst) begin
        active <= 1'b0;
      end else begin
        if (active && age == 1) begin
          if (!restored) begin
            $error("[recover] recover_point: cycle %0d, thread %0d, no restore after its flush",
                   cycle, t);
          end
          if (redo_entries > IN_FLIGHT) begin
            $error(
                "[recover] recover_point: cycle %0d, thread %0d, restore id %0d past flush id %0d",
                cycle, t, restore_start, flush_id);
          end
          redo_reg <= redo;
        end

        // Low through the redo walk, then high by the bound unless a room
        // term holds it low
        if (active && age > 1 && age <= 1 + redo && s_ren_ready[t]) begin
          $error(
              "[recover] recover_early: cycle %0d, thread %0d, ready at F + %0d, redo %0d cycles",
              cycle, t, age, redo);
        end
        if (active && age >= bound && !s_ren_ready[t] && held) begin
          held_cycles[t] <= held_cycles[t] + 1;
        end
        if (active && age >= bound && !s_ren_ready[t] && !held) begin
          $error(
              "[recover] recover_late: cycle %0d, thread %0d, not ready at F + %0d, bound F + %0d",
              cycle, t, age, bound);
        end

        // Follow the latest flush until the ready bit rises
        if (flush_take && int'(s_flush_thread) == t) begin
          active <= 1'b1;
          age <= 1;
          flush_id <= s_flush_rob;
        end else if (active && age > 1 && s_ren_ready[t]) begin
          active <= 1'b0;
          recovered[t] <= recovered[t] + 1;
          if (age > longest[t]) longest[t] <= age;
        end else if (active) begin
          age <= age + 1;
        end
      end
    end
  end

  // New log entries go only over released ones
  always @(posedge clk) begin
    int index;
    if (!rst && ren_keep && int'(s_ren_thread) < THREADS) begin
      groups_checked <= groups_checked + 1;
      for (int i = 0; i < WIDTH; i++) begin
        index = int'(s_ren_thread) * LOG_DEPTH + int'(LOG_BITS'(ren_rob + ROB_BITS'(i)));
        if (slot_valid[i] && entry_release_reg[index]) begin
          $error(
              "[recover] log_overwrite: cycle %0d, thread %0d id %0d, log entry not yet released",
              cycle, s_ren_thread, ROB_BITS'(ren_rob + ROB_BITS'(i)));
        end
      end
    end
  end

  final begin
    int total;
    int slowest;
    int held;
    total = 0;
    slowest = 0;
    held = 0;
    for (int t = 0; t < THREADS; t++) begin
      total += recovered[t];
      held += held_cycles[t];
      if (longest[t] > slowest) slowest = longest[t];
    end
    $display("[recover] %0d recoveries, longest %0d cycles, %0d cycles held past the bound by room",
             total, slowest, held);
    $display("[recover] %0d renamed groups checked against unreleased log entries", groups_checked);
  end

endmodule

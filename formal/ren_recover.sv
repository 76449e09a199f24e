// Flush recovery properties

module pyr_ren_formal_recover #(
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
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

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

  // Ages past this stay there
  localparam AGE_BITS = 5;
  localparam [AGE_BITS-1:0] AGE_TOP = {AGE_BITS{1'b1}};

  // Room terms of the previous cycle
  reg free_room_q = 1'b1;
  reg out_room_q = 1'b1;

  always @(posedge clk) begin
    free_room_q <= free_room_next;
    out_room_q <= out_room_next;
  end

  genvar t;
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      wire [ROB_BITS-1:0] log_head = log_head_reg[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] log_tail = log_tail_reg[t*ROB_BITS+:ROB_BITS];
      wire log_room = int'(ROB_BITS'(log_tail - log_head)) + WIDTH <= IN_FLIGHT;
      wire held = !free_room_q || !out_room_q || !log_room;
      wire flushed = flush_take && int'(s_flush_thread) == t;

      reg active;
      reg flushed_q;
      reg [AGE_BITS-1:0] age;
      reg [ROB_BITS-1:0] flush_id;
      reg [ROB_BITS-1:0] redo_reg;

      // Redo walk length from the restore point seen in F + 1
      wire restored = restore_valid && int'(restore_thread) == t;
      wire [ROB_BITS-1:0] restore_start =
          (restored && restore_ckpt) ? restore_first : head[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] redo_entries = flush_id + 1'b1 - restore_start;
      wire [ROB_BITS-1:0] redo = (age == 1) ? (redo_entries + WIDTH - 1) / WIDTH : redo_reg;
      wire [ROB_BITS:0] bound = 2 + ((redo > 1) ? redo : 1);

      always @(posedge clk) begin
        if (rst) begin
          active <= 1'b0;
          flushed_q <= 1'b0;
          age <= '0;
          flush_id <= '0;
          redo_reg <= '0;
        end else begin
          flushed_q <= flushed;
          if (active && age == 1) redo_reg <= redo;

          // Follow the latest flush until the ready bit rises
          if (flushed) begin
            active <= 1'b1;
            age <= 1;
            flush_id <= s_flush_rob;
          end else if (active && age > 1 && s_ren_ready[t]) begin
            active <= 1'b0;
          end else if (active && age != AGE_TOP) begin
            age <= age + 1'b1;
          end
        end
      end

      recover_start :
      assert property (@(posedge clk) rst || !flushed_q || !s_ren_ready[t]);

      recover_late :
      assert property (@(posedge clk)
          rst || !active || age < bound || s_ren_ready[t] || held);
    end
  endgenerate

endmodule

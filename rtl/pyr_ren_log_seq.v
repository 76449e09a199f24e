// Recovery sequencer of one thread

module pyr_ren_log_seq #(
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

    // Log pointers of the thread
    input wire [ROB_BITS-1:0] head,
    input wire [ROB_BITS-1:0] tail,
    input wire [ROB_BITS-1:0] tail_grown,

    // Flush taken for the thread, and its restore point a cycle later
    input wire flush,
    input wire [ROB_BITS-1:0] flush_rob,
    input wire restore,
    input wire restore_ckpt,
    input wire [ROB_BITS-1:0] restore_first,

    // Redo walk
    output wire [ROB_BITS-2:0] redo_index,
    output wire [WIDTH-1:0] redo_lane,

    // Release walk
    output wire walk_request,
    input wire walk_grant,
    output wire [ROB_BITS-2:0] walk_index,
    output wire [WIDTH-1:0] walk_lane,

    // Ready terms after this cycle, and the walk events of this cycle
    output wire recover_next,
    output wire walk_clear_next,
    output wire walk_step
);

  `include "pyr_ren_defs.vh"

  localparam [ROB_BITS-1:0] ONE_ID = 1;
  localparam [ROB_BITS-1:0] WIDTH_ID = WIDTH[ROB_BITS-1:0];

  genvar k;

  reg restore_wait_reg;
  reg restore_wait_next;
  reg redo_active_reg;
  reg redo_active_next;
  reg [ROB_BITS-1:0] redo_head_reg;
  reg [ROB_BITS-1:0] redo_head_next;
  reg [ROB_BITS-1:0] redo_stop_reg;
  reg [ROB_BITS-1:0] redo_stop_next;
  reg [ROB_BITS-1:0] walk_head_reg;
  reg [ROB_BITS-1:0] walk_head_next;
  reg [ROB_BITS-1:0] walk_end_reg;
  reg [ROB_BITS-1:0] walk_end_next;

  // Measure what is left of each walk
  wire [ROB_BITS-1:0] redo_left = redo_stop_reg - redo_head_reg;
  wire redo_last = (redo_left <= WIDTH_ID);
  wire walk_running = (walk_head_reg != walk_end_reg);
  wire [ROB_BITS-1:0] walk_left = walk_end_reg - walk_head_reg;
  wire walk_last = (walk_left <= WIDTH_ID);

  generate
    for (k = 0; k < WIDTH; k = k + 1) begin : g_lane
      localparam [ROB_BITS-1:0] LANE_ID = k;

      assign redo_lane[k] = redo_active_reg & ~rst & (redo_left > LANE_ID);
      assign walk_lane[k] = (walk_left > LANE_ID);
    end
  endgenerate

  // Ask for release lanes from the second cycle after the flush
  assign walk_request = walk_running & ~restore_wait_reg & ~rst;

  // Stop the redo after the flushed micro-op
  wire [ROB_BITS-1:0] flush_stop = flush_rob + ONE_ID;
  wire [ROB_BITS-1:0] restore_head = restore_ckpt ? restore_first : head;

  // Step the redo, or restart it on a flush. A flush in the restore cycle
  // is newer than the restore, which is then ignored.
  always @* begin
    restore_wait_next = restore_wait_reg;
    redo_active_next = redo_active_reg;
    redo_head_next = redo_head_reg;
    redo_stop_next = redo_stop_reg;

    if (flush) begin
      restore_wait_next = 1'b1;
      redo_active_next = 1'b0;
      redo_stop_next = flush_stop;
    end else if (restore & restore_wait_reg) begin
      restore_wait_next = 1'b0;
      redo_head_next = restore_head;
      redo_active_next = (restore_head != redo_stop_reg);
    end else if (redo_active_reg) begin
      redo_head_next   = redo_last ? redo_stop_reg : redo_head_reg + WIDTH_ID;
      redo_active_next = ~redo_last;
    end
  end

  // Keep the furthest removed entry, measured from the head
  wire [ROB_BITS-1:0] end_reach = walk_end_reg - head;
  wire [ROB_BITS-1:0] tail_reach = tail - head;
  wire keep_end = walk_running & (end_reach > tail_reach);

  // Step the release walk, or restart it at the flush
  wire [ROB_BITS-1:0] walk_stepped = walk_last ? walk_end_reg : walk_head_reg + WIDTH_ID;
  wire [ROB_BITS-1:0] walk_moved = walk_grant ? walk_stepped : walk_head_reg;

  always @* begin
    walk_head_next = walk_moved;
    walk_end_next  = walk_end_reg;

    if (flush) begin
      walk_head_next = flush_stop;
      walk_end_next  = keep_end ? walk_end_reg : tail;
    end
  end

  // Report the ready terms after this cycle's steps. A flush holds the ready
  // bit low through recover_next, so the walk term leaves the flush out.
  wire [ROB_BITS-1:0] walk_ahead_next = walk_moved - tail_grown;

  assign recover_next = restore_wait_next | redo_active_next;
  assign walk_clear_next = (walk_moved == walk_end_reg) | (walk_ahead_next >= WIDTH_ID);
  assign walk_step = (redo_active_reg & ~rst) | walk_grant;

  assign redo_index = redo_head_reg[LOG_BITS-1:0];
  assign walk_index = walk_head_reg[LOG_BITS-1:0];

  always @(posedge clk) begin
    if (rst) begin
      restore_wait_reg <= 1'b0;
      redo_active_reg <= 1'b0;
      redo_head_reg <= {ROB_BITS{1'b0}};
      redo_stop_reg <= {ROB_BITS{1'b0}};
      walk_head_reg <= {ROB_BITS{1'b0}};
      walk_end_reg <= {ROB_BITS{1'b0}};
    end else begin
      restore_wait_reg <= restore_wait_next;
      redo_active_reg <= redo_active_next;
      redo_head_reg <= redo_head_next;
      redo_stop_reg <= redo_stop_next;
      walk_head_reg <= walk_head_next;
      walk_end_reg <= walk_end_next;
    end
  end

endmodule

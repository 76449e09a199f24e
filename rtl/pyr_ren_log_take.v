// Log pointers and take decisions

module pyr_ren_log_take #(
    parameter THREADS = 4,
    parameter AREGS = 32,
    parameter PREGS = 512,
    parameter WIDTH = 8,
    parameter ROB_BITS = 8,
    parameter CKPTS = 8,
    parameter WR_LANES = 17,
    parameter OP_BITS = 8
) (
    input wire rst,

    // Oldest id in flight, next id and ready bit of each thread
    input wire [THREADS*ROB_BITS-1:0] head,
    input wire [THREADS*ROB_BITS-1:0] tail,
    input wire [THREADS-1:0] ready,

    // Offered group, one-hot by thread
    input wire [THREADS-1:0] ren_select,
    input wire [WIDTH-1:0] slot_valid,
    output wire [THREADS-1:0] offered,
    output wire [$clog2(WIDTH+1)-1:0] ren_count,

    // Commit, one-hot by thread, clamped to the micro-ops in flight
    input  wire [  WIDTH-1:0] s_cmt_valid,
    input  wire [THREADS-1:0] cmt_select,
    output wire [  WIDTH-1:0] cmt_lane,

    // Flush bounds of each thread, and the flush taken
    input wire [ROB_BITS-1:0] s_flush_rob,
    output wire [THREADS*ROB_BITS-1:0] window_first,
    output wire [THREADS*ROB_BITS-1:0] window_last,
    output wire [THREADS-1:0] window_wrap,
    output wire [THREADS*WIDTH*ROB_BITS-1:0] lane_id,
    output wire [THREADS*WIDTH-1:0] lane_live,
    input wire [THREADS-1:0] flushed,

    // Pointers and log room after this cycle
    output wire [THREADS*ROB_BITS-1:0] head_next,
    output wire [THREADS*ROB_BITS-1:0] tail_next,
    output wire [THREADS*ROB_BITS-1:0] tail_grown,
    output wire [THREADS-1:0] log_room_next
);

  `include "pyr_ren_defs.vh"

  localparam [ROB_BITS-1:0] ONE_ID = 1;
  localparam [31:0] ROOM_VALUE = IN_FLIGHT - WIDTH;
  localparam [ROB_BITS-1:0] ROOM_LIMIT = ROOM_VALUE[ROB_BITS-1:0];

  genvar t;
  genvar k;

  // Count the micro-ops in flight of each thread
  wire [THREADS*ROB_BITS-1:0] in_flight;

  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_in_flight
      assign in_flight[t*ROB_BITS+:ROB_BITS] =
          tail[t*ROB_BITS+:ROB_BITS] - head[t*ROB_BITS+:ROB_BITS];
    end
  endgenerate

  // Clamp the commit to the micro-ops in flight
  reg [ROB_BITS-1:0] cmt_in_flight;
  integer i;

  always @* begin
    cmt_in_flight = {ROB_BITS{1'b0}};
    for (i = 0; i < THREADS; i = i + 1) begin
      cmt_in_flight = cmt_in_flight | ({ROB_BITS{cmt_select[i]}} & in_flight[i*ROB_BITS+:ROB_BITS]);
    end
  end

  generate
    for (k = 0; k < WIDTH; k = k + 1) begin : g_cmt_lane
      localparam [ROB_BITS-1:0] LANE_ID = k;

      assign cmt_lane[k] = (&s_cmt_valid[k:0]) & (cmt_in_flight > LANE_ID);
    end
  endgenerate

  wire [COUNT_BITS-1:0] cmt_count = count_ones(cmt_lane);

  // Bound the flush of each thread. The flush is taken when r + 1 lies
  // between the head after this cycle's commit and the tail, that is when r
  // lies between head - 1 and tail - 1 and is not one below the id of a
  // commit lane. Every bound comes from registers, so the late commit and
  // flush ports meet only the compares in pyr_ren_log_flush.
  wire [ROB_BITS-1:0] flush_stop = s_flush_rob + ONE_ID;
  wire [THREADS*ROB_BITS-1:0] flush_reach;

  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_flush_window
      wire [ROB_BITS-1:0] before_head = head[t*ROB_BITS+:ROB_BITS] - ONE_ID;
      wire [ROB_BITS-1:0] before_tail = tail[t*ROB_BITS+:ROB_BITS] - ONE_ID;

      assign window_first[t*ROB_BITS+:ROB_BITS] = before_head;
      assign window_last[t*ROB_BITS+:ROB_BITS] = before_tail;
      assign window_wrap[t] = (before_head > before_tail);

      // Mark the lanes that can commit
      for (k = 0; k < WIDTH; k = k + 1) begin : g_lane
        localparam [ROB_BITS-1:0] LANE_ID = k;
        localparam L = t * WIDTH + k;

        assign lane_id[L*ROB_BITS+:ROB_BITS] = before_head + LANE_ID;
        assign lane_live[L] = (in_flight[t*ROB_BITS+:ROB_BITS] > LANE_ID);
      end

      assign flush_reach[t*ROB_BITS+:ROB_BITS] = s_flush_rob - before_head;
    end
  endgenerate

  // Offer the group of a ready thread
  wire ren_offer = slot_valid[0] & |(ready & ren_select) & ~rst;

  assign offered   = {THREADS{ren_offer}} & ren_select;
  assign ren_count = count_ones(slot_valid);

  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      wire [ROB_BITS-1:0] head_id = head[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] tail_id = tail[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] in_flight_id = in_flight[t*ROB_BITS+:ROB_BITS];

      // Advance the head by the commit, and the tail by the group or to r + 1
      wire [ROB_BITS-1:0] cmt_step = {
        {(ROB_BITS - COUNT_BITS) {1'b0}}, cmt_select[t] ? cmt_count : {COUNT_BITS{1'b0}}
      };
      wire [ROB_BITS-1:0] ren_step = {
        {(ROB_BITS - COUNT_BITS) {1'b0}}, offered[t] ? ren_count : {COUNT_BITS{1'b0}}
      };
      wire [ROB_BITS-1:0] grown = tail_id + ren_step;

      assign head_next[t*ROB_BITS+:ROB_BITS]  = head_id + cmt_step;
      assign tail_next[t*ROB_BITS+:ROB_BITS]  = flushed[t] ? flush_stop : grown;
      assign tail_grown[t*ROB_BITS+:ROB_BITS] = grown;

      // Measure the log room from registered counts. The flush only selects
      // between the two results, to keep its late compare off the adders.
      wire [ROB_BITS-1:0] grown_used = in_flight_id + ren_step - cmt_step;
      wire [ROB_BITS-1:0] flushed_used = flush_reach[t*ROB_BITS+:ROB_BITS] - cmt_step;

      assign log_room_next[t] = flushed[t] ? (flushed_used <= ROOM_LIMIT)
          : (grown_used <= ROOM_LIMIT);
    end
  endgenerate

  // Count the slots of a prefix
  function [COUNT_BITS-1:0] count_ones;
    input [WIDTH-1:0] bits;
    integer n;
    begin
      count_ones = {COUNT_BITS{1'b0}};
      for (n = 0; n < WIDTH; n = n + 1) begin
        count_ones = count_ones + {{(COUNT_BITS - 1) {1'b0}}, bits[n]};
      end
    end
  endfunction

endmodule

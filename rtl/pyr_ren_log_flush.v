// Flush and group take decisions

(* keep_hierarchy *)
module pyr_ren_log_flush #(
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

    // Flush request
    input wire s_flush_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Ids that bound each thread's window, one below its head and its tail
    input wire [THREADS*ROB_BITS-1:0] window_first,
    input wire [THREADS*ROB_BITS-1:0] window_last,
    input wire [THREADS-1:0] window_wrap,

    // Commit request, and the lanes of each thread that can commit, each
    // with the id one below its own
    input wire [WIDTH-1:0] s_cmt_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_cmt_thread,
    input wire [THREADS*WIDTH*ROB_BITS-1:0] lane_id,
    input wire [THREADS*WIDTH-1:0] lane_live,

    // Offered group
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_ren_thread,
    input wire slot_first,
    input wire [THREADS-1:0] ready,

    output wire [THREADS-1:0] flushed,
    output wire flush_take,
    output wire ren_keep
);

  `include "pyr_ren_defs.vh"

  genvar t;
  genvar k;

  // Find the commit lanes of the request
  wire [WIDTH-1:0] cmt_prefix;

  generate
    for (k = 0; k < WIDTH; k = k + 1) begin : g_prefix
      assign cmt_prefix[k] = &s_cmt_valid[k:0];
    end
  endgenerate

  // Compare the flush id with every window and commit lane
  wire [THREADS-1:0] flush_window;
  wire [THREADS-1:0] flush_select;
  wire [THREADS-1:0] ren_select;

  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      localparam [THREAD_BITS-1:0] THREAD = t;

      wire [ROB_BITS-1:0] first = window_first[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] last = window_last[t*ROB_BITS+:ROB_BITS];
      wire above_first = (s_flush_rob >= first);
      wire below_last = (s_flush_rob <= last);

      // A window that wraps past the top id holds the ids from its first up
      // and the ids up to its last
      wire in_window = window_wrap[t] ? (above_first | below_last) : (above_first & below_last);
      wire [WIDTH-1:0] committed;

      for (k = 0; k < WIDTH; k = k + 1) begin : g_lane
        localparam L = t * WIDTH + k;

        assign committed[k] = cmt_prefix[k] & lane_live[L]
            & (s_flush_rob == lane_id[L*ROB_BITS+:ROB_BITS]);
      end

      assign flush_window[t] = in_window & ~((s_cmt_thread == THREAD) & |committed);
      assign flush_select[t] = (s_flush_thread == THREAD);
      assign ren_select[t]   = (s_ren_thread == THREAD);
    end
  endgenerate

  // Take the flush, then the group unless its thread is flushed
  assign flushed = {THREADS{s_flush_valid & ~rst}} & flush_select & flush_window;
  assign flush_take = |flushed;
  assign ren_keep = slot_first & ~rst & |(ren_select & ready & ~flushed);

endmodule

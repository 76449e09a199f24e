// Flush age compare

module pyr_flush #(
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
    parameter GUARD_WAIT = 64,
    parameter ITEMS = 1
) (
    input wire flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] flush_thread,
    input wire [ROB_BITS-1:0] flush_rob,
    input wire [ITEMS*pyr_index_bits(THREADS)-1:0] item_thread,
    input wire [ITEMS*ROB_BITS-1:0] item_rob,
    output wire [ITEMS-1:0] item_flush
);

  `include "pyr_defs.vh"

  localparam ROB_INDEX_BITS = ROB_BITS - 1;
  localparam ROB_WRAP = ROB_BITS - 1;

  // Order two ROB indices as {above, below}
  //
  // The compare is built as a tree of bit groups, because a relational
  // operator maps to a ripple carry chain, the longest part of every flush
  // path. The upper group of each pair decides unless it is equal.
  function [1:0] index_order;
    input [ROB_INDEX_BITS-1:0] left;
    input [ROB_INDEX_BITS-1:0] right;
    reg [ROB_INDEX_BITS-1:0] above;
    reg [ROB_INDEX_BITS-1:0] below;
    reg [ROB_INDEX_BITS-1:0] equal;
    integer span;
    integer k;
    begin
      above = left & ~right;
      below = ~left & right;
      equal = ~(left ^ right);
      for (span = 1; span < ROB_INDEX_BITS; span = span * 2) begin
        for (k = 0; k + span < ROB_INDEX_BITS; k = k + 2 * span) begin
          above[k] = above[k+span] | (equal[k+span] & above[k]);
          below[k] = below[k+span] | (equal[k+span] & below[k]);
          equal[k] = equal[k+span] & equal[k];
        end
      end
      index_order = {above[0], below[0]};
    end
  endfunction

  genvar i;
  generate
    for (i = 0; i < ITEMS; i = i + 1) begin : g_item
      wire [ROB_BITS-1:0] rob = item_rob[i*ROB_BITS+:ROB_BITS];
      wire same_thread = (item_thread[i*THREAD_BITS+:THREAD_BITS] == flush_thread);
      wire same_wrap = (rob[ROB_WRAP] == flush_rob[ROB_WRAP]);
      wire [1:0] order = index_order(rob[ROB_INDEX_BITS-1:0], flush_rob[ROB_INDEX_BITS-1:0]);
      wire younger = same_wrap ? order[1] : order[0];

      assign item_flush[i] = flush_valid & same_thread & younger;
    end
  endgenerate

endmodule

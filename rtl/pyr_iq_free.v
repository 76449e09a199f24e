// Free entry ranking of the issue queue

(* keep_hierarchy *)
module pyr_iq_free #(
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
    input wire [IQ_ENTRIES-1:0] free,
    output wire [ISSUE_WIDTH*IQ_ENTRIES-1:0] kth_free,
    output wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] kth_entry,
    output wire [ISSUE_WIDTH-1:0] kth_exists
);

  `include "pyr_defs.vh"

  localparam PREFIX_LEVELS = $clog2(IQ_ENTRIES);

  // Add two counts held as thermometer codes, saturating at W
  //
  // Bit x of a count is set when the count is at least x + 1.
  function [ISSUE_WIDTH-1:0] add_counts;
    input [ISSUE_WIDTH-1:0] left;
    input [ISSUE_WIDTH-1:0] right;
    integer total;
    integer part;
    reg left_reaches;
    reg right_reaches;
    begin
      for (total = 1; total <= ISSUE_WIDTH; total = total + 1) begin
        add_counts[total-1] = 1'b0;
        for (part = 0; part <= total; part = part + 1) begin
          left_reaches = (part == 0) ? 1'b1 : left[part-1];
          right_reaches = (part == total) ? 1'b1 : right[total-part-1];
          add_counts[total-1] = add_counts[total-1] | (left_reaches & right_reaches);
        end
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

  genvar e;
  genvar k;
  genvar t;

  // Count the free entries below each entry
  //
  // A prefix network counts the free entries below each entry, up to W, so
  // that the k-th free entry of every k is known before the slots arrive.
  // Level t adds the count of the entries 2^(t-1) further down.
  wire [IQ_ENTRIES*ISSUE_WIDTH-1:0] free_below;

  generate
    for (t = 0; t <= PREFIX_LEVELS; t = t + 1) begin : g_prefix
      localparam SPAN = (t > 0) ? (1 << (t - 1)) : 0;
      wire [IQ_ENTRIES*ISSUE_WIDTH-1:0] below;

      for (e = 0; e < IQ_ENTRIES; e = e + 1) begin : g_entry
        if (t == 0) begin : g_start
          assign below[e*ISSUE_WIDTH+:ISSUE_WIDTH] = {
            {(ISSUE_WIDTH - 1) {1'b0}}, (e > 0) && free[(e>0)?e-1 : 0]
          };
        end else if (e >= SPAN) begin : g_add
          assign below[e*ISSUE_WIDTH+:ISSUE_WIDTH] = add_counts(
              g_prefix[t-1].below[e*ISSUE_WIDTH+:ISSUE_WIDTH],
              g_prefix[t-1].below[(e-SPAN)*ISSUE_WIDTH+:ISSUE_WIDTH]
          );
        end else begin : g_keep
          assign below[e*ISSUE_WIDTH+:ISSUE_WIDTH] = g_prefix[t-1].below[e*ISSUE_WIDTH+:ISSUE_WIDTH];
        end
      end
    end
  endgenerate

  assign free_below = g_prefix[PREFIX_LEVELS].below;

  // Mark the k-th free entry of every k
  generate
    for (e = 0; e < IQ_ENTRIES; e = e + 1) begin : g_free_rank
      wire [ISSUE_WIDTH:0] reaches = {free_below[e*ISSUE_WIDTH+:ISSUE_WIDTH], 1'b1};

      for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_rank
        assign kth_free[k*IQ_ENTRIES+e] = free[e] & reaches[k] & ~reaches[k+1];
      end
    end

    for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_kth
      assign kth_entry[k*ENTRY_BITS+:ENTRY_BITS] = entry_index(kth_free[k*IQ_ENTRIES+:IQ_ENTRIES]);
    end
  endgenerate

  // Flag every k that has a k-th free entry
  generate
    for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_exists
      assign kth_exists[k] = |kth_free[k*IQ_ENTRIES+:IQ_ENTRIES];
    end
  endgenerate

endmodule

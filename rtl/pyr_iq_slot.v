// Dispatch slot placement

(* keep_hierarchy *)
module pyr_iq_slot #(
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
    input wire [ISSUE_WIDTH-1:0] slot_valid,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] slot_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] slot_rob,
    input wire flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] flush_thread,
    input wire [ROB_BITS-1:0] flush_rob,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] kth_entry,
    input wire [ISSUE_WIDTH-1:0] kth_exists,
    output wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] slot_rank,
    output wire [ISSUE_WIDTH-1:0] slot_flush,
    output wire [ISSUE_WIDTH-1:0] slot_write,
    output wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] slot_entry
);

  `include "pyr_defs.vh"

  // Count the set bits of a slot vector as a one-hot value, up to W - 1
  function [ISSUE_WIDTH-1:0] count_onehot;
    input [ISSUE_WIDTH-1:0] bits;
    reg [ISSUE_WIDTH-1:0] reaches;
    integer value;
    begin
      reaches = pyr_count_at_least(bits);
      count_onehot[0] = ~reaches[0];
      for (value = 1; value < ISSUE_WIDTH; value = value + 1) begin
        count_onehot[value] = reaches[value-1] & ~reaches[value];
      end
    end
  endfunction

  // Compare every slot with the flush
  pyr_flush #(
      .THREADS(THREADS),
      .PREGS(PREGS),
      .BANKS(BANKS),
      .READ_PORTS(READ_PORTS),
      .WRITE_PORTS(WRITE_PORTS),
      .ISSUE_WIDTH(ISSUE_WIDTH),
      .DATA_BITS(DATA_BITS),
      .IQ_ENTRIES(IQ_ENTRIES),
      .IQ_THREAD_CAP(IQ_THREAD_CAP),
      .LAT_ALU(LAT_ALU),
      .LAT_MUL(LAT_MUL),
      .LAT_LOAD(LAT_LOAD),
      .BYPASS_SKIP(BYPASS_SKIP),
      .READ_SHARE(READ_SHARE),
      .PORT_CLASSES(PORT_CLASSES),
      .ROB_BITS(ROB_BITS),
      .OP_BITS(OP_BITS),
      .GUARD_KILLS(GUARD_KILLS),
      .GUARD_WAIT(GUARD_WAIT),
      .ITEMS(ISSUE_WIDTH)
  ) u_flush (
      .flush_valid(flush_valid),
      .flush_thread(flush_thread),
      .flush_rob(flush_rob),
      .item_thread(slot_thread),
      .item_rob(slot_rob),
      .item_flush(slot_flush)
  );

  // Give the k-th valid slot the k-th free entry
  //
  // A flushed slot keeps its place in the count, so the entries of the
  // other slots do not wait for the flush compare.
  genvar s;
  generate
    for (s = 0; s < ISSUE_WIDTH; s = s + 1) begin : g_slot
      wire [ISSUE_WIDTH-1:0] lower = slot_valid & ((1 << s) - 1);
      wire [ISSUE_WIDTH-1:0] rank = count_onehot(lower);
      reg [ENTRY_BITS-1:0] entry;
      integer r;

      always @(*) begin
        entry = {ENTRY_BITS{1'b0}};
        for (r = 0; r < ISSUE_WIDTH; r = r + 1) begin
          entry = entry | ({ENTRY_BITS{rank[r]}} & kth_entry[r*ENTRY_BITS+:ENTRY_BITS]);
        end
      end

      assign slot_rank[s*ISSUE_WIDTH+:ISSUE_WIDTH] = rank;
      assign slot_entry[s*ENTRY_BITS+:ENTRY_BITS] = entry;
      assign slot_write[s] = slot_valid[s] & ~slot_flush[s] & |(rank & kth_exists);
    end
  endgenerate

endmodule

// Tag conservation properties

module pyr_ren_formal_tags #(
    parameter THREADS = 4,
    parameter AREGS = 32,
    parameter PREGS = 512,
    parameter WIDTH = 8,
    parameter ROB_BITS = 8,
    parameter CKPTS = 8,
    parameter WR_LANES = 17,
    parameter OP_BITS = 8,
    parameter FREE_POSITIONS = PREGS - THREADS * AREGS,
    parameter FREE_HEAD_WIDTH = (FREE_POSITIONS > 1) ? $clog2(FREE_POSITIONS) : 1,
    parameter FREE_COUNT_WIDTH = $clog2(FREE_POSITIONS + 1)
) (
    input wire clk,
    input wire rst,

    // Free list
    input wire [FREE_POSITIONS*$clog2(PREGS)-1:0] free_slot_tag_reg,
    input wire [FREE_HEAD_WIDTH-1:0] free_head_reg,
    input wire [FREE_COUNT_WIDTH-1:0] free_count_reg,

    // Pops of the renamed group
    input wire ren_keep,
    input wire [WIDTH-1:0] dest_use,
    input wire [WIDTH*$clog2(PREGS)-1:0] new_tag,

    // Committed map
    input wire [THREADS*AREGS*$clog2(PREGS)-1:0] cmap_reg,

    // Log
    input wire [THREADS*(1<<(ROB_BITS-1))-1:0] entry_release_reg,
    input wire [THREADS*(1<<(ROB_BITS-1))*$clog2(PREGS)-1:0] entry_tag_reg,

    // Commit stage
    input wire [WIDTH-1:0] cmt_write_valid,
    input wire [WIDTH*$clog2(PREGS)-1:0] cmt_write_tag,
    input wire [WIDTH*$clog2(PREGS)-1:0] cmt_free_tag,

    // Release walk pushes
    input wire [2*WIDTH-1:0] rec_push_valid,
    input wire [2*WIDTH*$clog2(PREGS)-1:0] rec_push_tag,

    // Tag followed by the proof, free in every cycle
    input wire [$clog2(PREGS)-1:0] watch_tag
);

  `include "pyr_ren_defs.vh"

  localparam LOG_ENTRIES = THREADS * LOG_DEPTH;
  localparam MAP_ENTRIES = THREADS * AREGS;
  localparam PLACE_BITS = $clog2(FREE_POSITIONS + MAP_ENTRIES + LOG_ENTRIES + WIDTH + 1);
  localparam PUSH_LANES = CMT_LANES + REC_LANES;

  wire [PUSH_LANES-1:0] push_valid = {rec_push_valid, cmt_write_valid};
  wire [PUSH_LANES*TAG_BITS-1:0] push_tag = {rec_push_tag, cmt_free_tag};

  // Mark the free list positions from the head
  logic [FREE_POSITIONS-1:0] held;

  always_comb begin
    for (int p = 0; p < FREE_POSITIONS; p++) begin
      if (p >= int'(free_head_reg)) held[p] = p - int'(free_head_reg) < int'(free_count_reg);
      else held[p] = p + FREE_POSITIONS - int'(free_head_reg) < int'(free_count_reg);
    end
  end

  // Follow one tag, chosen freely and then held, so that a proof for it
  // holds for every tag. A count over every tag at once is a pigeonhole
  // problem that the solvers take far longer to refute.
  reg [TAG_BITS-1:0] watch_q;
  reg watch_set = 1'b0;

  always @(posedge clk) begin
    watch_q <= watch_tag;
    watch_set <= 1'b1;
  end

  tag_watch_held :
  assume property (@(posedge clk) !watch_set || watch_tag == watch_q);

  // Count the places that hold the tag
  logic [PLACE_BITS-1:0] places;

  always_comb begin
    places = '0;
    for (int p = 0; p < FREE_POSITIONS; p++) begin
      if (held[p] && free_slot_tag_reg[p*TAG_BITS+:TAG_BITS] == watch_tag) places = places + 1'b1;
    end
    for (int m = 0; m < MAP_ENTRIES; m++) begin
      if (cmap_reg[m*TAG_BITS+:TAG_BITS] == watch_tag) places = places + 1'b1;
    end
    for (int e = 0; e < LOG_ENTRIES; e++) begin
      if (entry_release_reg[e] && entry_tag_reg[e*TAG_BITS+:TAG_BITS] == watch_tag) begin
        places = places + 1'b1;
      end
    end
    for (int k = 0; k < WIDTH; k++) begin
      if (cmt_write_valid[k] && cmt_write_tag[k*TAG_BITS+:TAG_BITS] == watch_tag) begin
        places = places + 1'b1;
      end
    end
  end

  tag_conserved :
  assert property (@(posedge clk)
      rst || (int'(free_count_reg) <= FREE_POSITIONS && places == 1));

  // Check each tag the group takes against the live places
  genvar k;
  genvar l;
  generate
    for (k = 0; k < WIDTH; k = k + 1) begin : g_slot
      wire [TAG_BITS-1:0] tag = new_tag[k*TAG_BITS+:TAG_BITS];
      logic live;

      always_comb begin
        live = 1'b0;
        for (int m = 0; m < MAP_ENTRIES; m++) live |= cmap_reg[m*TAG_BITS+:TAG_BITS] == tag;
        for (int e = 0; e < LOG_ENTRIES; e++) begin
          live |= entry_release_reg[e] && entry_tag_reg[e*TAG_BITS+:TAG_BITS] == tag;
        end
        for (int j = 0; j < WIDTH; j++) begin
          live |= cmt_write_valid[j] && cmt_write_tag[j*TAG_BITS+:TAG_BITS] == tag;
        end
      end

      tag_taken :
      assert property (@(posedge clk) rst || !(ren_keep && dest_use[k]) || !live);
    end

    // Check each pushed tag against the free list and the other pushes
    for (l = 0; l < PUSH_LANES; l = l + 1) begin : g_push
      wire [TAG_BITS-1:0] tag = push_tag[l*TAG_BITS+:TAG_BITS];
      logic in_free;
      logic again;

      always_comb begin
        in_free = 1'b0;
        for (int p = 0; p < FREE_POSITIONS; p++) begin
          in_free |= held[p] && free_slot_tag_reg[p*TAG_BITS+:TAG_BITS] == tag;
        end
        again = 1'b0;
        for (int j = 0; j < l; j++) begin
          again |= push_valid[j] && push_tag[j*TAG_BITS+:TAG_BITS] == tag;
        end
      end

      tag_push_free :
      assert property (@(posedge clk) rst || !push_valid[l] || !in_free);

      tag_push_twice :
      assert property (@(posedge clk) rst || !push_valid[l] || !again);
    end
  endgenerate

endmodule

// Tag conservation checker

module pyr_ren_tag_chk #(
    parameter THREADS = 4,
    parameter AREGS = 32,
    parameter PREGS = 512,
    parameter WIDTH = 8,
    parameter ROB_BITS = 8,
    parameter CKPTS = 8,
    parameter WR_LANES = 17,
    parameter OP_BITS = 8,

    // One free list position for every tag outside the reset map. Verilator
    // sizes $bits of a hierarchical name at the default parameters, so the
    // bind cannot take these from the unit, and a different layout shows as
    // a width warning on the bind.
    parameter FREE_POSITIONS   = PREGS - THREADS * AREGS,
    parameter FREE_HEAD_WIDTH  = (FREE_POSITIONS > 1) ? $clog2(FREE_POSITIONS) : 1,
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
    input wire [2*WIDTH*$clog2(PREGS)-1:0] rec_push_tag
);

  `include "pyr_ren_defs.vh"

  localparam LOG_ENTRIES = THREADS * LOG_DEPTH;
  localparam MAP_ENTRIES = THREADS * AREGS;
  localparam SHOWN_TAGS = 4;

  // Places of each tag in this cycle
  int in_free[PREGS];
  int in_cmap[PREGS];
  int in_log[PREGS];
  int in_stage[PREGS];
  int pushed[PREGS];

  int cycle;
  int cycles_checked;
  int pops_seen;
  int pushes_seen;

  function automatic logic [TAG_BITS-1:0] lane_tag(input logic [WIDTH*TAG_BITS-1:0] tags,
                                                   input int lane);
    return tags[lane*TAG_BITS+:TAG_BITS];
  endfunction

  function automatic string places(input int tag);
    return $sformatf(
        "tag %0d: free list %0d, committed map %0d, log %0d, commit stage %0d",
        tag,
        in_free[tag],
        in_cmap[tag],
        in_log[tag],
        in_stage[tag]
    );
  endfunction

  // Count every place that holds each tag
  task automatic locate();
    int position;
    for (int tag = 0; tag < PREGS; tag++) begin
      in_free[tag]  = 0;
      in_cmap[tag]  = 0;
      in_log[tag]   = 0;
      in_stage[tag] = 0;
      pushed[tag]   = 0;
    end

    for (int j = 0; j < int'(free_count_reg) && j < FREE_POSITIONS; j++) begin
      position = (int'(free_head_reg) + j) % FREE_POSITIONS;
      in_free[free_slot_tag_reg[position*TAG_BITS+:TAG_BITS]]++;
    end

    for (int m = 0; m < MAP_ENTRIES; m++) begin
      in_cmap[cmap_reg[m*TAG_BITS+:TAG_BITS]]++;
    end

    for (int e = 0; e < LOG_ENTRIES; e++) begin
      if (entry_release_reg[e]) in_log[entry_tag_reg[e*TAG_BITS+:TAG_BITS]]++;
    end

    for (int i = 0; i < WIDTH; i++) begin
      if (cmt_write_valid[i]) in_stage[lane_tag(cmt_write_tag, i)]++;
    end
  endtask

  // Each tag in exactly one place
  task automatic check_places();
    int wrong;
    if (int'(free_count_reg) > FREE_POSITIONS) begin
      $error("[tag] tag_conserved: cycle %0d, free list count %0d above its %0d positions", cycle,
             free_count_reg, FREE_POSITIONS);
    end
    wrong = 0;
    for (int tag = 0; tag < PREGS; tag++) begin
      if (in_free[tag] + in_cmap[tag] + in_log[tag] + in_stage[tag] != 1) begin
        if (wrong < SHOWN_TAGS) $display("[tag] cycle %0d, %s", cycle, places(tag));
        wrong++;
      end
    end
    if (wrong > 0) begin
      $error("[tag] tag_conserved: cycle %0d, %0d tags not in exactly one place", cycle, wrong);
    end
  endtask

  // Tags popped by the group come from the free list alone
  task automatic check_taken();
    int tag;
    if (!ren_keep) return;
    for (int i = 0; i < WIDTH; i++) begin
      if (!dest_use[i]) continue;
      tag = int'(lane_tag(new_tag, i));
      pops_seen++;
      if (in_cmap[tag] + in_log[tag] + in_stage[tag] != 0) begin
        $error("[tag] tag_taken: cycle %0d, slot %0d takes %s", cycle, i, places(tag));
      end
    end
  endtask

  // Tags pushed into the free list are not in it, and pushed once
  task automatic push(input int tag, input string source);
    if (in_free[tag] != 0) begin
      $error("[tag] tag_push_free: cycle %0d, %s pushes tag %0d, already in the free list", cycle,
             source, tag);
    end
    if (pushed[tag] != 0) begin
      $error("[tag] tag_push_twice: cycle %0d, %s pushes tag %0d a second time in the cycle",
             cycle, source, tag);
    end
    pushed[tag]++;
    pushes_seen++;
  endtask

  task automatic check_pushed();
    for (int i = 0; i < CMT_LANES; i++) begin
      if (cmt_write_valid[i])
        push(int'(lane_tag(cmt_free_tag, i)), $sformatf("commit lane %0d", i));
    end
    for (int j = 0; j < REC_LANES; j++) begin
      if (rec_push_valid[j]) begin
        push(int'(rec_push_tag[j*TAG_BITS+:TAG_BITS]), $sformatf("release lane %0d", j));
      end
    end
  endtask

  // Check every cycle out of reset
  always @(posedge clk) begin
    if (!rst) begin
      locate();
      check_places();
      check_taken();
      check_pushed();
      cycles_checked++;
    end
    cycle = cycle + 1;
  end

  final begin
    $display("[tag] %0d tags conserved in %0d cycles, %0d pops and %0d pushes checked", PREGS,
             cycles_checked, pops_seen, pushes_seen);
  end

endmodule

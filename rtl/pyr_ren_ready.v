// Tag ready table

module pyr_ren_ready #(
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

    // Written tags
    input wire [WR_LANES-1:0] s_wr_valid,
    input wire [WR_LANES*$clog2(PREGS)-1:0] s_wr_tag,

    // Clear at pop
    input wire ren_keep,
    input wire [WIDTH-1:0] dest_use,
    input wire [WIDTH*$clog2(PREGS)-1:0] new_tag,

    // Source-ready stage lookup
    input wire [WIDTH*$clog2(PREGS)-1:0] stage_src0_tag,
    input wire [WIDTH*$clog2(PREGS)-1:0] stage_src1_tag,
    output wire [WIDTH-1:0] stage_src0_table,
    output wire [WIDTH-1:0] stage_src1_table
);

  `include "pyr_ren_defs.vh"

  localparam [PREGS-1:0] FIRST_TAG = 1;

  genvar slot;

  // Decode the written lanes
  // The lanes arrive late from the ROB, so each tag is decoded on its own and
  // its valid is applied last. They need no reset gate, because the table, the
  // stage and the queue all reset.
  reg [PREGS-1:0] written;
  integer write_lane;

  always @(*) begin
    written = {PREGS{1'b0}};
    for (write_lane = 0; write_lane < WR_LANES; write_lane = write_lane + 1) begin
      written = written | ({PREGS{s_wr_valid[write_lane]}}
          & (FIRST_TAG << s_wr_tag[write_lane*TAG_BITS+:TAG_BITS]));
    end
  end

  // Decode the tags taken from the free list
  reg [PREGS-1:0] taken;
  integer take_slot;

  always @(*) begin
    taken = {PREGS{1'b0}};
    for (take_slot = 0; take_slot < WIDTH; take_slot = take_slot + 1) begin
      if (ren_keep && dest_use[take_slot]) begin
        taken[new_tag[take_slot*TAG_BITS+:TAG_BITS]] = 1'b1;
      end
    end
  end

  // Let a take win over a write of the same tag, so the consumers of the new
  // producer wait for its own write.
  reg  [PREGS-1:0] ready_reg;
  wire [PREGS-1:0] ready_next = (ready_reg | written) & ~taken;

  always @(posedge clk) begin
    if (rst) begin
      ready_reg <= {PREGS{1'b0}};
    end else begin
      ready_reg <= ready_next;
    end
  end

  // Read the table at the stage sources
  // This cycle's lanes are compared and merged in pyr_ren_out, next to the
  // register that takes the result, so the late lane valids pass no table
  // read.
  generate
    for (slot = 0; slot < WIDTH; slot = slot + 1) begin : g_stage
      assign stage_src0_table[slot] = ready_reg[stage_src0_tag[slot*TAG_BITS+:TAG_BITS]];
      assign stage_src1_table[slot] = ready_reg[stage_src1_tag[slot*TAG_BITS+:TAG_BITS]];
    end
  endgenerate

endmodule

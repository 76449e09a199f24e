// Dependences inside a rename group

module pyr_ren_dep #(
    parameter THREADS = 4,
    parameter AREGS = 32,
    parameter PREGS = 512,
    parameter WIDTH = 8,
    parameter ROB_BITS = 8,
    parameter CKPTS = 8,
    parameter WR_LANES = 17,
    parameter OP_BITS = 8
) (
    // Group
    input wire [WIDTH-1:0] s_ren_valid,
    input wire [WIDTH-1:0] s_ren_ckpt,
    input wire [WIDTH-1:0] s_ren_src0_valid,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src0_areg,
    input wire [WIDTH-1:0] s_ren_src1_valid,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src1_areg,
    input wire [WIDTH-1:0] s_ren_dest_valid,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_dest_areg,

    // Slots and operands in use
    output wire [WIDTH-1:0] slot_valid,
    output wire [WIDTH-1:0] src0_use,
    output wire [WIDTH-1:0] src1_use,
    output wire [WIDTH-1:0] dest_use,
    output wire ckpt_req,

    // Dependences, one-hot over the slots
    output wire [WIDTH*WIDTH-1:0] src0_prod,
    output wire [WIDTH*WIDTH-1:0] src1_prod,
    output wire [WIDTH*WIDTH-1:0] dest_prev,
    output wire [WIDTH-1:0] dest_last,
    output wire [WIDTH*WIDTH-1:0] dest_rank
);

  `include "pyr_ren_defs.vh"

  localparam PAIRS = WIDTH * (WIDTH - 1) / 2;

  // Check register numbers against AREGS
  wire [WIDTH-1:0] src0_in_range;
  wire [WIDTH-1:0] src1_in_range;
  wire [WIDTH-1:0] dest_in_range;

  genvar i;
  genvar j;
  generate
    for (i = 0; i < WIDTH; i = i + 1) begin : g_range
      // Skip the compare when every register number is legal, to avoid a
      // constant comparison.
      if (AREGS == (1 << AREG_BITS)) begin : g_full
        assign src0_in_range[i] = 1'b1;
        assign src1_in_range[i] = 1'b1;
        assign dest_in_range[i] = 1'b1;
      end else begin : g_partial
        localparam [AREG_BITS-1:0] LIMIT = AREGS[AREG_BITS-1:0];

        assign src0_in_range[i] = s_ren_src0_areg[i*AREG_BITS+:AREG_BITS] < LIMIT;
        assign src1_in_range[i] = s_ren_src1_areg[i*AREG_BITS+:AREG_BITS] < LIMIT;
        assign dest_in_range[i] = s_ren_dest_areg[i*AREG_BITS+:AREG_BITS] < LIMIT;
      end
    end
  endgenerate

  // Take the slots up to the first gap
  // Each slot ANDs the valid bits at and below it on its own, so the late
  // group valid passes a tree of log2(W) levels rather than a ripple.
  generate
    for (i = 0; i < WIDTH; i = i + 1) begin : g_prefix
      assign slot_valid[i] = &s_ren_valid[i:0];
    end
  endgenerate

  // Qualify the operands by slot and range
  assign src0_use = slot_valid & s_ren_src0_valid & src0_in_range;
  assign src1_use = slot_valid & s_ren_src1_valid & src1_in_range;
  assign dest_use = slot_valid & s_ren_dest_valid & dest_in_range;
  assign ckpt_req = |(slot_valid & s_ren_ckpt);

  // Qualify the destinations by range alone
  // A slot in use has every slot below it in use, so the searches below a
  // slot and the rank leave out the slot prefix. This keeps the late group
  // valid off the register compares.
  wire [WIDTH-1:0] dest_named = s_ren_dest_valid & dest_in_range;

  // Search the register numbers and rank the destinations
  // Both are modules that synthesis keeps (keep_hierarchy), so each is mapped
  // apart from the slot prefix and from the other. Synthesis sees the period
  // and not the unit budgets, so it would otherwise slow the prefix, due at
  // 0.40 of the period, to the depth of the searches, due at 0.45, and the
  // searches to the depth of the ranks, due at 0.50.
  wire [PAIRS-1:0] src0_near;
  wire [PAIRS-1:0] src1_near;
  wire [PAIRS-1:0] dest_near;
  wire [WIDTH-1:0] dest_alone;

  pyr_ren_dep_search #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_search (
      .s_ren_valid(s_ren_valid),
      .s_ren_src0_areg(s_ren_src0_areg),
      .s_ren_src1_areg(s_ren_src1_areg),
      .s_ren_dest_areg(s_ren_dest_areg),
      .dest_named(dest_named),
      .src0_near(src0_near),
      .src1_near(src1_near),
      .dest_near(dest_near),
      .dest_alone(dest_alone)
  );

  pyr_ren_dep_rank #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_rank (
      .dest_named(dest_named),
      .dest_use(dest_use),
      .dest_rank(dest_rank)
  );

  // Gate the searches by the slot's own use
  generate
    for (i = 0; i < WIDTH; i = i + 1) begin : g_slot_dep
      for (j = i; j < WIDTH; j = j + 1) begin : g_not_below
        assign src0_prod[i*WIDTH+j] = 1'b0;
        assign src1_prod[i*WIDTH+j] = 1'b0;
        assign dest_prev[i*WIDTH+j] = 1'b0;
      end

      for (j = 0; j < i; j = j + 1) begin : g_below
        localparam PAIR = i * (i - 1) / 2 + j;

        assign src0_prod[i*WIDTH+j] = src0_use[i] & src0_near[PAIR];
        assign src1_prod[i*WIDTH+j] = src1_use[i] & src1_near[PAIR];
        assign dest_prev[i*WIDTH+j] = dest_use[i] & dest_near[PAIR];
      end

      assign dest_last[i] = dest_use[i] & dest_alone[i];
    end
  endgenerate

endmodule

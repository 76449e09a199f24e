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
    // Slot 0 has no producer in the group, so its source registers feed only
    // the range check, which is left out when AREGS is a power of two.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src0_areg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [WIDTH-1:0] s_ren_src1_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src1_areg,
    /* verilator lint_on UNUSEDSIGNAL */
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

  // Check register numbers against AREGS
  wire [WIDTH-1:0] src0_in_range;
  wire [WIDTH-1:0] src1_in_range;
  wire [WIDTH-1:0] dest_in_range;

  genvar i;
  genvar j;
  genvar k;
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

  // Compare each source and destination with the destinations of other slots,
  // and keep the nearest one below
  generate
    for (i = 0; i < WIDTH; i = i + 1) begin : g_slot_dep
      wire [AREG_BITS-1:0] dest_areg = s_ren_dest_areg[i*AREG_BITS+:AREG_BITS];

      for (j = i; j < WIDTH; j = j + 1) begin : g_not_below
        assign src0_prod[i*WIDTH+j] = 1'b0;
        assign src1_prod[i*WIDTH+j] = 1'b0;
        assign dest_prev[i*WIDTH+j] = 1'b0;
      end

      if (i > 0) begin : g_below
        wire [AREG_BITS-1:0] src0_areg = s_ren_src0_areg[i*AREG_BITS+:AREG_BITS];
        wire [AREG_BITS-1:0] src1_areg = s_ren_src1_areg[i*AREG_BITS+:AREG_BITS];
        wire [i-1:0] src0_hit;
        wire [i-1:0] src1_hit;
        wire [i-1:0] dest_hit;

        for (j = 0; j < i; j = j + 1) begin : g_writer
          wire [AREG_BITS-1:0] writer = s_ren_dest_areg[j*AREG_BITS+:AREG_BITS];

          assign src0_hit[j] = dest_named[j] & (writer == src0_areg);
          assign src1_hit[j] = dest_named[j] & (writer == src1_areg);
          assign dest_hit[j] = dest_named[j] & (writer == dest_areg);

          if (j == i - 1) begin : g_adjacent
            assign src0_prod[i*WIDTH+j] = src0_use[i] & src0_hit[j];
            assign src1_prod[i*WIDTH+j] = src1_use[i] & src1_hit[j];
            assign dest_prev[i*WIDTH+j] = dest_use[i] & dest_hit[j];
          end else begin : g_masked
            assign src0_prod[i*WIDTH+j] = src0_use[i] & src0_hit[j] & ~|src0_hit[i-1:j+1];
            assign src1_prod[i*WIDTH+j] = src1_use[i] & src1_hit[j] & ~|src1_hit[i-1:j+1];
            assign dest_prev[i*WIDTH+j] = dest_use[i] & dest_hit[j] & ~|dest_hit[i-1:j+1];
          end
        end
      end

      // Take a higher slot as in use from the valid bits above slot i alone.
      // The result is gated by slot i's own use, and the short run keeps the
      // lower slot bits off the compares.
      if (i < WIDTH - 1) begin : g_above
        wire [WIDTH-1:i+1] later_hit;

        for (j = i + 1; j < WIDTH; j = j + 1) begin : g_writer
          assign later_hit[j] = (&s_ren_valid[j:i+1]) & dest_named[j]
              & (s_ren_dest_areg[j*AREG_BITS+:AREG_BITS] == dest_areg);
        end

        assign dest_last[i] = dest_use[i] & ~|later_hit;
      end else begin : g_top
        assign dest_last[i] = dest_use[i];
      end
    end
  endgenerate

  // Rank each destination among those below it
  generate
    for (i = 0; i < WIDTH; i = i + 1) begin : g_rank
      wire [COUNT_BITS-1:0] lower = count_below(dest_named, i);

      for (k = 0; k < WIDTH; k = k + 1) begin : g_place
        localparam [COUNT_BITS-1:0] PLACE = k;

        assign dest_rank[i*WIDTH+k] = dest_use[i] & (lower == PLACE);
      end
    end
  endgenerate

  // Count the set bits below a slot
  function [COUNT_BITS-1:0] count_below;
    input [WIDTH-1:0] bits;
    input integer limit;
    integer f;
    begin
      count_below = {COUNT_BITS{1'b0}};
      for (f = 0; f < limit; f = f + 1) begin
        count_below = count_below + {{(COUNT_BITS - 1) {1'b0}}, bits[f]};
      end
    end
  endfunction

endmodule

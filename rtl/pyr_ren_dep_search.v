// Register searches of a rename group

(* keep_hierarchy *)
module pyr_ren_dep_search #(
    parameter THREADS = 4,
    parameter AREGS = 32,
    parameter PREGS = 512,
    parameter WIDTH = 8,
    parameter ROB_BITS = 8,
    parameter CKPTS = 8,
    parameter WR_LANES = 17,
    parameter OP_BITS = 8
) (
    // Slot 0 has no producer in the group and the runs of valid bits start
    // above it, so its source registers and valid bit are not read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [WIDTH-1:0] s_ren_valid,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src0_areg,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src1_areg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_dest_areg,
    input wire [WIDTH-1:0] dest_named,

    // Nearest writer below each slot, one bit for each pair of slots
    output wire [WIDTH*(WIDTH-1)/2-1:0] src0_near,
    output wire [WIDTH*(WIDTH-1)/2-1:0] src1_near,
    output wire [WIDTH*(WIDTH-1)/2-1:0] dest_near,

    // No higher slot in use writes the same register
    output wire [WIDTH-1:0] dest_alone
);

  `include "pyr_ren_defs.vh"

  genvar i;
  genvar j;

  // Compare each source and destination with the destinations of other slots,
  // and keep the nearest one below
  generate
    for (i = 0; i < WIDTH; i = i + 1) begin : g_slot_dep
      wire [AREG_BITS-1:0] dest_areg = s_ren_dest_areg[i*AREG_BITS+:AREG_BITS];

      if (i > 0) begin : g_below
        wire [AREG_BITS-1:0] src0_areg = s_ren_src0_areg[i*AREG_BITS+:AREG_BITS];
        wire [AREG_BITS-1:0] src1_areg = s_ren_src1_areg[i*AREG_BITS+:AREG_BITS];
        wire [i-1:0] src0_hit;
        wire [i-1:0] src1_hit;
        wire [i-1:0] dest_hit;

        for (j = 0; j < i; j = j + 1) begin : g_writer
          localparam PAIR = i * (i - 1) / 2 + j;

          wire [AREG_BITS-1:0] writer = s_ren_dest_areg[j*AREG_BITS+:AREG_BITS];

          assign src0_hit[j] = dest_named[j] & (writer == src0_areg);
          assign src1_hit[j] = dest_named[j] & (writer == src1_areg);
          assign dest_hit[j] = dest_named[j] & (writer == dest_areg);

          if (j == i - 1) begin : g_adjacent
            assign src0_near[PAIR] = src0_hit[j];
            assign src1_near[PAIR] = src1_hit[j];
            assign dest_near[PAIR] = dest_hit[j];
          end else begin : g_masked
            assign src0_near[PAIR] = src0_hit[j] & ~|src0_hit[i-1:j+1];
            assign src1_near[PAIR] = src1_hit[j] & ~|src1_hit[i-1:j+1];
            assign dest_near[PAIR] = dest_hit[j] & ~|dest_hit[i-1:j+1];
          end
        end
      end

      // Take a higher slot as in use from the valid bits above slot i alone.
      // The parent gates the result by slot i's own use, and the short run
      // keeps the lower slot bits off the compares.
      if (i < WIDTH - 1) begin : g_above
        wire [WIDTH-1:i+1] later_hit;

        for (j = i + 1; j < WIDTH; j = j + 1) begin : g_writer
          assign later_hit[j] = (&s_ren_valid[j:i+1]) & dest_named[j]
              & (s_ren_dest_areg[j*AREG_BITS+:AREG_BITS] == dest_areg);
        end

        assign dest_alone[i] = ~|later_hit;
      end else begin : g_top
        assign dest_alone[i] = 1'b1;
      end
    end
  endgenerate

endmodule

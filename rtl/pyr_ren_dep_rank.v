// Destination ranks of a rename group

(* keep_hierarchy *)
module pyr_ren_dep_rank #(
    parameter THREADS = 4,
    parameter AREGS = 32,
    parameter PREGS = 512,
    parameter WIDTH = 8,
    parameter ROB_BITS = 8,
    parameter CKPTS = 8,
    parameter WR_LANES = 17,
    parameter OP_BITS = 8
) (
    // No slot lies above the top slot, so its destination is never counted.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [WIDTH-1:0] dest_named,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [WIDTH-1:0] dest_use,
    output wire [WIDTH*WIDTH-1:0] dest_rank
);

  `include "pyr_ren_defs.vh"

  genvar i;
  genvar k;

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

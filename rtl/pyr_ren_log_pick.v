// Renaming thread select

(* keep_hierarchy *)
module pyr_ren_log_pick #(
    parameter THREADS = 4,
    parameter AREGS = 32,
    parameter PREGS = 512,
    parameter WIDTH = 8,
    parameter ROB_BITS = 8,
    parameter CKPTS = 8,
    parameter WR_LANES = 17,
    parameter OP_BITS = 8
) (
    input wire [pyr_ren_index_bits(THREADS)-1:0] thread,
    input wire [THREADS*ROB_BITS-1:0] tail,
    output wire [THREADS-1:0] select,
    output wire [ROB_BITS-1:0] rob
);

  `include "pyr_ren_defs.vh"

  genvar t;

  // Decode the thread
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_decode
      localparam [THREAD_BITS-1:0] THREAD = t;

      assign select[t] = (thread == THREAD);
    end
  endgenerate

  // Select its next id
  reg [ROB_BITS-1:0] picked;
  integer i;

  always @* begin
    picked = {ROB_BITS{1'b0}};
    for (i = 0; i < THREADS; i = i + 1) begin
      picked = picked | ({ROB_BITS{select[i]}} & tail[i*ROB_BITS+:ROB_BITS]);
    end
  end

  assign rob = picked;

endmodule

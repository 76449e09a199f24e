// Release lane grant

module pyr_ren_log_grant #(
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

    // Flush taken this cycle, one-hot by thread
    input wire [THREADS-1:0] flush,

    // Walks asking for lanes, and those fewer than W entries ahead of the tail
    input wire [THREADS-1:0] request,
    input wire [THREADS-1:0] urgent,

    // Walk on lanes 0 to W-1, and walk on lanes W to 2W-1
    output wire [THREADS-1:0] grant_first,
    output wire [THREADS-1:0] grant_second
);

  `include "pyr_ren_defs.vh"

  localparam [THREADS-1:0] ONE_THREAD = 1;

  genvar i;
  genvar j;

  // Keep one bit per pair of threads, for i below j: the flush of i is older
  wire [THREADS*THREADS-1:0] older;

  generate
    for (i = 0; i < THREADS; i = i + 1) begin : g_row
      assign older[i*THREADS+i] = 1'b0;

      for (j = i + 1; j < THREADS; j = j + 1) begin : g_column
        reg older_reg;

        always @(posedge clk) begin
          if (rst) begin
            older_reg <= 1'b1;
          end else if (flush[i] | flush[j]) begin
            older_reg <= flush[j];
          end
        end

        assign older[i*THREADS+j] = older_reg;
        assign older[j*THREADS+i] = ~older_reg;
      end
    end
  endgenerate

  // Rank each walk behind the urgent walks, then behind the older flushes
  generate
    for (j = 0; j < THREADS; j = j + 1) begin : g_grant
      wire [THREADS-1:0] ahead;

      for (i = 0; i < THREADS; i = i + 1) begin : g_other
        wire same_class = ~(urgent[i] ^ urgent[j]);

        assign ahead[i] = request[i] & ((urgent[i] & ~urgent[j]) | (same_class & older[i*THREADS+j]));
      end

      wire none_ahead = ~|ahead;
      wire one_ahead = ~none_ahead & ~|(ahead & (ahead - ONE_THREAD));

      assign grant_first[j]  = request[j] & none_ahead;
      assign grant_second[j] = request[j] & one_ahead;
    end
  endgenerate

endmodule

// Bank write port properties

module pyr_formal_write #(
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
    input wire clk,
    input wire rst,

    // Write lanes
    input wire [2*ISSUE_WIDTH:0] wr_valid,
    input wire [(2*ISSUE_WIDTH+1)*$clog2(PREGS)-1:0] wr_tag
);

  localparam TAG_BITS = $clog2(PREGS);
  localparam BANK_BITS = $clog2(BANKS);
  localparam LANES = 2 * ISSUE_WIDTH + 1;
  localparam COUNT_BITS = $clog2(LANES + 1);

  // Check writes per bank
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      logic [COUNT_BITS-1:0] writes;

      always_comb begin
        writes = '0;
        for (int k = 0; k < LANES; k++) begin
          if (wr_valid[k] && int'(wr_tag[k*TAG_BITS+:BANK_BITS]) == b) writes = writes + 1'b1;
        end
      end

      write_bank_limit :
      assert property (@(posedge clk) rst || writes <= WRITE_PORTS);
    end
  endgenerate

  // Check that no tag is written twice in a cycle
  genvar k;
  genvar j;
  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_lane
      for (j = k + 1; j < LANES; j = j + 1) begin : g_pair
        write_tag_once :
        assert property (@(posedge clk)
            rst || !(wr_valid[k] && wr_valid[j])
            || wr_tag[k*TAG_BITS+:TAG_BITS] != wr_tag[j*TAG_BITS+:TAG_BITS]);
      end
    end
  endgenerate

endmodule

// Register file write monitor

module pyr_write_mon #(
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

    // Write lanes
    input wire [2*ISSUE_WIDTH:0] wr_valid,
    input wire [(2*ISSUE_WIDTH+1)*$clog2(PREGS)-1:0] wr_tag,
    input wire [(2*ISSUE_WIDTH+1)*DATA_BITS-1:0] wr_data
);

  import pyr_tb_pkg::*;

  `include "pyr_defs.vh"

  // Hand the writes of the ending cycle to the reference model
  always @(posedge clk) begin
    pyr_write_log::clock();
    for (int k = 0; k < COMPLETION_LANES; k++) begin
      if (wr_valid[k]) begin
        pyr_write_log::add(k, int'(wr_tag[k*TAG_BITS+:TAG_BITS]),
                           64'(wr_data[k*DATA_BITS+:DATA_BITS]));
      end
    end
  end

endmodule

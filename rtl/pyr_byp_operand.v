// Operand bypass of one slot

module pyr_byp_operand #(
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

    // Read-stage source
    input wire rd_load,
    input wire src_valid,
    input wire [$clog2(PREGS)-1:0] src_tag,
    input wire slot_read,
    input wire [DATA_BITS-1:0] slot_data,

    // Values written this cycle, result ports then the fill
    input wire [ISSUE_WIDTH:0] now_valid,
    input wire [(ISSUE_WIDTH+1)*$clog2(PREGS)-1:0] now_tag,
    input wire [(ISSUE_WIDTH+1)*DATA_BITS-1:0] lane_data,

    // Hold registers
    input wire [ISSUE_WIDTH-1:0] hold_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] hold_tag,
    input wire [ISSUE_WIDTH*DATA_BITS-1:0] hold_data,

    // Values written next cycle
    input wire [ISSUE_WIDTH:0] next_valid,
    input wire [(ISSUE_WIDTH+1)*$clog2(PREGS)-1:0] next_tag,

    output reg [DATA_BITS-1:0] operand
);

  `include "pyr_defs.vh"

  reg [DATA_BITS-1:0] operand_reg;
  reg [DATA_BITS-1:0] operand_next;
  reg [LANES-1:0] issue_select_reg;
  reg issue_keep_reg;

  wire [LANES-1:0] now_match;
  wire [ISSUE_WIDTH-1:0] hold_match;
  wire [LANES-1:0] next_match;
  reg [DATA_BITS-1:0] now_value;
  reg [DATA_BITS-1:0] hold_value;

  // Compare the source with every producer
  genvar index;
  generate
    for (index = 0; index < LANES; index = index + 1) begin : gen_lane
      assign now_match[index] = src_valid && now_valid[index]
          && now_tag[index*TAG_BITS+:TAG_BITS] == src_tag;
      assign next_match[index] = src_valid && next_valid[index]
          && next_tag[index*TAG_BITS+:TAG_BITS] == src_tag;
    end

    for (index = 0; index < ISSUE_WIDTH; index = index + 1) begin : gen_hold
      assign hold_match[index] = src_valid && hold_valid[index]
          && hold_tag[index*TAG_BITS+:TAG_BITS] == src_tag;
    end
  endgenerate

  // Mux the read-stage value
  // The selects come from registered tags, so only the data legs are late.
  always @* begin : read_mux
    integer lane;
    integer port;
    now_value = {DATA_BITS{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      now_value = now_value | ({DATA_BITS{now_match[lane]}} & lane_data[lane*DATA_BITS+:DATA_BITS]);
    end

    hold_value = {DATA_BITS{1'b0}};
    for (port = 0; port < ISSUE_WIDTH; port = port + 1) begin
      hold_value = hold_value
          | ({DATA_BITS{hold_match[port]}} & hold_data[port*DATA_BITS+:DATA_BITS]);
    end

    // A two-beat read keeps the operand of its other beat
    if (|now_match) begin
      operand_next = now_value;
    end else if (|hold_match) begin
      operand_next = hold_value;
    end else if (slot_read) begin
      operand_next = slot_data;
    end else begin
      operand_next = operand_reg;
    end
  end

  always @(posedge clk) begin
    if (rd_load) begin
      operand_reg <= operand_next;
    end
  end

  // Register the issue-stage select
  always @(posedge clk) begin
    if (rst) begin
      issue_select_reg <= {LANES{1'b0}};
      issue_keep_reg   <= 1'b1;
    end else if (rd_load) begin
      issue_select_reg <= next_match;
      issue_keep_reg   <= ~|next_match;
    end
  end

  // Mux the issue-stage value
  // This AND-OR level is the only path from a block input to an output.
  always @* begin : issue_mux
    integer lane;
    operand = {DATA_BITS{issue_keep_reg}} & operand_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      operand = operand
          | ({DATA_BITS{issue_select_reg[lane]}} & lane_data[lane*DATA_BITS+:DATA_BITS]);
    end
  end

endmodule

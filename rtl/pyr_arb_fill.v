// Fill buffer

module pyr_arb_fill #(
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
    input wire guard_fill_pause,

    // Fill
    input wire s_fill_valid,
    output wire s_fill_ready,
    input wire [pyr_index_bits(THREADS)-1:0] s_fill_thread,
    input wire [ROB_BITS-1:0] s_fill_rob,
    input wire [$clog2(PREGS)-1:0] s_fill_tag,
    input wire [DATA_BITS-1:0] s_fill_data,
    input wire s_fill_dest_valid,

    // Flush
    input wire s_flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Fill claim
    output wire fill_claim_valid,
    output wire [pyr_index_bits(THREADS)-1:0] fill_claim_thread,
    output wire [ROB_BITS-1:0] fill_claim_rob,
    output wire [$clog2(PREGS)-1:0] fill_claim_tag,
    output wire [DATA_BITS-1:0] fill_claim_data,
    output wire fill_claim_dest_valid
);

  `include "pyr_defs.vh"

  // Entry 0 is the oldest, and entry 1 is valid only behind entry 0
  localparam FILL_ENTRIES = 2;
  localparam INCOMING = FILL_ENTRIES;

  reg [FILL_ENTRIES-1:0] valid_reg;
  reg [FILL_ENTRIES-1:0] valid_next;
  reg [FILL_ENTRIES*THREAD_BITS-1:0] thread_reg;
  reg [FILL_ENTRIES*THREAD_BITS-1:0] thread_next;
  reg [FILL_ENTRIES*ROB_BITS-1:0] rob_reg;
  reg [FILL_ENTRIES*ROB_BITS-1:0] rob_next;
  reg [FILL_ENTRIES*TAG_BITS-1:0] tag_reg;
  reg [FILL_ENTRIES*TAG_BITS-1:0] tag_next;
  reg [FILL_ENTRIES*DATA_BITS-1:0] data_reg;
  reg [FILL_ENTRIES*DATA_BITS-1:0] data_next;
  reg [FILL_ENTRIES-1:0] dest_reg;
  reg [FILL_ENTRIES-1:0] dest_next;
  reg ready_reg;
  wire ready_next;

  // Compare the flush with both entries and the incoming fill
  wire [FILL_ENTRIES:0] removed;

  pyr_flush #(
      .THREADS(THREADS),
      .PREGS(PREGS),
      .BANKS(BANKS),
      .READ_PORTS(READ_PORTS),
      .WRITE_PORTS(WRITE_PORTS),
      .ISSUE_WIDTH(ISSUE_WIDTH),
      .DATA_BITS(DATA_BITS),
      .IQ_ENTRIES(IQ_ENTRIES),
      .IQ_THREAD_CAP(IQ_THREAD_CAP),
      .LAT_ALU(LAT_ALU),
      .LAT_MUL(LAT_MUL),
      .LAT_LOAD(LAT_LOAD),
      .BYPASS_SKIP(BYPASS_SKIP),
      .READ_SHARE(READ_SHARE),
      .PORT_CLASSES(PORT_CLASSES),
      .ROB_BITS(ROB_BITS),
      .OP_BITS(OP_BITS),
      .GUARD_KILLS(GUARD_KILLS),
      .GUARD_WAIT(GUARD_WAIT),
      .ITEMS(FILL_ENTRIES + 1)
  ) u_flush (
      .flush_valid(s_flush_valid),
      .flush_thread(s_flush_thread),
      .flush_rob(s_flush_rob),
      .item_thread({s_fill_thread, thread_reg}),
      .item_rob({s_fill_rob, rob_reg}),
      .item_flush(removed)
  );

  // Claim with the oldest entry
  assign fill_claim_valid = valid_reg[0] & ~removed[0] & ~guard_fill_pause;
  assign fill_claim_thread = thread_reg[0+:THREAD_BITS];
  assign fill_claim_rob = rob_reg[0+:ROB_BITS];
  assign fill_claim_tag = tag_reg[0+:TAG_BITS];
  assign fill_claim_data = data_reg[0+:DATA_BITS];
  assign fill_claim_dest_valid = dest_reg[0];

  // Keep what is neither claimed nor removed
  wire keep_first = valid_reg[0] & ~removed[0] & guard_fill_pause;
  wire keep_second = valid_reg[1] & ~removed[1];
  wire keep_incoming = s_fill_valid & s_fill_ready & ~removed[INCOMING];

  // Close up the gaps, oldest first
  always @* begin
    valid_next = {FILL_ENTRIES{1'b0}};
    thread_next = thread_reg;
    rob_next = rob_reg;
    tag_next = tag_reg;
    data_next = data_reg;
    dest_next = dest_reg;

    if (keep_first) begin
      valid_next[0] = 1'b1;
    end else if (keep_second) begin
      valid_next[0] = 1'b1;
      thread_next[0+:THREAD_BITS] = thread_reg[THREAD_BITS+:THREAD_BITS];
      rob_next[0+:ROB_BITS] = rob_reg[ROB_BITS+:ROB_BITS];
      tag_next[0+:TAG_BITS] = tag_reg[TAG_BITS+:TAG_BITS];
      data_next[0+:DATA_BITS] = data_reg[DATA_BITS+:DATA_BITS];
      dest_next[0] = dest_reg[1];
    end else if (keep_incoming) begin
      valid_next[0] = 1'b1;
      thread_next[0+:THREAD_BITS] = s_fill_thread;
      rob_next[0+:ROB_BITS] = s_fill_rob;
      tag_next[0+:TAG_BITS] = s_fill_tag;
      data_next[0+:DATA_BITS] = s_fill_data;
      dest_next[0] = s_fill_dest_valid;
    end

    if (keep_first & keep_second) begin
      valid_next[1] = 1'b1;
    end else if ((keep_first | keep_second) & keep_incoming) begin
      valid_next[1] = 1'b1;
      thread_next[THREAD_BITS+:THREAD_BITS] = s_fill_thread;
      rob_next[ROB_BITS+:ROB_BITS] = s_fill_rob;
      tag_next[TAG_BITS+:TAG_BITS] = s_fill_tag;
      data_next[DATA_BITS+:DATA_BITS] = s_fill_data;
      dest_next[1] = s_fill_dest_valid;
    end
  end

  // Offer room only when a fill taken next cycle fits without a claim
  assign ready_next   = ~valid_next[1];

  // Gate ready with reset because the register still shows its old value in
  // the first reset cycle, and no fill may be taken while rst is high.
  assign s_fill_ready = ready_reg & ~rst;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {FILL_ENTRIES{1'b0}};
      ready_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      ready_reg <= ready_next;
    end
  end

  always @(posedge clk) begin
    thread_reg <= thread_next;
    rob_reg <= rob_next;
    tag_reg <= tag_next;
    data_reg <= data_next;
    dest_reg <= dest_next;
  end

endmodule

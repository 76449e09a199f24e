// Fill delay line

module pyr_byp_fill #(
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
    parameter GUARD_WAIT = 64,
    parameter DUE_SLOTS = 4
) (
    input wire clk,
    input wire rst,

    // Claimed fill
    input wire fill_claim_valid,
    input wire fill_claim_dest_valid,
    input wire [pyr_index_bits(THREADS)-1:0] fill_claim_thread,
    input wire [ROB_BITS-1:0] fill_claim_rob,
    input wire [$clog2(PREGS)-1:0] fill_claim_tag,
    input wire [DATA_BITS-1:0] fill_claim_data,

    // Flush
    input wire s_flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Broadcast
    output wire fill_bcast_valid,
    output wire [$clog2(PREGS)-1:0] fill_bcast_tag,
    output wire [pyr_index_bits(THREADS)-1:0] fill_bcast_thread,
    output wire [ROB_BITS-1:0] fill_bcast_rob,

    // Producer timing
    output wire [DUE_SLOTS-1:0] due_valid,
    output wire [DUE_SLOTS*$clog2(PREGS)-1:0] due_tag,

    // Write lane
    output wire write_due,
    output wire write_valid,
    output wire [$clog2(PREGS)-1:0] write_tag,
    output wire [DATA_BITS-1:0] write_data,

    // Completion lane
    output wire cmpl_valid,
    output wire [pyr_index_bits(THREADS)-1:0] cmpl_thread,
    output wire [ROB_BITS-1:0] cmpl_rob
);

  `include "pyr_defs.vh"

  // Stage s holds a fill claimed s + 1 cycles ago, so the last stage is
  // written this cycle.
  localparam STAGES = FILL_OFFSET;
  localparam LAST = STAGES - 1;
  localparam BCAST_STAGE = FILL_OFFSET - FILL_LEAD - 1;
  localparam FLUSH_ITEMS = STAGES + 1;
  localparam CLAIM_ITEM = STAGES;

  reg [STAGES-1:0] stage_valid_reg;
  reg [STAGES-1:0] stage_valid_next;
  reg [STAGES-1:0] stage_dest_reg;
  reg [STAGES*TAG_BITS-1:0] stage_tag_reg;
  reg [STAGES*THREAD_BITS-1:0] stage_thread_reg;
  reg [STAGES*ROB_BITS-1:0] stage_rob_reg;
  reg [STAGES*DATA_BITS-1:0] stage_data_reg;

  reg cmpl_valid_reg;
  reg [THREAD_BITS-1:0] cmpl_thread_reg;
  reg [ROB_BITS-1:0] cmpl_rob_reg;

  wire [FLUSH_ITEMS-1:0] item_flush;
  wire [STAGES-1:0] stage_flush = item_flush[STAGES-1:0];

  // Compare the stages and the claim with the flush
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
      .ITEMS(FLUSH_ITEMS)
  ) u_flush (
      .flush_valid(s_flush_valid),
      .flush_thread(s_flush_thread),
      .flush_rob(s_flush_rob),
      .item_thread({fill_claim_thread, stage_thread_reg}),
      .item_rob({fill_claim_rob, stage_rob_reg}),
      .item_flush(item_flush)
  );

  // Shift the valid bits
  always @* begin : shift_valid
    integer stage;
    stage_valid_next[0] = fill_claim_valid && !item_flush[CLAIM_ITEM];
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      stage_valid_next[stage] = stage_valid_reg[stage-1] && !stage_flush[stage-1];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= {STAGES{1'b0}};
    end else begin
      stage_valid_reg <= stage_valid_next;
    end
  end

  // Shift the payload
  // Each stage loads only behind a valid fill to keep the data bits quiet.
  always @(posedge clk) begin : shift_payload
    integer stage;
    if (fill_claim_valid) begin
      stage_dest_reg[0] <= fill_claim_dest_valid;
      stage_tag_reg[0+:TAG_BITS] <= fill_claim_tag;
      stage_thread_reg[0+:THREAD_BITS] <= fill_claim_thread;
      stage_rob_reg[0+:ROB_BITS] <= fill_claim_rob;
      stage_data_reg[0+:DATA_BITS] <= fill_claim_data;
    end
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      if (stage_valid_reg[stage-1]) begin
        stage_dest_reg[stage] <= stage_dest_reg[stage-1];
        stage_tag_reg[stage*TAG_BITS+:TAG_BITS] <= stage_tag_reg[(stage-1)*TAG_BITS+:TAG_BITS];
        stage_thread_reg[stage*THREAD_BITS+:THREAD_BITS] <=
            stage_thread_reg[(stage-1)*THREAD_BITS+:THREAD_BITS];
        stage_rob_reg[stage*ROB_BITS+:ROB_BITS] <= stage_rob_reg[(stage-1)*ROB_BITS+:ROB_BITS];
        stage_data_reg[stage*DATA_BITS+:DATA_BITS] <=
            stage_data_reg[(stage-1)*DATA_BITS+:DATA_BITS];
      end
    end
  end

  // Register the completion
  always @(posedge clk) begin
    if (rst) begin
      cmpl_valid_reg <= 1'b0;
    end else begin
      cmpl_valid_reg <= stage_valid_reg[LAST] && !stage_flush[LAST];
    end
  end

  always @(posedge clk) begin
    cmpl_thread_reg <= stage_thread_reg[LAST*THREAD_BITS+:THREAD_BITS];
    cmpl_rob_reg <= stage_rob_reg[LAST*ROB_BITS+:ROB_BITS];
  end

  // Broadcast ahead of the write
  // A fill without a destination only completes, so it is kept off the
  // broadcast, the bypass and the write lane. The broadcast ignores the flush
  // of this cycle to keep the flush compare out of the wakeup path. It can
  // only wake micro-ops of the flushed thread that the same flush removes.
  assign fill_bcast_valid = stage_valid_reg[BCAST_STAGE] && stage_dest_reg[BCAST_STAGE];
  assign fill_bcast_tag = stage_tag_reg[BCAST_STAGE*TAG_BITS+:TAG_BITS];
  assign fill_bcast_thread = stage_thread_reg[BCAST_STAGE*THREAD_BITS+:THREAD_BITS];
  assign fill_bcast_rob = stage_rob_reg[BCAST_STAGE*ROB_BITS+:ROB_BITS];

  // Expose producer timing
  genvar due;
  generate
    for (due = 0; due < DUE_SLOTS; due = due + 1) begin : gen_due
      assign due_valid[due] = stage_valid_reg[LAST-due] && stage_dest_reg[LAST-due];
      assign due_tag[due*TAG_BITS+:TAG_BITS] = stage_tag_reg[(LAST-due)*TAG_BITS+:TAG_BITS];
    end
  endgenerate

  // Drive the write lane
  assign write_due = stage_valid_reg[LAST] && stage_dest_reg[LAST];
  assign write_valid = write_due && !stage_flush[LAST];
  assign write_tag = stage_tag_reg[LAST*TAG_BITS+:TAG_BITS];
  assign write_data = stage_data_reg[LAST*DATA_BITS+:DATA_BITS];

  assign cmpl_valid = cmpl_valid_reg;
  assign cmpl_thread = cmpl_thread_reg;
  assign cmpl_rob = cmpl_rob_reg;

endmodule

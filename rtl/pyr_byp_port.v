// Issue port producer pipeline

module pyr_byp_port #(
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
    parameter PORT = 0,
    parameter DUE_SLOTS = 4
) (
    input wire clk,
    input wire rst,

    // Read stage of this port
    input wire rd_valid,
    input wire rd_last,
    input wire rd_pass,
    input wire rd_flush,
    input wire [pyr_index_bits(THREADS)-1:0] rd_thread,
    input wire [ROB_BITS-1:0] rd_rob,
    input wire [OP_BITS-1:0] rd_opcode,
    input wire [1:0] rd_class,
    input wire rd_dest_valid,
    input wire [$clog2(PREGS)-1:0] rd_dest_tag,
    input wire rd_hold,
    input wire [4*pyr_load_ports(PORT_CLASSES)-1:0] rd_spec_self,
    input wire [4*pyr_load_ports(PORT_CLASSES)-1:0] spec_miss,

    // Result port
    input wire s_result_valid,
    input wire [DATA_BITS-1:0] s_result_data,

    // Flush
    input wire s_flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Issue port
    output wire m_issue_valid,
    output wire [pyr_index_bits(THREADS)-1:0] m_issue_thread,
    output wire [ROB_BITS-1:0] m_issue_rob,
    output wire [OP_BITS-1:0] m_issue_opcode,
    output wire [1:0] m_issue_class,
    output wire m_issue_dest_valid,
    output wire [$clog2(PREGS)-1:0] m_issue_dest_tag,

    // Producer timing
    output wire [DUE_SLOTS-1:0] due_valid,
    output wire [DUE_SLOTS*$clog2(PREGS)-1:0] due_tag,
    output wire due_hold,
    output wire [DUE_SLOTS-1:0] read_due_valid,

    // Hold register
    output wire hold_valid,
    output wire [$clog2(PREGS)-1:0] hold_tag,
    output wire [DATA_BITS-1:0] hold_data,

    // Write lanes
    output wire direct_write_due,
    output wire direct_write_valid,
    output wire [$clog2(PREGS)-1:0] direct_write_tag,
    output wire [DATA_BITS-1:0] direct_write_data,
    output wire held_write_due,
    output wire held_write_valid,
    output wire [$clog2(PREGS)-1:0] held_write_tag,
    output wire [DATA_BITS-1:0] held_write_data,

    // Completion lanes
    output wire direct_cmpl_valid,
    output wire [pyr_index_bits(THREADS)-1:0] direct_cmpl_thread,
    output wire [ROB_BITS-1:0] direct_cmpl_rob,
    output wire held_cmpl_valid,
    output wire [pyr_index_bits(THREADS)-1:0] held_cmpl_thread,
    output wire [ROB_BITS-1:0] held_cmpl_rob
);

  `include "pyr_defs.vh"

  // Slot d of the flight table holds the producer whose result is d cycles
  // away, so slot 0 is on the result port now.
  localparam SLOTS = LAT_MAX + 1;
  localparam FLUSH_ITEMS = SLOTS + 1;
  localparam HOLD_ITEM = SLOTS;
  localparam MISS_SLOT = 1;
  localparam CARRIES_LOAD = PORT_CLASSES[MASK_BITS*PORT+MASK_LOAD];

  // Match a class of this port to a latency
  function port_latency_is;
    input [CLASS_BITS-1:0] class_code;
    input integer latency;
    begin
      port_latency_is = (PORT_CLASSES[MASK_BITS*PORT+MASK_ALU] && class_code == CLASS_ALU
          && LAT_ALU == latency)
          || (PORT_CLASSES[MASK_BITS*PORT+MASK_MUL] && class_code == CLASS_MUL
          && LAT_MUL == latency)
          || (PORT_CLASSES[MASK_BITS*PORT+MASK_LOAD] && class_code == CLASS_LOAD
          && LAT_LOAD == latency);
    end
  endfunction

  // Issue-port registers
  reg issue_valid_reg;
  reg [THREAD_BITS-1:0] issue_thread_reg;
  reg [ROB_BITS-1:0] issue_rob_reg;
  reg [OP_BITS-1:0] issue_opcode_reg;
  reg [CLASS_BITS-1:0] issue_class_reg;
  reg issue_dest_valid_reg;
  reg [TAG_BITS-1:0] issue_dest_tag_reg;

  // Flight table
  reg [SLOTS-1:0] flight_valid_reg;
  reg [SLOTS-1:0] flight_valid_next;
  reg [SLOTS-1:0] flight_dest_reg;
  reg [SLOTS-1:0] flight_dest_next;
  reg [SLOTS-1:0] flight_hold_reg;
  reg [SLOTS-1:0] flight_hold_next;
  reg [SLOTS*TAG_BITS-1:0] flight_tag_reg;
  reg [SLOTS*TAG_BITS-1:0] flight_tag_next;
  reg [SLOTS*THREAD_BITS-1:0] flight_thread_reg;
  reg [SLOTS*THREAD_BITS-1:0] flight_thread_next;
  reg [SLOTS*ROB_BITS-1:0] flight_rob_reg;
  reg [SLOTS*ROB_BITS-1:0] flight_rob_next;
  reg [SLOTS*SPEC_BITS-1:0] flight_spec_reg;
  reg [SLOTS*SPEC_BITS-1:0] flight_spec_next;

  // Hold register
  reg hold_valid_reg;
  reg [TAG_BITS-1:0] hold_tag_reg;
  reg [THREAD_BITS-1:0] hold_thread_reg;
  reg [ROB_BITS-1:0] hold_rob_reg;
  reg [DATA_BITS-1:0] hold_data_reg;

  // Completion registers
  reg direct_cmpl_valid_reg;
  reg [THREAD_BITS-1:0] direct_cmpl_thread_reg;
  reg [ROB_BITS-1:0] direct_cmpl_rob_reg;
  reg held_cmpl_valid_reg;
  reg [THREAD_BITS-1:0] held_cmpl_thread_reg;
  reg [ROB_BITS-1:0] held_cmpl_rob_reg;

  wire [FLUSH_ITEMS-1:0] item_flush;
  wire [SLOTS-1:0] flight_flush = item_flush[SLOTS-1:0];
  wire hold_flush = item_flush[HOLD_ITEM];
  wire [SPEC_BITS-1:0] rd_spec_own = CARRIES_LOAD ? rd_spec_self : {SPEC_BITS{1'b0}};
  wire enter = rd_valid && rd_last;
  wire take = rd_pass && !rd_flush;
  wire result_live = flight_valid_reg[0] && !flight_flush[0] && s_result_valid;
  wire result_write = result_live && flight_dest_reg[0];
  wire miss = |(flight_spec_reg[MISS_SLOT*SPEC_BITS+:SPEC_BITS] & spec_miss);
  integer slot;

  // Compare the flight table and hold register with the flush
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
      .item_thread({hold_thread_reg, flight_thread_reg}),
      .item_rob({hold_rob_reg, flight_rob_reg}),
      .item_flush(item_flush)
  );

  // Load the issue-port registers
  always @(posedge clk) begin
    if (rst) begin
      issue_valid_reg <= 1'b0;
    end else begin
      issue_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (enter) begin
      issue_thread_reg <= rd_thread;
      issue_rob_reg <= rd_rob;
      issue_opcode_reg <= rd_opcode;
      issue_class_reg <= rd_class;
      issue_dest_valid_reg <= rd_dest_valid;
      issue_dest_tag_reg <= rd_dest_tag;
    end
  end

  // Advance the flight table
  // A flushed producer leaves from any slot. A missed load leaves from slot 1,
  // the cycle its miss is applied, and never reaches the result port. Only
  // slot 1 is tested because a later load of this port can already hold the
  // same speculation slot further up the table.
  always @* begin
    flight_valid_next = {SLOTS{1'b0}};
    flight_dest_next = flight_dest_reg;
    flight_hold_next = flight_hold_reg;
    flight_tag_next = flight_tag_reg;
    flight_thread_next = flight_thread_reg;
    flight_rob_next = flight_rob_reg;
    flight_spec_next = flight_spec_reg;

    for (slot = 0; slot < SLOTS - 1; slot = slot + 1) begin
      flight_valid_next[slot] = flight_valid_reg[slot+1] && !flight_flush[slot+1]
          && !(slot + 1 == MISS_SLOT && miss);
      flight_dest_next[slot] = flight_dest_reg[slot+1];
      flight_hold_next[slot] = flight_hold_reg[slot+1];
      flight_tag_next[slot*TAG_BITS+:TAG_BITS] = flight_tag_reg[(slot+1)*TAG_BITS+:TAG_BITS];
      flight_thread_next[slot*THREAD_BITS+:THREAD_BITS] =
          flight_thread_reg[(slot+1)*THREAD_BITS+:THREAD_BITS];
      flight_rob_next[slot*ROB_BITS+:ROB_BITS] = flight_rob_reg[(slot+1)*ROB_BITS+:ROB_BITS];
      flight_spec_next[slot*SPEC_BITS+:SPEC_BITS] = flight_spec_reg[(slot+1)*SPEC_BITS+:SPEC_BITS];
    end

    // Enter the micro-op leaving its read stage at its latency
    for (slot = 1; slot < SLOTS; slot = slot + 1) begin
      if (take && port_latency_is(rd_class, slot)) begin
        flight_valid_next[slot] = 1'b1;
        flight_dest_next[slot] = rd_dest_valid;
        flight_hold_next[slot] = rd_hold;
        flight_tag_next[slot*TAG_BITS+:TAG_BITS] = rd_dest_tag;
        flight_thread_next[slot*THREAD_BITS+:THREAD_BITS] = rd_thread;
        flight_rob_next[slot*ROB_BITS+:ROB_BITS] = rd_rob;
        flight_spec_next[slot*SPEC_BITS+:SPEC_BITS] = rd_spec_own;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      flight_valid_reg <= {SLOTS{1'b0}};
    end else begin
      flight_valid_reg <= flight_valid_next;
    end
  end

  always @(posedge clk) begin
    flight_dest_reg <= flight_dest_next;
    flight_hold_reg <= flight_hold_next;
    flight_tag_reg <= flight_tag_next;
    flight_thread_reg <= flight_thread_next;
    flight_rob_reg <= flight_rob_next;
    flight_spec_reg <= flight_spec_next;
  end

  // Capture held results
  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= result_write && flight_hold_reg[0];
    end
  end

  always @(posedge clk) begin
    if (result_write && flight_hold_reg[0]) begin
      hold_tag_reg <= flight_tag_reg[0+:TAG_BITS];
      hold_thread_reg <= flight_thread_reg[0+:THREAD_BITS];
      hold_rob_reg <= flight_rob_reg[0+:ROB_BITS];
      hold_data_reg <= s_result_data;
    end
  end

  // Register completions
  // A micro-op without a destination completes on the direct lane.
  always @(posedge clk) begin
    if (rst) begin
      direct_cmpl_valid_reg <= 1'b0;
      held_cmpl_valid_reg   <= 1'b0;
    end else begin
      direct_cmpl_valid_reg <= result_live && !(flight_dest_reg[0] && flight_hold_reg[0]);
      held_cmpl_valid_reg   <= held_write_valid;
    end
  end

  always @(posedge clk) begin
    direct_cmpl_thread_reg <= flight_thread_reg[0+:THREAD_BITS];
    direct_cmpl_rob_reg <= flight_rob_reg[0+:ROB_BITS];
    held_cmpl_thread_reg <= hold_thread_reg;
    held_cmpl_rob_reg <= hold_rob_reg;
  end

  // Drive the issue port
  assign m_issue_valid = issue_valid_reg;
  assign m_issue_thread = issue_thread_reg;
  assign m_issue_rob = issue_rob_reg;
  assign m_issue_opcode = issue_opcode_reg;
  assign m_issue_class = issue_class_reg;
  assign m_issue_dest_valid = issue_dest_valid_reg;
  assign m_issue_dest_tag = issue_dest_tag_reg;

  // Expose producer timing
  // The read-stage terms ignore the kill verdict, because a consumer of a
  // killed producer is killed in the same cycle.
  genvar due;
  generate
    for (due = 0; due < DUE_SLOTS; due = due + 1) begin : gen_due
      if (due < SLOTS) begin : gen_flight
        assign due_valid[due] = flight_valid_reg[due] && flight_dest_reg[due];
        assign due_tag[due*TAG_BITS+:TAG_BITS] = flight_tag_reg[due*TAG_BITS+:TAG_BITS];
      end else begin : gen_none
        assign due_valid[due] = 1'b0;
        assign due_tag[due*TAG_BITS+:TAG_BITS] = {TAG_BITS{1'b0}};
      end

      if (due >= 2) begin : gen_read
        assign read_due_valid[due] = enter && rd_dest_valid && port_latency_is(rd_class, due - 1);
      end else begin : gen_no_read
        assign read_due_valid[due] = 1'b0;
      end
    end
  endgenerate

  assign due_hold = flight_valid_reg[0] && flight_dest_reg[0] && flight_hold_reg[0];

  assign hold_valid = hold_valid_reg;
  assign hold_tag = hold_tag_reg;
  assign hold_data = hold_data_reg;

  // Drive the write lanes
  // The due bits come from registers alone, and the flush and the result
  // port can only drop a due write.
  assign direct_write_due = flight_valid_reg[0] && flight_dest_reg[0] && !flight_hold_reg[0];
  assign direct_write_valid = result_write && !flight_hold_reg[0];
  assign direct_write_tag = flight_tag_reg[0+:TAG_BITS];
  assign direct_write_data = s_result_data;
  assign held_write_due = hold_valid_reg;
  assign held_write_valid = hold_valid_reg && !hold_flush;
  assign held_write_tag = hold_tag_reg;
  assign held_write_data = hold_data_reg;

  assign direct_cmpl_valid = direct_cmpl_valid_reg;
  assign direct_cmpl_thread = direct_cmpl_thread_reg;
  assign direct_cmpl_rob = direct_cmpl_rob_reg;
  assign held_cmpl_valid = held_cmpl_valid_reg;
  assign held_cmpl_thread = held_cmpl_thread_reg;
  assign held_cmpl_rob = held_cmpl_rob_reg;

endmodule

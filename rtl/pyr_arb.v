// Arbitration stage

module pyr_arb #(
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

    // Issue group
    input wire [ISSUE_WIDTH-1:0] ar_valid,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] ar_entry,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] ar_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] ar_rob,
    input wire [ISSUE_WIDTH*OP_BITS-1:0] ar_opcode,
    input wire [ISSUE_WIDTH*2-1:0] ar_class,
    input wire [ISSUE_WIDTH-1:0] ar_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_src0_tag,
    input wire [ISSUE_WIDTH-1:0] ar_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_src1_tag,
    input wire [ISSUE_WIDTH-1:0] ar_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_dest_tag,
    input wire [ISSUE_WIDTH-1:0] ar_two_beat,
    input wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] ar_spec,
    input wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] ar_spec_self,
    input wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] ar_older,

    // Repair, bypass and guard
    input wire [ISSUE_WIDTH-1:0] ar_kill,
    input wire [ISSUE_WIDTH-1:0] ar_flush,
    input wire [ISSUE_WIDTH-1:0] rd_kill,
    input wire [ISSUE_WIDTH-1:0] rd_flush,
    input wire [pyr_load_ports(PORT_CLASSES)*4-1:0] spec_hit,
    input wire [2*ISSUE_WIDTH-1:0] ar_skip,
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

    // Read stage
    output wire [ISSUE_WIDTH-1:0] rd_valid,
    output wire [ISSUE_WIDTH-1:0] rd_last,
    output wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] rd_entry,
    output wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] rd_thread,
    output wire [ISSUE_WIDTH*ROB_BITS-1:0] rd_rob,
    output wire [ISSUE_WIDTH*OP_BITS-1:0] rd_opcode,
    output wire [ISSUE_WIDTH*2-1:0] rd_class,
    output wire [ISSUE_WIDTH-1:0] rd_src0_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_src0_tag,
    output wire [ISSUE_WIDTH-1:0] rd_src1_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_src1_tag,
    output wire [ISSUE_WIDTH-1:0] rd_dest_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_dest_tag,
    output wire [ISSUE_WIDTH-1:0] rd_two_beat,
    output wire [ISSUE_WIDTH-1:0] rd_hold,
    output reg [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] rd_spec_next,
    output wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] rd_spec_self,
    output wire [ISSUE_WIDTH-1:0] rd_conflict_read,
    output wire [ISSUE_WIDTH-1:0] rd_conflict_write,
    output wire rd_conflict_any,
    output wire [BANKS*READ_PORTS-1:0] rd_bank_read_en,
    output wire [BANKS*READ_PORTS*$clog2(PREGS/BANKS)-1:0] rd_bank_read_row,
    output wire [2*ISSUE_WIDTH-1:0] rd_slot_read,
    output wire [2*ISSUE_WIDTH*$clog2(BANKS*READ_PORTS)-1:0] rd_slot_port,

    // Fill claim
    output wire fill_claim_valid,
    output wire [pyr_index_bits(THREADS)-1:0] fill_claim_thread,
    output wire [ROB_BITS-1:0] fill_claim_rob,
    output wire [$clog2(PREGS)-1:0] fill_claim_tag,
    output wire [DATA_BITS-1:0] fill_claim_data,
    output wire fill_claim_dest_valid
);

  `include "pyr_defs.vh"

  localparam SPEC_WIDTH = ISSUE_WIDTH * SPEC_BITS;

  // Rank every micro-op that is not killed
  //
  // A micro-op removed by this cycle's flush still takes part in the port and
  // slot ranking, which keeps the flush compare off the ranking paths. It
  // neither enters the read stage nor keeps a write claim or a second-beat
  // port. One removed by the flush of its select cycle arrives killed.
  wire [ISSUE_WIDTH-1:0] ranked = ar_valid & ~ar_kill;
  wire [ISSUE_WIDTH-1:0] live = ranked & ~ar_flush;
  wire [ISSUE_WIDTH-1:0] two_beat = (TWO_BEAT != 0) ? ar_two_beat : {ISSUE_WIDTH{1'b0}};

  // Read-stage registers
  reg [ISSUE_WIDTH-1:0] rd_valid_reg;
  reg [ISSUE_WIDTH-1:0] rd_valid_next;
  reg [ISSUE_WIDTH-1:0] rd_last_reg;
  reg [ISSUE_WIDTH-1:0] rd_last_next;
  reg [ISSUE_WIDTH*ENTRY_BITS-1:0] rd_entry_reg;
  reg [ISSUE_WIDTH*ENTRY_BITS-1:0] rd_entry_next;
  reg [ISSUE_WIDTH*THREAD_BITS-1:0] rd_thread_reg;
  reg [ISSUE_WIDTH*THREAD_BITS-1:0] rd_thread_next;
  reg [ISSUE_WIDTH*ROB_BITS-1:0] rd_rob_reg;
  reg [ISSUE_WIDTH*ROB_BITS-1:0] rd_rob_next;
  reg [ISSUE_WIDTH*OP_BITS-1:0] rd_opcode_reg;
  reg [ISSUE_WIDTH*OP_BITS-1:0] rd_opcode_next;
  reg [ISSUE_WIDTH*CLASS_BITS-1:0] rd_class_reg;
  reg [ISSUE_WIDTH*CLASS_BITS-1:0] rd_class_next;
  reg [ISSUE_WIDTH-1:0] rd_src0_valid_reg;
  reg [ISSUE_WIDTH-1:0] rd_src0_valid_next;
  reg [ISSUE_WIDTH*TAG_BITS-1:0] rd_src0_tag_reg;
  reg [ISSUE_WIDTH*TAG_BITS-1:0] rd_src0_tag_next;
  reg [ISSUE_WIDTH-1:0] rd_src1_valid_reg;
  reg [ISSUE_WIDTH-1:0] rd_src1_valid_next;
  reg [ISSUE_WIDTH*TAG_BITS-1:0] rd_src1_tag_reg;
  reg [ISSUE_WIDTH*TAG_BITS-1:0] rd_src1_tag_next;
  reg [ISSUE_WIDTH-1:0] rd_dest_valid_reg;
  reg [ISSUE_WIDTH-1:0] rd_dest_valid_next;
  reg [ISSUE_WIDTH*TAG_BITS-1:0] rd_dest_tag_reg;
  reg [ISSUE_WIDTH*TAG_BITS-1:0] rd_dest_tag_next;
  reg [ISSUE_WIDTH-1:0] rd_two_beat_reg;
  reg [ISSUE_WIDTH-1:0] rd_two_beat_next;
  reg [ISSUE_WIDTH-1:0] rd_hold_reg;
  reg [ISSUE_WIDTH-1:0] rd_hold_next;
  reg [SPEC_WIDTH-1:0] rd_spec_reg;
  reg [SPEC_WIDTH-1:0] rd_spec_self_reg;
  reg [SPEC_WIDTH-1:0] rd_spec_self_next;
  reg [ISSUE_WIDTH-1:0] rd_conflict_read_reg;
  reg [ISSUE_WIDTH-1:0] rd_conflict_read_next;
  reg [ISSUE_WIDTH-1:0] rd_conflict_write_reg;
  reg [ISSUE_WIDTH-1:0] rd_conflict_write_next;
  reg rd_conflict_any_reg;
  reg [BANK_PORTS-1:0] rd_bank_read_en_reg;
  reg [BANK_PORTS-1:0] rd_bank_read_en_next;
  reg [BANK_PORTS*ROW_BITS-1:0] rd_bank_read_row_reg;
  reg [BANK_PORTS*ROW_BITS-1:0] rd_bank_read_row_next;
  reg [OPERANDS-1:0] rd_slot_read_reg;
  reg [OPERANDS-1:0] rd_slot_read_next;
  reg [OPERANDS*BANK_PORT_BITS-1:0] rd_slot_port_reg;
  reg [OPERANDS*BANK_PORT_BITS-1:0] rd_slot_port_next;

  // Second-beat state
  reg [ISSUE_WIDTH-1:0] beat_read_reg;
  reg [ISSUE_WIDTH-1:0] beat_read_next;
  reg [BANKS-1:0] bank_busy_reg;
  wire [BANKS-1:0] bank_busy_next;
  wire [BANKS-1:0] bank_busy_live;

  // Read ports
  wire [ISSUE_WIDTH-1:0] read_conflict;
  wire [BANK_PORTS-1:0] bank_read_en;
  wire [BANK_PORTS*ROW_BITS-1:0] bank_read_row;
  wire [OPERANDS-1:0] slot_read;
  wire [OPERANDS*BANK_PORT_BITS-1:0] slot_port;
  wire [ISSUE_WIDTH-1:0] beat_read;

  pyr_arb_read #(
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
      .GUARD_WAIT(GUARD_WAIT)
  ) u_read (
      .live(ranked),
      .src0_valid(ar_src0_valid),
      .src0_tag(ar_src0_tag),
      .src1_valid(ar_src1_valid),
      .src1_tag(ar_src1_tag),
      .two_beat(two_beat),
      .skip(ar_skip),
      .older(ar_older),
      .bank_busy(bank_busy_live),
      .read_conflict(read_conflict),
      .bank_read_en(bank_read_en),
      .bank_read_row(bank_read_row),
      .slot_read(slot_read),
      .slot_port(slot_port),
      .beat_read(beat_read),
      .beat_busy(bank_busy_next)
  );

  // Write slots
  wire [ISSUE_WIDTH*BANK_BITS-1:0] dest_bank;
  wire [ISSUE_WIDTH-1:0] write_conflict;
  wire [ISSUE_WIDTH-1:0] hold;

  genvar p;
  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_dest_bank
      assign dest_bank[p*BANK_BITS+:BANK_BITS] = ar_dest_tag[p*TAG_BITS+:BANK_BITS];
    end
  endgenerate

  pyr_arb_write #(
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
      .GUARD_WAIT(GUARD_WAIT)
  ) u_write (
      .clk(clk),
      .rst(rst),
      .live(ranked),
      .flushed(ar_flush),
      .op_class(ar_class),
      .two_beat(two_beat),
      .dest_valid(ar_dest_valid),
      .dest_bank(dest_bank),
      .older(ar_older),
      .undo(rd_conflict_read_reg),
      .fill_claim(fill_claim_valid),
      .fill_bank(fill_claim_tag[BANK_BITS-1:0]),
      .write_conflict(write_conflict),
      .hold(hold)
  );

  // Fill buffer
  pyr_arb_fill #(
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
      .GUARD_WAIT(GUARD_WAIT)
  ) u_fill (
      .clk(clk),
      .rst(rst),
      .guard_fill_pause(guard_fill_pause),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_thread(s_fill_thread),
      .s_fill_rob(s_fill_rob),
      .s_fill_tag(s_fill_tag),
      .s_fill_data(s_fill_data),
      .s_fill_dest_valid(s_fill_dest_valid),
      .s_flush_valid(s_flush_valid),
      .s_flush_thread(s_flush_thread),
      .s_flush_rob(s_flush_rob),
      .fill_claim_valid(fill_claim_valid),
      .fill_claim_thread(fill_claim_thread),
      .fill_claim_rob(fill_claim_rob),
      .fill_claim_tag(fill_claim_tag),
      .fill_claim_data(fill_claim_data),
      .fill_claim_dest_valid(fill_claim_dest_valid)
  );

  // Reserve second-beat ports only for reads that pass arbitration, and free
  // the port again when the first beat is killed by a miss or removed
  reg [BANKS-1:0] beat_lost_write;
  reg [BANKS-1:0] beat_dropped;

  always @* begin : second_beat_ports
    integer u;
    beat_lost_write = {BANKS{1'b0}};
    beat_dropped = {BANKS{1'b0}};
    for (u = 0; u < ISSUE_WIDTH; u = u + 1) begin
      if (beat_read[u] && (write_conflict[u] || ar_flush[u])) begin
        beat_lost_write[ar_src1_tag[u*TAG_BITS+:BANK_BITS]] = 1'b1;
      end
      if (rd_valid_reg[u] && !rd_last_reg[u] && beat_read_reg[u] && !rd_conflict_read_reg[u]
          && !rd_conflict_write_reg[u] && (rd_kill[u] || rd_flush[u])) begin
        beat_dropped[rd_src1_tag_reg[u*TAG_BITS+:BANK_BITS]] = 1'b1;
      end
    end
  end

  assign bank_busy_live = bank_busy_reg & ~beat_dropped;

  // Continue two-beat reads that survived their first cycle
  wire [ISSUE_WIDTH-1:0] second_beat = (TWO_BEAT != 0) ?
      rd_valid_reg & ~rd_last_reg & ~rd_kill & ~rd_flush &
      ~rd_conflict_read_reg & ~rd_conflict_write_reg : {ISSUE_WIDTH{1'b0}};

  // Port of each second-beat read
  wire [ISSUE_WIDTH*BANKS-1:0] beat_bank_hit;

  genvar b;
  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_beat_port
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        assign beat_bank_hit[p*BANKS+b] = second_beat[p] & beat_read_reg[p] &
            (rd_src1_tag_reg[p*TAG_BITS+:BANK_BITS] == b);
      end
    end
  endgenerate

  // Load the group, or hold a two-beat read for its second cycle
  //
  // rd_spec_next also leaves the unit, so that pyr_repair registers the
  // read-stage miss from the same bits as rd_spec_reg.
  always @* begin : next_read_stage
    integer u;
    integer bank;
    integer index;
    index = 0;
    rd_valid_next = live;
    rd_last_next = ~two_beat;
    rd_entry_next = ar_entry;
    rd_thread_next = ar_thread;
    rd_rob_next = ar_rob;
    rd_opcode_next = ar_opcode;
    rd_class_next = ar_class;
    rd_src0_valid_next = ar_src0_valid;
    rd_src0_tag_next = ar_src0_tag;
    rd_src1_valid_next = ar_src1_valid;
    rd_src1_tag_next = ar_src1_tag;
    rd_dest_valid_next = ar_dest_valid;
    rd_dest_tag_next = ar_dest_tag;
    rd_two_beat_next = two_beat;
    rd_hold_next = hold;
    rd_spec_next = ar_spec & ~{ISSUE_WIDTH{spec_hit}};
    rd_spec_self_next = ar_spec_self;
    rd_conflict_read_next = read_conflict & live;
    rd_conflict_write_next = write_conflict & live;
    rd_bank_read_en_next = bank_read_en;
    rd_bank_read_row_next = bank_read_row;
    rd_slot_read_next = slot_read;
    rd_slot_port_next = slot_port;
    beat_read_next = beat_read;

    for (u = 0; u < ISSUE_WIDTH; u = u + 1) begin
      if (second_beat[u]) begin
        rd_valid_next[u] = 1'b1;
        rd_last_next[u] = 1'b1;
        rd_entry_next[u*ENTRY_BITS+:ENTRY_BITS] = rd_entry_reg[u*ENTRY_BITS+:ENTRY_BITS];
        rd_thread_next[u*THREAD_BITS+:THREAD_BITS] = rd_thread_reg[u*THREAD_BITS+:THREAD_BITS];
        rd_rob_next[u*ROB_BITS+:ROB_BITS] = rd_rob_reg[u*ROB_BITS+:ROB_BITS];
        rd_opcode_next[u*OP_BITS+:OP_BITS] = rd_opcode_reg[u*OP_BITS+:OP_BITS];
        rd_class_next[u*CLASS_BITS+:CLASS_BITS] = rd_class_reg[u*CLASS_BITS+:CLASS_BITS];
        rd_src0_valid_next[u] = rd_src0_valid_reg[u];
        rd_src0_tag_next[u*TAG_BITS+:TAG_BITS] = rd_src0_tag_reg[u*TAG_BITS+:TAG_BITS];
        rd_src1_valid_next[u] = rd_src1_valid_reg[u];
        rd_src1_tag_next[u*TAG_BITS+:TAG_BITS] = rd_src1_tag_reg[u*TAG_BITS+:TAG_BITS];
        rd_dest_valid_next[u] = rd_dest_valid_reg[u];
        rd_dest_tag_next[u*TAG_BITS+:TAG_BITS] = rd_dest_tag_reg[u*TAG_BITS+:TAG_BITS];
        rd_two_beat_next[u] = 1'b1;
        rd_hold_next[u] = rd_hold_reg[u];
        rd_spec_next[u*SPEC_BITS+:SPEC_BITS] = rd_spec_reg[u*SPEC_BITS+:SPEC_BITS] & ~spec_hit;
        rd_spec_self_next[u*SPEC_BITS+:SPEC_BITS] = rd_spec_self_reg[u*SPEC_BITS+:SPEC_BITS];
        rd_conflict_read_next[u] = 1'b0;
        rd_conflict_write_next[u] = 1'b0;
        rd_slot_read_next[2*u] = 1'b0;
        rd_slot_read_next[2*u+1] = beat_read_reg[u];
        rd_slot_port_next[2*u*BANK_PORT_BITS+:BANK_PORT_BITS] = {BANK_PORT_BITS{1'b0}};
        rd_slot_port_next[(2*u+1)*BANK_PORT_BITS+:BANK_PORT_BITS] = {BANK_PORT_BITS{1'b0}};
        beat_read_next[u] = 1'b0;
      end

      // Add the second-beat read on the port kept free for it
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (beat_bank_hit[u*BANKS+bank]) begin
          index = bank * READ_PORTS;
          rd_bank_read_en_next[index] = 1'b1;
          rd_bank_read_row_next[index*ROW_BITS+:ROW_BITS] =
              rd_bank_read_row_next[index*ROW_BITS+:ROW_BITS] |
              rd_src1_tag_reg[u*TAG_BITS+BANK_BITS+:ROW_BITS];
          rd_slot_port_next[(2*u+1)*BANK_PORT_BITS+:BANK_PORT_BITS] =
              rd_slot_port_next[(2*u+1)*BANK_PORT_BITS+:BANK_PORT_BITS] |
              index[BANK_PORT_BITS-1:0];
        end
      end
    end
  end

  // Register the OR of the conflict bits, so that the following-group kill
  // in pyr_repair starts at a flop rather than behind a reduction
  wire rd_conflict_any_next = |{rd_conflict_read_next, rd_conflict_write_next};

  // Control registers
  always @(posedge clk) begin
    if (rst) begin
      rd_valid_reg <= {ISSUE_WIDTH{1'b0}};
      rd_last_reg <= {ISSUE_WIDTH{1'b1}};
      rd_src0_valid_reg <= {ISSUE_WIDTH{1'b0}};
      rd_src1_valid_reg <= {ISSUE_WIDTH{1'b0}};
      rd_dest_valid_reg <= {ISSUE_WIDTH{1'b0}};
      rd_two_beat_reg <= {ISSUE_WIDTH{1'b0}};
      rd_hold_reg <= {ISSUE_WIDTH{1'b0}};
      rd_spec_reg <= {SPEC_WIDTH{1'b0}};
      rd_spec_self_reg <= {SPEC_WIDTH{1'b0}};
      rd_conflict_read_reg <= {ISSUE_WIDTH{1'b0}};
      rd_conflict_write_reg <= {ISSUE_WIDTH{1'b0}};
      rd_conflict_any_reg <= 1'b0;
      rd_bank_read_en_reg <= {BANK_PORTS{1'b0}};
      rd_slot_read_reg <= {OPERANDS{1'b0}};
      beat_read_reg <= {ISSUE_WIDTH{1'b0}};
      bank_busy_reg <= {BANKS{1'b0}};
    end else begin
      rd_valid_reg <= rd_valid_next;
      rd_last_reg <= rd_last_next;
      rd_src0_valid_reg <= rd_src0_valid_next;
      rd_src1_valid_reg <= rd_src1_valid_next;
      rd_dest_valid_reg <= rd_dest_valid_next;
      rd_two_beat_reg <= rd_two_beat_next;
      rd_hold_reg <= rd_hold_next;
      rd_spec_reg <= rd_spec_next;
      rd_spec_self_reg <= rd_spec_self_next;
      rd_conflict_read_reg <= rd_conflict_read_next;
      rd_conflict_write_reg <= rd_conflict_write_next;
      rd_conflict_any_reg <= rd_conflict_any_next;
      rd_bank_read_en_reg <= rd_bank_read_en_next;
      rd_slot_read_reg <= rd_slot_read_next;
      beat_read_reg <= beat_read_next;
      bank_busy_reg <= bank_busy_next & ~beat_lost_write;
    end
  end

  // Payload registers
  always @(posedge clk) begin
    rd_entry_reg <= rd_entry_next;
    rd_thread_reg <= rd_thread_next;
    rd_rob_reg <= rd_rob_next;
    rd_opcode_reg <= rd_opcode_next;
    rd_class_reg <= rd_class_next;
    rd_src0_tag_reg <= rd_src0_tag_next;
    rd_src1_tag_reg <= rd_src1_tag_next;
    rd_dest_tag_reg <= rd_dest_tag_next;
    rd_bank_read_row_reg <= rd_bank_read_row_next;
    rd_slot_port_reg <= rd_slot_port_next;
  end

  assign rd_valid = rd_valid_reg;
  assign rd_last = rd_last_reg;
  assign rd_entry = rd_entry_reg;
  assign rd_thread = rd_thread_reg;
  assign rd_rob = rd_rob_reg;
  assign rd_opcode = rd_opcode_reg;
  assign rd_class = rd_class_reg;
  assign rd_src0_valid = rd_src0_valid_reg;
  assign rd_src0_tag = rd_src0_tag_reg;
  assign rd_src1_valid = rd_src1_valid_reg;
  assign rd_src1_tag = rd_src1_tag_reg;
  assign rd_dest_valid = rd_dest_valid_reg;
  assign rd_dest_tag = rd_dest_tag_reg;
  assign rd_two_beat = rd_two_beat_reg;
  assign rd_hold = rd_hold_reg;
  assign rd_spec_self = rd_spec_self_reg;
  assign rd_conflict_read = rd_conflict_read_reg;
  assign rd_conflict_write = rd_conflict_write_reg;
  assign rd_conflict_any = rd_conflict_any_reg;
  assign rd_bank_read_en = rd_bank_read_en_reg;
  assign rd_bank_read_row = rd_bank_read_row_reg;
  assign rd_slot_read = rd_slot_read_reg;
  assign rd_slot_port = rd_slot_port_reg;

endmodule

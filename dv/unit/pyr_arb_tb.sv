// pyr_arb unit testbench

`define PYR_UNIT_PARAMS \
    .THREADS(THREADS), \
    .PREGS(PREGS), \
    .BANKS(BANKS), \
    .READ_PORTS(READ_PORTS), \
    .WRITE_PORTS(WRITE_PORTS), \
    .ISSUE_WIDTH(ISSUE_WIDTH), \
    .DATA_BITS(DATA_BITS), \
    .IQ_ENTRIES(IQ_ENTRIES), \
    .IQ_THREAD_CAP(IQ_THREAD_CAP), \
    .LAT_ALU(LAT_ALU), \
    .LAT_MUL(LAT_MUL), \
    .LAT_LOAD(LAT_LOAD), \
    .BYPASS_SKIP(BYPASS_SKIP), \
    .READ_SHARE(READ_SHARE), \
    .PORT_CLASSES(PORT_CLASSES), \
    .ROB_BITS(ROB_BITS), \
    .OP_BITS(OP_BITS), \
    .GUARD_KILLS(GUARD_KILLS), \
    .GUARD_WAIT(GUARD_WAIT)

interface pyr_arb_if #(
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
    input logic clk
);

  `include "pyr_defs.vh"

  localparam W = ISSUE_WIDTH;

  logic rst;

  // Issue group
  logic [W-1:0] ar_valid;
  logic [W*ENTRY_BITS-1:0] ar_entry;
  logic [W*THREAD_BITS-1:0] ar_thread;
  logic [W*ROB_BITS-1:0] ar_rob;
  logic [W*OP_BITS-1:0] ar_opcode;
  logic [W*CLASS_BITS-1:0] ar_class;
  logic [W-1:0] ar_src0_valid;
  logic [W*TAG_BITS-1:0] ar_src0_tag;
  logic [W-1:0] ar_src1_valid;
  logic [W*TAG_BITS-1:0] ar_src1_tag;
  logic [W-1:0] ar_dest_valid;
  logic [W*TAG_BITS-1:0] ar_dest_tag;
  logic [W-1:0] ar_two_beat;
  logic [W*SPEC_BITS-1:0] ar_spec;
  logic [W*SPEC_BITS-1:0] ar_spec_self;
  logic [W*W-1:0] ar_older;

  // Repair, bypass and guard
  logic [W-1:0] ar_kill;
  logic [W-1:0] ar_flush;
  logic [W-1:0] rd_kill;
  logic [W-1:0] rd_flush;
  logic [SPEC_BITS-1:0] spec_hit;
  logic [OPERANDS-1:0] ar_skip;
  logic guard_fill_pause;

  // Fill and flush
  logic s_fill_valid;
  logic s_fill_ready;
  logic [THREAD_BITS-1:0] s_fill_thread;
  logic [ROB_BITS-1:0] s_fill_rob;
  logic [TAG_BITS-1:0] s_fill_tag;
  logic [DATA_BITS-1:0] s_fill_data;
  logic s_fill_dest_valid;
  logic s_flush_valid;
  logic [THREAD_BITS-1:0] s_flush_thread;
  logic [ROB_BITS-1:0] s_flush_rob;

  // Read stage
  logic [W-1:0] rd_valid;
  logic [W-1:0] rd_last;
  logic [W*ENTRY_BITS-1:0] rd_entry;
  logic [W*THREAD_BITS-1:0] rd_thread;
  logic [W*ROB_BITS-1:0] rd_rob;
  logic [W*OP_BITS-1:0] rd_opcode;
  logic [W*CLASS_BITS-1:0] rd_class;
  logic [W-1:0] rd_src0_valid;
  logic [W*TAG_BITS-1:0] rd_src0_tag;
  logic [W-1:0] rd_src1_valid;
  logic [W*TAG_BITS-1:0] rd_src1_tag;
  logic [W-1:0] rd_dest_valid;
  logic [W*TAG_BITS-1:0] rd_dest_tag;
  logic [W-1:0] rd_two_beat;
  logic [W-1:0] rd_hold;
  logic [W*SPEC_BITS-1:0] rd_spec_next;
  logic [W*SPEC_BITS-1:0] rd_spec_self;
  logic [W-1:0] rd_conflict_read;
  logic [W-1:0] rd_conflict_write;
  logic rd_conflict_any;
  logic [BANK_PORTS-1:0] rd_bank_read_en;
  logic [BANK_PORTS*ROW_BITS-1:0] rd_bank_read_row;
  logic [OPERANDS-1:0] rd_slot_read;
  logic [OPERANDS*BANK_PORT_BITS-1:0] rd_slot_port;

  // Fill claim
  logic fill_claim_valid;
  logic [THREAD_BITS-1:0] fill_claim_thread;
  logic [ROB_BITS-1:0] fill_claim_rob;
  logic [TAG_BITS-1:0] fill_claim_tag;
  logic [DATA_BITS-1:0] fill_claim_data;
  logic fill_claim_dest_valid;

endinterface

module pyr_arb_tb #(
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
);

  `include "pyr_defs.vh"

  localparam W = ISSUE_WIDTH;

  `include "pyr_unit_rng.svh"
  `include "pyr_arb_model.svh"
  `include "pyr_arb_env.svh"

  logic clk = 1'b0;

  always #5 clk = ~clk;

  pyr_arb_if #(`PYR_UNIT_PARAMS) bus (.clk(clk));

  pyr_arb #(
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
  ) dut (
      .clk(clk),
      .rst(bus.rst),
      .ar_valid(bus.ar_valid),
      .ar_entry(bus.ar_entry),
      .ar_thread(bus.ar_thread),
      .ar_rob(bus.ar_rob),
      .ar_opcode(bus.ar_opcode),
      .ar_class(bus.ar_class),
      .ar_src0_valid(bus.ar_src0_valid),
      .ar_src0_tag(bus.ar_src0_tag),
      .ar_src1_valid(bus.ar_src1_valid),
      .ar_src1_tag(bus.ar_src1_tag),
      .ar_dest_valid(bus.ar_dest_valid),
      .ar_dest_tag(bus.ar_dest_tag),
      .ar_two_beat(bus.ar_two_beat),
      .ar_spec(bus.ar_spec),
      .ar_spec_self(bus.ar_spec_self),
      .ar_older(bus.ar_older),
      .ar_kill(bus.ar_kill),
      .ar_flush(bus.ar_flush),
      .rd_kill(bus.rd_kill),
      .rd_flush(bus.rd_flush),
      .spec_hit(bus.spec_hit),
      .ar_skip(bus.ar_skip),
      .guard_fill_pause(bus.guard_fill_pause),
      .s_fill_valid(bus.s_fill_valid),
      .s_fill_ready(bus.s_fill_ready),
      .s_fill_thread(bus.s_fill_thread),
      .s_fill_rob(bus.s_fill_rob),
      .s_fill_tag(bus.s_fill_tag),
      .s_fill_data(bus.s_fill_data),
      .s_fill_dest_valid(bus.s_fill_dest_valid),
      .s_flush_valid(bus.s_flush_valid),
      .s_flush_thread(bus.s_flush_thread),
      .s_flush_rob(bus.s_flush_rob),
      .rd_valid(bus.rd_valid),
      .rd_last(bus.rd_last),
      .rd_entry(bus.rd_entry),
      .rd_thread(bus.rd_thread),
      .rd_rob(bus.rd_rob),
      .rd_opcode(bus.rd_opcode),
      .rd_class(bus.rd_class),
      .rd_src0_valid(bus.rd_src0_valid),
      .rd_src0_tag(bus.rd_src0_tag),
      .rd_src1_valid(bus.rd_src1_valid),
      .rd_src1_tag(bus.rd_src1_tag),
      .rd_dest_valid(bus.rd_dest_valid),
      .rd_dest_tag(bus.rd_dest_tag),
      .rd_two_beat(bus.rd_two_beat),
      .rd_hold(bus.rd_hold),
      .rd_spec_next(bus.rd_spec_next),
      .rd_spec_self(bus.rd_spec_self),
      .rd_conflict_read(bus.rd_conflict_read),
      .rd_conflict_write(bus.rd_conflict_write),
      .rd_conflict_any(bus.rd_conflict_any),
      .rd_bank_read_en(bus.rd_bank_read_en),
      .rd_bank_read_row(bus.rd_bank_read_row),
      .rd_slot_read(bus.rd_slot_read),
      .rd_slot_port(bus.rd_slot_port),
      .fill_claim_valid(bus.fill_claim_valid),
      .fill_claim_thread(bus.fill_claim_thread),
      .fill_claim_rob(bus.fill_claim_rob),
      .fill_claim_tag(bus.fill_claim_tag),
      .fill_claim_data(bus.fill_claim_data),
      .fill_claim_dest_valid(bus.fill_claim_dest_valid)
  );

  // Bank port checker on the read stage
  pyr_bank_read_chk #(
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
  ) u_read_chk (
      .clk(clk),
      .rst(bus.rst),
      .rd_valid(bus.rd_valid),
      .rd_src0_valid(bus.rd_src0_valid),
      .rd_src0_tag(bus.rd_src0_tag),
      .rd_src1_valid(bus.rd_src1_valid),
      .rd_src1_tag(bus.rd_src1_tag),
      .rd_bank_read_en(bus.rd_bank_read_en),
      .rd_bank_read_row(bus.rd_bank_read_row),
      .rd_slot_read(bus.rd_slot_read),
      .rd_slot_port(bus.rd_slot_port),
      .rd_conflict_read(bus.rd_conflict_read),
      .rd_conflict_write(bus.rd_conflict_write),
      .rd_conflict_any(bus.rd_conflict_any)
  );

  initial begin
    arb_env env;
    bus.rst = 1'b1;
    env = new(bus);
    env.run();
  end

endmodule

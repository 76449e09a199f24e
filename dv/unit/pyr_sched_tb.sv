// pyr_sched unit testbench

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

interface pyr_sched_if #(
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

  // Dispatch and flush
  logic [W-1:0] s_disp_valid;
  logic [THREADS-1:0] s_disp_ready;
  logic [W*THREAD_BITS-1:0] s_disp_thread;
  logic [W*ROB_BITS-1:0] s_disp_rob;
  logic [W*OP_BITS-1:0] s_disp_opcode;
  logic [W*CLASS_BITS-1:0] s_disp_class;
  logic [W-1:0] s_disp_src0_valid;
  logic [W*TAG_BITS-1:0] s_disp_src0_tag;
  logic [W-1:0] s_disp_src0_ready;
  logic [W-1:0] s_disp_src1_valid;
  logic [W*TAG_BITS-1:0] s_disp_src1_tag;
  logic [W-1:0] s_disp_src1_ready;
  logic [W-1:0] s_disp_dest_valid;
  logic [W*TAG_BITS-1:0] s_disp_dest_tag;
  logic s_flush_valid;
  logic [THREAD_BITS-1:0] s_flush_thread;
  logic [ROB_BITS-1:0] s_flush_rob;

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

  // Read stage and repair
  logic [W*ENTRY_BITS-1:0] rd_entry;
  logic [W-1:0] ar_kill;
  logic [W-1:0] rd_kill;
  logic [W-1:0] rd_pass;
  logic [W*WAKE_AGES-1:0] wake_withdraw;
  logic [W*CANCEL_SLOTS-1:0] bcast_cancel;
  logic [SPEC_BITS-1:0] spec_hit;
  logic [SPEC_BITS-1:0] spec_miss;

  // Fill broadcast
  logic fill_bcast_valid;
  logic [TAG_BITS-1:0] fill_bcast_tag;
  logic [THREAD_BITS-1:0] fill_bcast_thread;
  logic [ROB_BITS-1:0] fill_bcast_rob;

  // Binding seen inside the pair
  logic [W*PORT_BITS-1:0] disp_port;

  // Progress guard and events
  logic guard_fill_pause;
  logic guard_active;
  logic [THREADS-1:0] guard_watch_valid;
  logic [THREADS*ENTRY_BITS-1:0] guard_watch_entry;
  logic [COUNT_BITS-1:0] perf_selected;
  logic perf_guard;

endinterface

module pyr_sched_tb #(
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

  // Cycles one guard is active at most
  localparam DRAIN = LAT_MAX - LAT_MIN + TWO_BEAT + 1;
  localparam SPAN = ((DRAIN > 2) ? DRAIN : 2) + 3 + TWO_BEAT;

  `include "pyr_unit_rng.svh"
  `include "pyr_sched_model.svh"
  `include "pyr_sched_env.svh"

  logic clk = 1'b0;

  always #5 clk = ~clk;

  pyr_sched_if #(`PYR_UNIT_PARAMS) bus (.clk(clk));

  // Queue to scheduler
  wire [W*PORT_BITS-1:0] disp_port;

  assign bus.disp_port = disp_port;
  wire [W-1:0] disp_two_beat;
  wire [IQ_ENTRIES-1:0] sel_grant;
  wire [W*SPEC_BITS-1:0] sel_spec;
  wire [W-1:0] disp_write;
  wire [W*ENTRY_BITS-1:0] disp_entry;
  wire [IQ_ENTRIES-1:0] entry_valid;
  wire [IQ_ENTRIES-1:0] entry_waiting;
  wire [IQ_ENTRIES-1:0] entry_flush;
  wire [IQ_ENTRIES*THREAD_BITS-1:0] entry_thread;
  wire [IQ_ENTRIES*ROB_BITS-1:0] entry_rob;
  wire [IQ_ENTRIES*OP_BITS-1:0] entry_opcode;
  wire [IQ_ENTRIES*CLASS_BITS-1:0] entry_class;
  wire [IQ_ENTRIES-1:0] entry_src0_valid;
  wire [IQ_ENTRIES*TAG_BITS-1:0] entry_src0_tag;
  wire [IQ_ENTRIES-1:0] entry_src1_valid;
  wire [IQ_ENTRIES*TAG_BITS-1:0] entry_src1_tag;
  wire [IQ_ENTRIES-1:0] entry_dest_valid;
  wire [IQ_ENTRIES*TAG_BITS-1:0] entry_dest_tag;
  wire [IQ_ENTRIES*PORT_BITS-1:0] entry_port;
  wire [IQ_ENTRIES-1:0] entry_two_beat;
  wire [W*OCCUPANCY_BITS-1:0] port_count;

  pyr_iq #(`PYR_UNIT_PARAMS) u_iq (
      .clk(clk),
      .rst(bus.rst),
      .s_disp_valid(bus.s_disp_valid),
      .s_disp_ready(bus.s_disp_ready),
      .s_disp_thread(bus.s_disp_thread),
      .s_disp_rob(bus.s_disp_rob),
      .s_disp_opcode(bus.s_disp_opcode),
      .s_disp_class(bus.s_disp_class),
      .s_disp_src0_valid(bus.s_disp_src0_valid),
      .s_disp_src0_tag(bus.s_disp_src0_tag),
      .s_disp_src1_valid(bus.s_disp_src1_valid),
      .s_disp_src1_tag(bus.s_disp_src1_tag),
      .s_disp_dest_valid(bus.s_disp_dest_valid),
      .s_disp_dest_tag(bus.s_disp_dest_tag),
      .s_flush_valid(bus.s_flush_valid),
      .s_flush_thread(bus.s_flush_thread),
      .s_flush_rob(bus.s_flush_rob),
      .disp_port(disp_port),
      .disp_two_beat(disp_two_beat),
      .sel_grant(sel_grant),
      .ar_entry(bus.ar_entry),
      .ar_kill(bus.ar_kill),
      .rd_kill(bus.rd_kill),
      .rd_pass(bus.rd_pass),
      .rd_entry(bus.rd_entry),
      .disp_write(disp_write),
      .disp_entry(disp_entry),
      .entry_valid(entry_valid),
      .entry_waiting(entry_waiting),
      .entry_flush(entry_flush),
      .entry_thread(entry_thread),
      .entry_rob(entry_rob),
      .entry_opcode(entry_opcode),
      .entry_class(entry_class),
      .entry_src0_valid(entry_src0_valid),
      .entry_src0_tag(entry_src0_tag),
      .entry_src1_valid(entry_src1_valid),
      .entry_src1_tag(entry_src1_tag),
      .entry_dest_valid(entry_dest_valid),
      .entry_dest_tag(entry_dest_tag),
      .entry_port(entry_port),
      .entry_two_beat(entry_two_beat),
      .port_count(port_count)
  );

  pyr_sched #(`PYR_UNIT_PARAMS) u_sched (
      .clk(clk),
      .rst(bus.rst),
      .s_disp_valid(bus.s_disp_valid),
      .s_disp_thread(bus.s_disp_thread),
      .s_disp_class(bus.s_disp_class),
      .s_disp_src0_valid(bus.s_disp_src0_valid),
      .s_disp_src0_tag(bus.s_disp_src0_tag),
      .s_disp_src0_ready(bus.s_disp_src0_ready),
      .s_disp_src1_valid(bus.s_disp_src1_valid),
      .s_disp_src1_tag(bus.s_disp_src1_tag),
      .s_disp_src1_ready(bus.s_disp_src1_ready),
      .s_disp_dest_valid(bus.s_disp_dest_valid),
      .s_disp_dest_tag(bus.s_disp_dest_tag),
      .s_flush_valid(bus.s_flush_valid),
      .s_flush_thread(bus.s_flush_thread),
      .s_flush_rob(bus.s_flush_rob),
      .disp_write(disp_write),
      .disp_entry(disp_entry),
      .entry_valid(entry_valid),
      .entry_waiting(entry_waiting),
      .entry_flush(entry_flush),
      .entry_thread(entry_thread),
      .entry_rob(entry_rob),
      .entry_opcode(entry_opcode),
      .entry_class(entry_class),
      .entry_src0_valid(entry_src0_valid),
      .entry_src0_tag(entry_src0_tag),
      .entry_src1_valid(entry_src1_valid),
      .entry_src1_tag(entry_src1_tag),
      .entry_dest_valid(entry_dest_valid),
      .entry_dest_tag(entry_dest_tag),
      .entry_port(entry_port),
      .entry_two_beat(entry_two_beat),
      .port_count(port_count),
      .disp_port(disp_port),
      .disp_two_beat(disp_two_beat),
      .sel_grant(sel_grant),
      .sel_spec(sel_spec),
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
      .rd_entry(bus.rd_entry),
      .ar_kill(bus.ar_kill),
      .rd_kill(bus.rd_kill),
      .rd_pass(bus.rd_pass),
      .wake_withdraw(bus.wake_withdraw),
      .bcast_cancel(bus.bcast_cancel),
      .spec_hit(bus.spec_hit),
      .spec_miss(bus.spec_miss),
      .fill_bcast_valid(bus.fill_bcast_valid),
      .fill_bcast_tag(bus.fill_bcast_tag),
      .fill_bcast_thread(bus.fill_bcast_thread),
      .fill_bcast_rob(bus.fill_bcast_rob),
      .guard_fill_pause(bus.guard_fill_pause),
      .guard_active(bus.guard_active),
      .guard_watch_valid(bus.guard_watch_valid),
      .guard_watch_entry(bus.guard_watch_entry),
      .perf_selected(bus.perf_selected),
      .perf_guard(bus.perf_guard)
  );

  // Progress bound of the watched micro-ops
  pyr_progress_chk #(`PYR_UNIT_PARAMS) u_progress_chk (
      .clk(clk),
      .rst(bus.rst),
      .guard_watch_valid(bus.guard_watch_valid),
      .guard_watch_entry(bus.guard_watch_entry),
      .perf_guard(bus.perf_guard),
      .entry_valid(entry_valid),
      .entry_flush(entry_flush),
      .rd_pass(bus.rd_pass),
      .rd_entry(bus.rd_entry)
  );

  initial begin
    sched_env env;
    bus.rst = 1'b1;
    env = new(bus);
    env.run();
  end

endmodule

// Pyracantha-RF top level

module pyr_top #(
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

    // Dispatch
    input wire [ISSUE_WIDTH-1:0] s_disp_valid,
    output wire [THREADS-1:0] s_disp_ready,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] s_disp_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] s_disp_rob,
    input wire [ISSUE_WIDTH*OP_BITS-1:0] s_disp_opcode,
    input wire [ISSUE_WIDTH*2-1:0] s_disp_class,
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src0_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_ready,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src1_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_ready,
    input wire [ISSUE_WIDTH-1:0] s_disp_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_dest_tag,

    // Issue ports
    output wire [ISSUE_WIDTH-1:0] m_issue_valid,
    output wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] m_issue_thread,
    output wire [ISSUE_WIDTH*ROB_BITS-1:0] m_issue_rob,
    output wire [ISSUE_WIDTH*OP_BITS-1:0] m_issue_opcode,
    output wire [ISSUE_WIDTH*2-1:0] m_issue_class,
    output wire [ISSUE_WIDTH-1:0] m_issue_dest_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] m_issue_dest_tag,
    output wire [ISSUE_WIDTH*DATA_BITS-1:0] m_issue_operand0,
    output wire [ISSUE_WIDTH*DATA_BITS-1:0] m_issue_operand1,

    // Results
    input wire [ISSUE_WIDTH-1:0] s_result_valid,
    input wire [ISSUE_WIDTH*DATA_BITS-1:0] s_result_data,

    // Load resolution, one lane per load port
    input wire [pyr_load_ports(PORT_CLASSES)-1:0] s_ldres_valid,
    input wire [pyr_load_ports(PORT_CLASSES)-1:0] s_ldres_hit,

    // Fill
    input wire s_fill_valid,
    output wire s_fill_ready,
    input wire [pyr_index_bits(THREADS)-1:0] s_fill_thread,
    input wire [ROB_BITS-1:0] s_fill_rob,
    input wire s_fill_dest_valid,
    input wire [$clog2(PREGS)-1:0] s_fill_tag,
    input wire [DATA_BITS-1:0] s_fill_data,

    // Flush
    input wire s_flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Completion
    output wire [2*ISSUE_WIDTH:0] m_cmpl_valid,
    output wire [(2*ISSUE_WIDTH+1)*pyr_index_bits(THREADS)-1:0] m_cmpl_thread,
    output wire [(2*ISSUE_WIDTH+1)*ROB_BITS-1:0] m_cmpl_rob,

    // Performance events
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_selected,
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_read,
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_write,
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_group,
    output wire [$clog2(2*ISSUE_WIDTH+1)-1:0] perf_kill_miss,
    output wire perf_guard
);

  `include "pyr_defs.vh"

  // Test a value for a power of two
  function is_power_of_two;
    input integer value;
    begin
      is_power_of_two = (value > 0) && ((value & (value - 1)) == 0);
    end
  endfunction

  // Test every port mask for at least one class
  function masks_nonzero;
    input [MASK_BITS*ISSUE_WIDTH-1:0] classes;
    integer p;
    begin
      masks_nonzero = 1'b1;
      for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
        if (classes[p*MASK_BITS+:MASK_BITS] == {MASK_BITS{1'b0}}) begin
          masks_nonzero = 1'b0;
        end
      end
    end
  endfunction

  // Collect the classes carried by any port
  function [MASK_BITS-1:0] classes_carried;
    input [MASK_BITS*ISSUE_WIDTH-1:0] classes;
    integer p;
    begin
      classes_carried = {MASK_BITS{1'b0}};
      for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
        classes_carried = classes_carried | classes[p*MASK_BITS+:MASK_BITS];
      end
    end
  endfunction

  // Stop elaboration on an illegal parameter. Each failing rule instantiates
  // a module that does not exist, named after the rule, because Verilog-2005
  // has no elaboration-time error that every tool reports.
  generate
    if (THREADS < 1 || THREADS > 8) begin : g_check_threads
      pyr_top_threads_must_be_1_to_8 check ();
    end
    if (PREGS < 128 || PREGS > 512 || !is_power_of_two(PREGS)) begin : g_check_pregs
      pyr_top_pregs_must_be_power_of_two_128_to_512 check ();
    end
    if (BANKS < 2 || BANKS > 32 || !is_power_of_two(BANKS)) begin : g_check_banks
      pyr_top_banks_must_be_power_of_two_2_to_32 check ();
    end
    if (PREGS < 2 * BANKS) begin : g_check_rows
      pyr_top_banks_must_hold_two_registers_each check ();
    end
    if (READ_PORTS < 1 || READ_PORTS > 4) begin : g_check_read_ports
      pyr_top_read_ports_must_be_1_to_4 check ();
    end
    if (WRITE_PORTS < 1 || WRITE_PORTS > 2) begin : g_check_write_ports
      pyr_top_write_ports_must_be_1_or_2 check ();
    end
    if (ISSUE_WIDTH < 2 || ISSUE_WIDTH > 8) begin : g_check_issue_width
      pyr_top_issue_width_must_be_2_to_8 check ();
    end
    if (DATA_BITS != 32 && DATA_BITS != 64) begin : g_check_data_bits
      pyr_top_data_bits_must_be_32_or_64 check ();
    end
    if (IQ_ENTRIES < 8 || IQ_ENTRIES > 64 || !is_power_of_two(
            IQ_ENTRIES
        )) begin : g_check_iq_entries
      pyr_top_iq_entries_must_be_power_of_two_8_to_64 check ();
    end
    if (IQ_THREAD_CAP < ISSUE_WIDTH || IQ_THREAD_CAP > IQ_ENTRIES) begin : g_check_iq_thread_cap
      pyr_top_iq_thread_cap_must_be_issue_width_to_iq_entries check ();
    end
    if (LAT_ALU < 1 || LAT_ALU > 6) begin : g_check_lat_alu
      pyr_top_lat_alu_must_be_1_to_6 check ();
    end
    if (LAT_MUL < 1 || LAT_MUL > 6) begin : g_check_lat_mul
      pyr_top_lat_mul_must_be_1_to_6 check ();
    end
    if (LAT_LOAD < 3 || LAT_LOAD > 6) begin : g_check_lat_load
      pyr_top_lat_load_must_be_3_to_6 check ();
    end
    if (BYPASS_SKIP != 0 && BYPASS_SKIP != 1) begin : g_check_bypass_skip
      pyr_top_bypass_skip_must_be_0_or_1 check ();
    end
    if (READ_SHARE != 0 && READ_SHARE != 1) begin : g_check_read_share
      pyr_top_read_share_must_be_0_or_1 check ();
    end
    if (!masks_nonzero(PORT_CLASSES)) begin : g_check_port_masks
      pyr_top_every_port_mask_must_be_nonzero check ();
    end
    if (classes_carried(PORT_CLASSES) != {MASK_BITS{1'b1}}) begin : g_check_port_classes
      pyr_top_every_class_must_have_a_port check ();
    end
    if (ROB_BITS < 2 || ROB_BITS > 16) begin : g_check_rob_bits
      pyr_top_rob_bits_must_be_2_to_16 check ();
    end
    if (OP_BITS < 1 || OP_BITS > 32) begin : g_check_op_bits
      pyr_top_op_bits_must_be_1_to_32 check ();
    end
    if (GUARD_KILLS < 1 || GUARD_KILLS > 15) begin : g_check_guard_kills
      pyr_top_guard_kills_must_be_1_to_15 check ();
    end
    if (GUARD_WAIT < 16 || GUARD_WAIT > 255) begin : g_check_guard_wait
      pyr_top_guard_wait_must_be_16_to_255 check ();
    end
  endgenerate

  // Queue entries
  wire [ISSUE_WIDTH-1:0] disp_write;
  wire [ISSUE_WIDTH*ENTRY_BITS-1:0] disp_entry;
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
  wire [ISSUE_WIDTH*OCCUPANCY_BITS-1:0] port_count;

  // Binding and select
  wire [ISSUE_WIDTH*PORT_BITS-1:0] disp_port;
  wire [ISSUE_WIDTH-1:0] disp_two_beat;
  wire [IQ_ENTRIES-1:0] sel_grant;
  wire [ISSUE_WIDTH*SPEC_BITS-1:0] sel_spec;

  // Issue group
  wire [ISSUE_WIDTH-1:0] ar_valid;
  wire [ISSUE_WIDTH*ENTRY_BITS-1:0] ar_entry;
  wire [ISSUE_WIDTH*THREAD_BITS-1:0] ar_thread;
  wire [ISSUE_WIDTH*ROB_BITS-1:0] ar_rob;
  wire [ISSUE_WIDTH*OP_BITS-1:0] ar_opcode;
  wire [ISSUE_WIDTH*CLASS_BITS-1:0] ar_class;
  wire [ISSUE_WIDTH-1:0] ar_src0_valid;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] ar_src0_tag;
  wire [ISSUE_WIDTH-1:0] ar_src1_valid;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] ar_src1_tag;
  wire [ISSUE_WIDTH-1:0] ar_dest_valid;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] ar_dest_tag;
  wire [ISSUE_WIDTH-1:0] ar_two_beat;
  wire [ISSUE_WIDTH*SPEC_BITS-1:0] ar_spec;
  wire [ISSUE_WIDTH*SPEC_BITS-1:0] ar_spec_self;
  wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] ar_older;

  // Read stage
  wire [ISSUE_WIDTH-1:0] rd_valid;
  wire [ISSUE_WIDTH-1:0] rd_last;
  wire [ISSUE_WIDTH*ENTRY_BITS-1:0] rd_entry;
  wire [ISSUE_WIDTH*THREAD_BITS-1:0] rd_thread;
  wire [ISSUE_WIDTH*ROB_BITS-1:0] rd_rob;
  wire [ISSUE_WIDTH*OP_BITS-1:0] rd_opcode;
  wire [ISSUE_WIDTH*CLASS_BITS-1:0] rd_class;
  wire [ISSUE_WIDTH-1:0] rd_src0_valid;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] rd_src0_tag;
  wire [ISSUE_WIDTH-1:0] rd_src1_valid;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] rd_src1_tag;
  wire [ISSUE_WIDTH-1:0] rd_dest_valid;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] rd_dest_tag;
  wire [ISSUE_WIDTH-1:0] rd_two_beat;
  wire [ISSUE_WIDTH-1:0] rd_hold;
  wire [ISSUE_WIDTH*SPEC_BITS-1:0] rd_spec_next;
  wire [ISSUE_WIDTH*SPEC_BITS-1:0] rd_spec_self;
  wire [ISSUE_WIDTH-1:0] rd_conflict_read;
  wire [ISSUE_WIDTH-1:0] rd_conflict_write;
  wire rd_conflict_any;
  wire [BANK_PORTS-1:0] rd_bank_read_en;
  wire [BANK_PORTS*ROW_BITS-1:0] rd_bank_read_row;
  wire [OPERANDS-1:0] rd_slot_read;
  wire [OPERANDS*BANK_PORT_BITS-1:0] rd_slot_port;

  // Repair
  wire [ISSUE_WIDTH-1:0] ar_dropped;
  wire [ISSUE_WIDTH-1:0] ar_kill;
  wire [ISSUE_WIDTH-1:0] ar_flush;
  wire [ISSUE_WIDTH-1:0] rd_kill;
  wire [ISSUE_WIDTH-1:0] rd_flush;
  wire [ISSUE_WIDTH-1:0] rd_pass;
  wire [ISSUE_WIDTH*WAKE_AGES-1:0] wake_withdraw;
  wire [ISSUE_WIDTH*CANCEL_SLOTS-1:0] bcast_cancel;
  wire [SPEC_BITS-1:0] spec_hit;
  wire [SPEC_BITS-1:0] spec_miss;

  // Bypass, fills and writes
  wire [OPERANDS-1:0] ar_skip;
  wire fill_bcast_valid;
  wire [TAG_BITS-1:0] fill_bcast_tag;
  wire [THREAD_BITS-1:0] fill_bcast_thread;
  wire [ROB_BITS-1:0] fill_bcast_rob;
  wire fill_claim_valid;
  wire [THREAD_BITS-1:0] fill_claim_thread;
  wire [ROB_BITS-1:0] fill_claim_rob;
  wire [TAG_BITS-1:0] fill_claim_tag;
  wire [DATA_BITS-1:0] fill_claim_data;
  wire fill_claim_dest_valid;
  wire [COMPLETION_LANES-1:0] wr_due;
  wire [COMPLETION_LANES-1:0] wr_valid;
  wire [COMPLETION_LANES*TAG_BITS-1:0] wr_tag;
  wire [COMPLETION_LANES*DATA_BITS-1:0] wr_data;
  wire [OPERANDS*DATA_BITS-1:0] slot_data;

  // Progress guard
  wire guard_fill_pause;
  wire guard_active;
  wire [THREADS-1:0] guard_watch_valid;
  wire [THREADS*ENTRY_BITS-1:0] guard_watch_entry;

  pyr_iq #(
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
  ) u_iq (
      .clk(clk),
      .rst(rst),
      .s_disp_valid(s_disp_valid),
      .s_disp_ready(s_disp_ready),
      .s_disp_thread(s_disp_thread),
      .s_disp_rob(s_disp_rob),
      .s_disp_opcode(s_disp_opcode),
      .s_disp_class(s_disp_class),
      .s_disp_src0_valid(s_disp_src0_valid),
      .s_disp_src0_tag(s_disp_src0_tag),
      .s_disp_src1_valid(s_disp_src1_valid),
      .s_disp_src1_tag(s_disp_src1_tag),
      .s_disp_dest_valid(s_disp_dest_valid),
      .s_disp_dest_tag(s_disp_dest_tag),
      .s_flush_valid(s_flush_valid),
      .s_flush_thread(s_flush_thread),
      .s_flush_rob(s_flush_rob),
      .disp_port(disp_port),
      .disp_two_beat(disp_two_beat),
      .sel_grant(sel_grant),
      .ar_entry(ar_entry),
      .ar_kill(ar_kill),
      .rd_kill(rd_kill),
      .rd_pass(rd_pass),
      .rd_entry(rd_entry),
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

  pyr_sched #(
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
  ) u_sched (
      .clk(clk),
      .rst(rst),
      .s_disp_valid(s_disp_valid),
      .s_disp_thread(s_disp_thread),
      .s_disp_class(s_disp_class),
      .s_disp_src0_valid(s_disp_src0_valid),
      .s_disp_src0_tag(s_disp_src0_tag),
      .s_disp_src0_ready(s_disp_src0_ready),
      .s_disp_src1_valid(s_disp_src1_valid),
      .s_disp_src1_tag(s_disp_src1_tag),
      .s_disp_src1_ready(s_disp_src1_ready),
      .s_disp_dest_valid(s_disp_dest_valid),
      .s_disp_dest_tag(s_disp_dest_tag),
      .s_flush_valid(s_flush_valid),
      .s_flush_thread(s_flush_thread),
      .s_flush_rob(s_flush_rob),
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
      .ar_valid(ar_valid),
      .ar_entry(ar_entry),
      .ar_thread(ar_thread),
      .ar_rob(ar_rob),
      .ar_opcode(ar_opcode),
      .ar_class(ar_class),
      .ar_src0_valid(ar_src0_valid),
      .ar_src0_tag(ar_src0_tag),
      .ar_src1_valid(ar_src1_valid),
      .ar_src1_tag(ar_src1_tag),
      .ar_dest_valid(ar_dest_valid),
      .ar_dest_tag(ar_dest_tag),
      .ar_two_beat(ar_two_beat),
      .ar_spec(ar_spec),
      .ar_spec_self(ar_spec_self),
      .ar_older(ar_older),
      .ar_dropped(ar_dropped),
      .rd_entry(rd_entry),
      .ar_kill(ar_kill),
      .rd_kill(rd_kill),
      .rd_pass(rd_pass),
      .wake_withdraw(wake_withdraw),
      .bcast_cancel(bcast_cancel),
      .spec_hit(spec_hit),
      .spec_miss(spec_miss),
      .fill_bcast_valid(fill_bcast_valid),
      .fill_bcast_tag(fill_bcast_tag),
      .fill_bcast_thread(fill_bcast_thread),
      .fill_bcast_rob(fill_bcast_rob),
      .guard_fill_pause(guard_fill_pause),
      .guard_active(guard_active),
      .guard_watch_valid(guard_watch_valid),
      .guard_watch_entry(guard_watch_entry),
      .perf_selected(perf_selected),
      .perf_guard(perf_guard)
  );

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
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .ar_valid(ar_valid),
      .ar_entry(ar_entry),
      .ar_thread(ar_thread),
      .ar_rob(ar_rob),
      .ar_opcode(ar_opcode),
      .ar_class(ar_class),
      .ar_src0_valid(ar_src0_valid),
      .ar_src0_tag(ar_src0_tag),
      .ar_src1_valid(ar_src1_valid),
      .ar_src1_tag(ar_src1_tag),
      .ar_dest_valid(ar_dest_valid),
      .ar_dest_tag(ar_dest_tag),
      .ar_two_beat(ar_two_beat),
      .ar_spec(ar_spec),
      .ar_spec_self(ar_spec_self),
      .ar_older(ar_older),
      .ar_kill(ar_kill),
      .ar_flush(ar_flush),
      .rd_kill(rd_kill),
      .rd_flush(rd_flush),
      .spec_hit(spec_hit),
      .ar_skip(ar_skip),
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
      .rd_valid(rd_valid),
      .rd_last(rd_last),
      .rd_entry(rd_entry),
      .rd_thread(rd_thread),
      .rd_rob(rd_rob),
      .rd_opcode(rd_opcode),
      .rd_class(rd_class),
      .rd_src0_valid(rd_src0_valid),
      .rd_src0_tag(rd_src0_tag),
      .rd_src1_valid(rd_src1_valid),
      .rd_src1_tag(rd_src1_tag),
      .rd_dest_valid(rd_dest_valid),
      .rd_dest_tag(rd_dest_tag),
      .rd_two_beat(rd_two_beat),
      .rd_hold(rd_hold),
      .rd_spec_next(rd_spec_next),
      .rd_spec_self(rd_spec_self),
      .rd_conflict_read(rd_conflict_read),
      .rd_conflict_write(rd_conflict_write),
      .rd_conflict_any(rd_conflict_any),
      .rd_bank_read_en(rd_bank_read_en),
      .rd_bank_read_row(rd_bank_read_row),
      .rd_slot_read(rd_slot_read),
      .rd_slot_port(rd_slot_port),
      .fill_claim_valid(fill_claim_valid),
      .fill_claim_thread(fill_claim_thread),
      .fill_claim_rob(fill_claim_rob),
      .fill_claim_tag(fill_claim_tag),
      .fill_claim_data(fill_claim_data),
      .fill_claim_dest_valid(fill_claim_dest_valid)
  );

  pyr_repair #(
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
  ) u_repair (
      .clk(clk),
      .rst(rst),
      .ar_valid(ar_valid),
      .ar_thread(ar_thread),
      .ar_rob(ar_rob),
      .ar_class(ar_class),
      .ar_dest_valid(ar_dest_valid),
      .ar_two_beat(ar_two_beat),
      .ar_dropped(ar_dropped),
      .sel_spec(sel_spec),
      .rd_valid(rd_valid),
      .rd_last(rd_last),
      .rd_thread(rd_thread),
      .rd_rob(rd_rob),
      .rd_class(rd_class),
      .rd_dest_valid(rd_dest_valid),
      .rd_two_beat(rd_two_beat),
      .rd_spec_next(rd_spec_next),
      .rd_spec_self(rd_spec_self),
      .rd_conflict_read(rd_conflict_read),
      .rd_conflict_write(rd_conflict_write),
      .rd_conflict_any(rd_conflict_any),
      .s_ldres_valid(s_ldres_valid),
      .s_ldres_hit(s_ldres_hit),
      .s_flush_valid(s_flush_valid),
      .s_flush_thread(s_flush_thread),
      .s_flush_rob(s_flush_rob),
      .ar_kill(ar_kill),
      .ar_flush(ar_flush),
      .rd_kill(rd_kill),
      .rd_flush(rd_flush),
      .rd_pass(rd_pass),
      .wake_withdraw(wake_withdraw),
      .bcast_cancel(bcast_cancel),
      .spec_hit(spec_hit),
      .spec_miss(spec_miss),
      .perf_kill_read(perf_kill_read),
      .perf_kill_write(perf_kill_write),
      .perf_kill_group(perf_kill_group),
      .perf_kill_miss(perf_kill_miss)
  );

  pyr_byp #(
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
  ) u_byp (
      .clk(clk),
      .rst(rst),
      .ar_src0_valid(ar_src0_valid),
      .ar_src0_tag(ar_src0_tag),
      .ar_src1_valid(ar_src1_valid),
      .ar_src1_tag(ar_src1_tag),
      .ar_two_beat(ar_two_beat),
      .rd_valid(rd_valid),
      .rd_last(rd_last),
      .rd_thread(rd_thread),
      .rd_rob(rd_rob),
      .rd_opcode(rd_opcode),
      .rd_class(rd_class),
      .rd_src0_valid(rd_src0_valid),
      .rd_src0_tag(rd_src0_tag),
      .rd_src1_valid(rd_src1_valid),
      .rd_src1_tag(rd_src1_tag),
      .rd_dest_valid(rd_dest_valid),
      .rd_dest_tag(rd_dest_tag),
      .rd_hold(rd_hold),
      .rd_spec_self(rd_spec_self),
      .rd_slot_read(rd_slot_read),
      .rd_pass(rd_pass),
      .rd_flush(rd_flush),
      .spec_miss(spec_miss),
      .slot_data(slot_data),
      .fill_claim_valid(fill_claim_valid),
      .fill_claim_dest_valid(fill_claim_dest_valid),
      .fill_claim_thread(fill_claim_thread),
      .fill_claim_rob(fill_claim_rob),
      .fill_claim_tag(fill_claim_tag),
      .fill_claim_data(fill_claim_data),
      .s_result_valid(s_result_valid),
      .s_result_data(s_result_data),
      .s_flush_valid(s_flush_valid),
      .s_flush_thread(s_flush_thread),
      .s_flush_rob(s_flush_rob),
      .m_issue_valid(m_issue_valid),
      .m_issue_thread(m_issue_thread),
      .m_issue_rob(m_issue_rob),
      .m_issue_opcode(m_issue_opcode),
      .m_issue_class(m_issue_class),
      .m_issue_dest_valid(m_issue_dest_valid),
      .m_issue_dest_tag(m_issue_dest_tag),
      .m_issue_operand0(m_issue_operand0),
      .m_issue_operand1(m_issue_operand1),
      .ar_skip(ar_skip),
      .fill_bcast_valid(fill_bcast_valid),
      .fill_bcast_tag(fill_bcast_tag),
      .fill_bcast_thread(fill_bcast_thread),
      .fill_bcast_rob(fill_bcast_rob),
      .wr_due(wr_due),
      .wr_valid(wr_valid),
      .wr_tag(wr_tag),
      .wr_data(wr_data),
      .m_cmpl_valid(m_cmpl_valid),
      .m_cmpl_thread(m_cmpl_thread),
      .m_cmpl_rob(m_cmpl_rob)
  );

  pyr_prf #(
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
  ) u_prf (
      .clk(clk),
      .rd_bank_read_en(rd_bank_read_en),
      .rd_bank_read_row(rd_bank_read_row),
      .rd_slot_port(rd_slot_port),
      .slot_data(slot_data),
      .wr_due(wr_due),
      .wr_valid(wr_valid),
      .wr_tag(wr_tag),
      .wr_data(wr_data)
  );

endmodule

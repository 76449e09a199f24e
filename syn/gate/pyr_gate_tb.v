// Gate-level testbench of the synthesized netlist

`timescale 1ns / 10ps

module pyr_gate_tb;

  // Defaults of pyr_top, overridden to match the netlist
  parameter THREADS = 4;
  parameter PREGS = 512;
  parameter ISSUE_WIDTH = 8;
  parameter DATA_BITS = 64;
  parameter ROB_BITS = 8;
  parameter OP_BITS = 8;
  parameter LAT_ALU = 1;
  parameter LAT_MUL = 3;
  parameter LAT_LOAD = 4;
  parameter [3*ISSUE_WIDTH-1:0] PORT_CLASSES = 24'o44211111;

  localparam W = ISSUE_WIDTH;
  localparam THREAD_BITS = (THREADS > 1) ? $clog2(THREADS) : 1;
  localparam TAG_BITS = $clog2(PREGS);
  localparam LANES = 2 * W + 1;
  localparam COUNT_BITS = $clog2(W + 1);
  localparam CLASS_ALU = 0;
  localparam CLASS_MUL = 1;
  localparam CLASS_LOAD = 2;
  localparam RESET_CYCLES = 5;
  localparam IDLE_CYCLES = 40;
  localparam TIMEOUT = 600;
  localparam UOPS = 13;
  localparam IN_FLIGHT = (1 << (ROB_BITS - 1)) - 1;
  localparam SLOTS = 16;

  // Count the load ports
  function integer load_ports;
    input [3*ISSUE_WIDTH-1:0] classes;
    integer p;
    begin
      load_ports = 0;
      for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
        load_ports = load_ports + classes[3*p+CLASS_LOAD];
      end
    end
  endfunction

  localparam LOADS = load_ports(PORT_CLASSES);

  reg clk;
  reg rst;

  reg [W-1:0] s_disp_valid;
  wire [THREADS-1:0] s_disp_ready;
  reg [W*THREAD_BITS-1:0] s_disp_thread;
  reg [W*ROB_BITS-1:0] s_disp_rob;
  reg [W*OP_BITS-1:0] s_disp_opcode;
  reg [W*2-1:0] s_disp_class;
  reg [W-1:0] s_disp_src0_valid;
  reg [W*TAG_BITS-1:0] s_disp_src0_tag;
  reg [W-1:0] s_disp_src0_ready;
  reg [W-1:0] s_disp_src1_valid;
  reg [W*TAG_BITS-1:0] s_disp_src1_tag;
  reg [W-1:0] s_disp_src1_ready;
  reg [W-1:0] s_disp_dest_valid;
  reg [W*TAG_BITS-1:0] s_disp_dest_tag;

  wire [W-1:0] m_issue_valid;
  wire [W*THREAD_BITS-1:0] m_issue_thread;
  wire [W*ROB_BITS-1:0] m_issue_rob;
  wire [W*OP_BITS-1:0] m_issue_opcode;
  wire [W*2-1:0] m_issue_class;
  wire [W-1:0] m_issue_dest_valid;
  wire [W*TAG_BITS-1:0] m_issue_dest_tag;
  wire [W*DATA_BITS-1:0] m_issue_operand0;
  wire [W*DATA_BITS-1:0] m_issue_operand1;

  reg [W-1:0] s_result_valid;
  reg [W*DATA_BITS-1:0] s_result_data;
  reg [LOADS-1:0] s_ldres_valid;
  reg [LOADS-1:0] s_ldres_hit;

  reg s_fill_valid;
  wire s_fill_ready;
  reg [THREAD_BITS-1:0] s_fill_thread;
  reg [ROB_BITS-1:0] s_fill_rob;
  reg s_fill_dest_valid;
  reg [TAG_BITS-1:0] s_fill_tag;
  reg [DATA_BITS-1:0] s_fill_data;

  reg s_flush_valid;
  reg [THREAD_BITS-1:0] s_flush_thread;
  reg [ROB_BITS-1:0] s_flush_rob;

  wire [LANES-1:0] m_cmpl_valid;
  wire [LANES*THREAD_BITS-1:0] m_cmpl_thread;
  wire [LANES*ROB_BITS-1:0] m_cmpl_rob;

  wire [COUNT_BITS-1:0] perf_selected;
  wire [COUNT_BITS-1:0] perf_kill_read;
  wire [COUNT_BITS-1:0] perf_kill_write;
  wire [COUNT_BITS-1:0] perf_kill_group;
  wire [COUNT_BITS:0] perf_kill_miss;
  wire perf_guard;

  pyr_top dut (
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
      .s_disp_src0_ready(s_disp_src0_ready),
      .s_disp_src1_valid(s_disp_src1_valid),
      .s_disp_src1_tag(s_disp_src1_tag),
      .s_disp_src1_ready(s_disp_src1_ready),
      .s_disp_dest_valid(s_disp_dest_valid),
      .s_disp_dest_tag(s_disp_dest_tag),
      .m_issue_valid(m_issue_valid),
      .m_issue_thread(m_issue_thread),
      .m_issue_rob(m_issue_rob),
      .m_issue_opcode(m_issue_opcode),
      .m_issue_class(m_issue_class),
      .m_issue_dest_valid(m_issue_dest_valid),
      .m_issue_dest_tag(m_issue_dest_tag),
      .m_issue_operand0(m_issue_operand0),
      .m_issue_operand1(m_issue_operand1),
      .s_result_valid(s_result_valid),
      .s_result_data(s_result_data),
      .s_ldres_valid(s_ldres_valid),
      .s_ldres_hit(s_ldres_hit),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_thread(s_fill_thread),
      .s_fill_rob(s_fill_rob),
      .s_fill_dest_valid(s_fill_dest_valid),
      .s_fill_tag(s_fill_tag),
      .s_fill_data(s_fill_data),
      .s_flush_valid(s_flush_valid),
      .s_flush_thread(s_flush_thread),
      .s_flush_rob(s_flush_rob),
      .m_cmpl_valid(m_cmpl_valid),
      .m_cmpl_thread(m_cmpl_thread),
      .m_cmpl_rob(m_cmpl_rob),
      .perf_selected(perf_selected),
      .perf_kill_read(perf_kill_read),
      .perf_kill_write(perf_kill_write),
      .perf_kill_group(perf_kill_group),
      .perf_kill_miss(perf_kill_miss),
      .perf_guard(perf_guard)
  );

  // Program
  // Thread 0 is a chain through the ALU, the multiplier, a two-beat read and
  // a load hit. Thread 1 waits on a load miss, is flushed behind its first
  // dependent and dispatches again afterwards.
  reg [THREAD_BITS-1:0] uop_thread[0:UOPS-1];
  reg [ROB_BITS-1:0] uop_rob[0:UOPS-1];
  reg [1:0] uop_class[0:UOPS-1];
  reg [OP_BITS-1:0] uop_opcode[0:UOPS-1];
  integer uop_src0[0:UOPS-1];
  integer uop_src1[0:UOPS-1];
  reg [TAG_BITS-1:0] uop_dest[0:UOPS-1];
  reg uop_hit[0:UOPS-1];
  reg uop_after_flush[0:UOPS-1];
  reg uop_flushed[0:UOPS-1];
  reg [DATA_BITS-1:0] uop_value[0:UOPS-1];

  reg dispatched[0:UOPS-1];
  reg removed[0:UOPS-1];
  reg issued[0:UOPS-1];
  integer issue_port[0:UOPS-1];
  integer issue_cycle[0:UOPS-1];
  reg completed[0:UOPS-1];

  reg result_due_valid[0:W*SLOTS-1];
  reg [DATA_BITS-1:0] result_due_data[0:W*SLOTS-1];
  reg ldres_due_valid[0:LOADS*SLOTS-1];
  reg ldres_due_hit[0:LOADS*SLOTS-1];

  integer errors;
  integer cycle;
  integer next_uop;
  integer flush_cycle;
  integer fill_uop;
  integer fill_cycle;
  reg flush_done;
  reg fill_taken;
  reg [8*16-1:0] test_name;

  // Add one micro-op
  task add_uop;
    input integer index;
    input integer thread;
    input integer rob;
    input integer class;
    input integer opcode;
    input integer src0;
    input integer src1;
    input integer dest;
    input hit;
    input after_flush;
    input flushed;
    begin
      uop_thread[index] = thread;
      uop_rob[index] = rob;
      uop_class[index] = class;
      uop_opcode[index] = opcode;
      uop_src0[index] = src0;
      uop_src1[index] = src1;
      uop_dest[index] = dest;
      uop_hit[index] = hit;
      uop_after_flush[index] = after_flush;
      uop_flushed[index] = flushed;
    end
  endtask

  // Compute the expected value of a micro-op from its sources
  // This is the testbench's own execution model, so every operand and result
  // is known before the netlist runs.
  function [DATA_BITS-1:0] uop_result;
    input integer index;
    reg [DATA_BITS-1:0] a;
    reg [DATA_BITS-1:0] b;
    begin
      a = (uop_src0[index] >= 0) ? uop_value[uop_src0[index]] : 0;
      b = (uop_src1[index] >= 0) ? uop_value[uop_src1[index]] : 0;
      case (uop_class[index])
        CLASS_ALU: uop_result = a + (b ^ 32'h5a5a_0f0f) + 32'h0101_0101 * uop_opcode[index];
        CLASS_MUL: uop_result = a * (b | 1) + uop_opcode[index];
        default: uop_result = 32'hc0de_0000 | (uop_thread[index] << 8) | uop_rob[index];
      endcase
    end
  endfunction

  initial begin : build_program
    integer i;
    // index thread rob class opcode src0 src1 dest hit after_flush flushed
    add_uop(0, 0, 0, CLASS_ALU, 1, -1, -1, 16, 0, 0, 0);
    add_uop(1, 0, 1, CLASS_MUL, 2, 0, 0, 17, 0, 0, 0);
    add_uop(2, 1, 0, CLASS_LOAD, 3, -1, -1, 40, 0, 0, 0);
    add_uop(3, 0, 2, CLASS_ALU, 4, 1, 0, 21, 0, 0, 0);
    add_uop(4, 1, 1, CLASS_ALU, 5, 2, -1, 41, 0, 0, 0);
    add_uop(5, 0, 3, CLASS_ALU, 6, 3, 1, 22, 0, 0, 0);
    add_uop(6, 1, 2, CLASS_ALU, 7, 4, -1, 42, 0, 0, 1);
    add_uop(7, 0, 4, CLASS_LOAD, 8, 5, -1, 23, 1, 0, 0);
    add_uop(8, 0, 5, CLASS_ALU, 9, 7, 5, 24, 0, 0, 0);
    add_uop(9, 0, 6, CLASS_MUL, 10, 8, 3, 25, 0, 0, 0);
    add_uop(10, 1, 2, CLASS_ALU, 11, 4, -1, 43, 0, 1, 0);
    add_uop(11, 1, 3, CLASS_MUL, 12, 10, 2, 44, 0, 1, 0);
    add_uop(12, 0, 7, CLASS_ALU, 13, 9, 9, 26, 0, 0, 0);
    for (i = 0; i < UOPS; i = i + 1) begin
      uop_value[i] = uop_result(i);
      dispatched[i] = 0;
      removed[i] = 0;
      issued[i] = 0;
      completed[i] = 0;
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Report an error
  task fail;
    input [8*96-1:0] message;
    begin
      errors = errors + 1;
      if (errors <= 20) begin
        $display("gate %0s: error: cycle %0d: %0s", test_name, cycle, message);
      end
    end
  endtask

  // Drive every input low
  task idle_inputs;
    begin
      s_disp_valid = 0;
      s_disp_thread = 0;
      s_disp_rob = 0;
      s_disp_opcode = 0;
      s_disp_class = 0;
      s_disp_src0_valid = 0;
      s_disp_src0_tag = 0;
      s_disp_src0_ready = 0;
      s_disp_src1_valid = 0;
      s_disp_src1_tag = 0;
      s_disp_src1_ready = 0;
      s_disp_dest_valid = 0;
      s_disp_dest_tag = 0;
      s_result_valid = 0;
      s_result_data = 0;
      s_ldres_valid = 0;
      s_ldres_hit = 0;
      s_fill_valid = 0;
      s_fill_thread = 0;
      s_fill_rob = 0;
      s_fill_dest_valid = 0;
      s_fill_tag = 0;
      s_fill_data = 0;
      s_flush_valid = 0;
      s_flush_thread = 0;
      s_flush_rob = 0;
    end
  endtask

  // Check that every control output is known
  task check_known;
    begin
      if (^s_disp_ready === 1'bx) fail("s_disp_ready is unknown");
      if (^s_fill_ready === 1'bx) fail("s_fill_ready is unknown");
      if (^m_issue_valid === 1'bx) fail("m_issue_valid is unknown");
      if (^m_cmpl_valid === 1'bx) fail("m_cmpl_valid is unknown");
      if (^perf_selected === 1'bx) fail("perf_selected is unknown");
      if (^perf_kill_read === 1'bx) fail("perf_kill_read is unknown");
      if (^perf_kill_write === 1'bx) fail("perf_kill_write is unknown");
      if (^perf_kill_group === 1'bx) fail("perf_kill_group is unknown");
      if (^perf_kill_miss === 1'bx) fail("perf_kill_miss is unknown");
      if (^perf_guard === 1'bx) fail("perf_guard is unknown");
    end
  endtask

  // Hold reset from an unknown state
  // Flops start unknown in the cell models. Inputs are low and rst is high
  // for RESET_CYCLES cycles.
  task apply_reset;
    integer i;
    begin
      idle_inputs;
      rst = 1'b1;
      for (i = 0; i < RESET_CYCLES; i = i + 1) begin
        @(posedge clk);
        #1;
        cycle = cycle + 1;
      end
      rst = 1'b0;
    end
  endtask

  // Find the live micro-op of a thread and ROB id
  function integer find_uop;
    input [THREAD_BITS-1:0] thread;
    input [ROB_BITS-1:0] rob;
    integer i;
    begin
      find_uop = -1;
      for (i = 0; i < UOPS; i = i + 1) begin
        if (dispatched[i] && !removed[i] && uop_thread[i] == thread && uop_rob[i] == rob) begin
          find_uop = i;
        end
      end
    end
  endfunction

  // Index of a port among the load ports
  function integer load_lane;
    input integer port;
    integer p;
    begin
      load_lane = 0;
      for (p = 0; p < port; p = p + 1) begin
        load_lane = load_lane + PORT_CLASSES[3*p+CLASS_LOAD];
      end
    end
  endfunction

  // Check an issued micro-op and schedule its result
  task take_issue;
    input integer port;
    integer i;
    integer slot;
    integer latency;
    reg [DATA_BITS-1:0] operand;
    begin
      i = find_uop(m_issue_thread[port*THREAD_BITS+:THREAD_BITS],
                   m_issue_rob[port*ROB_BITS+:ROB_BITS]);
      if (i < 0) begin
        fail("issue of a micro-op that is not live");
      end else if (issued[i]) begin
        fail("micro-op issued twice");
      end else begin
        issued[i] = 1;
        issue_port[i] = port;
        issue_cycle[i] = cycle;
        $display("gate %0s: cycle %0d: micro-op %0d on port %0d", test_name, cycle, i, port);
        if (m_issue_class[port*2+:2] != uop_class[i]) fail("issue class differs");
        if (m_issue_opcode[port*OP_BITS+:OP_BITS] != uop_opcode[i]) fail("issue opcode differs");
        if (!PORT_CLASSES[3*port+uop_class[i]]) fail("issue on a port without its class");
        if (m_issue_dest_valid[port] !== 1'b1) fail("issue destination valid differs");
        if (m_issue_dest_tag[port*TAG_BITS+:TAG_BITS] != uop_dest[i]) fail("issue destination differs");
        if (uop_src0[i] >= 0) begin
          operand = m_issue_operand0[port*DATA_BITS+:DATA_BITS];
          if (operand !== uop_value[uop_src0[i]]) begin
            $display("gate %0s: micro-op %0d operand0 %h, expected %h", test_name, i, operand,
                     uop_value[uop_src0[i]]);
            fail("operand0 differs");
          end
        end
        if (uop_src1[i] >= 0) begin
          operand = m_issue_operand1[port*DATA_BITS+:DATA_BITS];
          if (operand !== uop_value[uop_src1[i]]) begin
            $display("gate %0s: micro-op %0d operand1 %h, expected %h", test_name, i, operand,
                     uop_value[uop_src1[i]]);
            fail("operand1 differs");
          end
        end
        latency = (uop_class[i] == CLASS_ALU) ? LAT_ALU : (uop_class[i] == CLASS_MUL) ? LAT_MUL : LAT_LOAD;
        if (uop_class[i] == CLASS_LOAD) begin
          slot = load_lane(port) * SLOTS + (cycle + LAT_LOAD - 2) % SLOTS;
          ldres_due_valid[slot] = 1;
          ldres_due_hit[slot] = uop_hit[i];
          if (!uop_hit[i]) begin
            fill_uop = i;
            fill_cycle = cycle + LAT_LOAD + 4;
          end
        end
        if (uop_class[i] != CLASS_LOAD || uop_hit[i]) begin
          slot = port * SLOTS + (cycle + latency) % SLOTS;
          if (result_due_valid[slot]) fail("two results due on one port in one cycle");
          result_due_valid[slot] = 1;
          result_due_data[slot] = uop_value[i];
        end
      end
    end
  endtask

  // Check a completion lane
  task take_completion;
    input integer lane;
    integer i;
    begin
      i = find_uop(m_cmpl_thread[lane*THREAD_BITS+:THREAD_BITS], m_cmpl_rob[lane*ROB_BITS+:ROB_BITS]);
      if (i < 0) begin
        fail("completion of a micro-op that is not live");
      end else if (completed[i]) begin
        fail("micro-op completed twice");
      end else if (!issued[i]) begin
        fail("completion before issue");
      end else if (lane == 2 * W && (uop_class[i] != CLASS_LOAD || uop_hit[i])) begin
        fail("fill completion of a micro-op that is not a missed load");
      end else if (lane < 2 * W && lane % W != issue_port[i]) begin
        fail("completion on another port's lane");
      end else begin
        completed[i] = 1;
        $display("gate %0s: cycle %0d: micro-op %0d completes on lane %0d", test_name, cycle, i,
                 lane);
      end
    end
  endtask

  // Count the micro-ops of a thread still in the block
  function integer in_flight;
    input integer thread;
    integer i;
    begin
      in_flight = 0;
      for (i = 0; i < UOPS; i = i + 1) begin
        if (dispatched[i] && !removed[i] && !completed[i] && uop_thread[i] == thread) begin
          in_flight = in_flight + 1;
        end
      end
    end
  endfunction

  // Drive the inputs of one cycle
  task drive_cycle;
    integer p;
    integer n;
    integer slot;
    integer i;
    begin
      idle_inputs;

      // Return results and load resolutions
      for (p = 0; p < W; p = p + 1) begin
        slot = p * SLOTS + cycle % SLOTS;
        s_result_valid[p] = result_due_valid[slot];
        s_result_data[p*DATA_BITS+:DATA_BITS] = result_due_data[slot];
        result_due_valid[slot] = 0;
      end
      for (n = 0; n < LOADS; n = n + 1) begin
        slot = n * SLOTS + cycle % SLOTS;
        s_ldres_valid[n] = ldres_due_valid[slot];
        s_ldres_hit[n] = ldres_due_hit[slot];
        ldres_due_valid[slot] = 0;
      end

      // Flush thread 1 behind its first dependent
      if (!flush_done && dispatched[6] && cycle >= flush_cycle) begin
        s_flush_valid = 1;
        s_flush_thread = uop_thread[4];
        s_flush_rob = uop_rob[4];
        flush_done = 1;
        for (i = 0; i < UOPS; i = i + 1) begin
          if (uop_flushed[i]) removed[i] = 1;
        end
        $display("gate %0s: cycle %0d: flush of thread %0d behind ROB id %0d", test_name, cycle,
                 uop_thread[4], uop_rob[4]);
      end

      // Offer the fill of the missed load after the flush
      if (fill_uop >= 0 && !fill_taken && flush_done && cycle >= fill_cycle && s_fill_ready) begin
        s_fill_valid = 1;
        s_fill_thread = uop_thread[fill_uop];
        s_fill_rob = uop_rob[fill_uop];
        s_fill_dest_valid = 1;
        s_fill_tag = uop_dest[fill_uop];
        s_fill_data = uop_value[fill_uop];
        fill_taken = 1;
      end

      // Dispatch the next micro-op in slot 0
      // A thread keeps at most 2^(ROB_BITS-1) - 1 micro-ops in flight, which
      // holds back thread 0 at ROB_BITS 3. The micro-ops of a thread that the
      // flush keeps form one dependence chain, so they complete in program
      // order and a completed micro-op is counted as committed.
      if (next_uop < UOPS && (!uop_after_flush[next_uop] || flush_done)
          && s_disp_ready[uop_thread[next_uop]]
          && in_flight(uop_thread[next_uop]) < IN_FLIGHT) begin
        i = next_uop;
        s_disp_valid[0] = 1;
        s_disp_thread[0+:THREAD_BITS] = uop_thread[i];
        s_disp_rob[0+:ROB_BITS] = uop_rob[i];
        s_disp_opcode[0+:OP_BITS] = uop_opcode[i];
        s_disp_class[0+:2] = uop_class[i];
        s_disp_src0_valid[0] = uop_src0[i] >= 0;
        s_disp_src0_tag[0+:TAG_BITS] = (uop_src0[i] >= 0) ? uop_dest[uop_src0[i]] : 0;
        s_disp_src0_ready[0] = (uop_src0[i] >= 0) ? completed[uop_src0[i]] : 0;
        s_disp_src1_valid[0] = uop_src1[i] >= 0;
        s_disp_src1_tag[0+:TAG_BITS] = (uop_src1[i] >= 0) ? uop_dest[uop_src1[i]] : 0;
        s_disp_src1_ready[0] = (uop_src1[i] >= 0) ? completed[uop_src1[i]] : 0;
        s_disp_dest_valid[0] = 1;
        s_disp_dest_tag[0+:TAG_BITS] = uop_dest[i];
        dispatched[i] = 1;
        next_uop = next_uop + 1;
        if (i == 6) flush_cycle = cycle + 3;
      end
    end
  endtask

  // Sample the outputs of one cycle
  task sample_cycle;
    integer p;
    integer lane;
    begin
      check_known;
      for (p = 0; p < W; p = p + 1) begin
        if (m_issue_valid[p]) take_issue(p);
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (m_cmpl_valid[lane]) take_completion(lane);
      end
    end
  endtask

  // Count the micro-ops still owed a completion
  function integer pending;
    input dummy;
    integer i;
    begin
      pending = 0;
      for (i = 0; i < UOPS; i = i + 1) begin
        if (!uop_flushed[i] && !completed[i]) pending = pending + 1;
      end
    end
  endfunction

  // Reset test
  // Every control output must be known once reset ends, and with no traffic
  // the block must stay empty and raise both ready outputs by the second
  // cycle after reset.
  task run_reset;
    integer i;
    begin
      apply_reset;
      for (i = 0; i < IDLE_CYCLES; i = i + 1) begin
        @(negedge clk);
        check_known;
        if (m_issue_valid !== 0) fail("issue without dispatch");
        if (m_cmpl_valid !== 0) fail("completion without dispatch");
        if (perf_selected !== 0) fail("select count without dispatch");
        if (i >= 2 && s_disp_ready !== {THREADS{1'b1}}) fail("s_disp_ready low on an empty block");
        if (i >= 2 && s_fill_ready !== 1'b1) fail("s_fill_ready low on an empty block");
        @(posedge clk);
        #1;
        cycle = cycle + 1;
      end
      $display("gate %0s: %0d cycles of reset, %0d idle cycles checked", test_name, RESET_CYCLES,
               IDLE_CYCLES);
    end
  endtask

  // Directed test
  // Every micro-op must issue once on a port of its class with the operands
  // of the testbench's model, and complete once on its own lane. The flushed
  // micro-op must never issue or complete.
  task run_directed;
    integer i;
    integer done_cycle;
    begin
      apply_reset;
      done_cycle = -1;
      while (cycle < TIMEOUT && (done_cycle < 0 || cycle < done_cycle + IDLE_CYCLES)) begin
        drive_cycle;
        @(negedge clk);
        sample_cycle;
        if (done_cycle < 0 && next_uop == UOPS && pending(0) == 0) done_cycle = cycle;
        @(posedge clk);
        #1;
        cycle = cycle + 1;
      end
      for (i = 0; i < UOPS; i = i + 1) begin
        if (uop_flushed[i] && (issued[i] || completed[i])) fail("flushed micro-op left the block");
        if (!uop_flushed[i] && !completed[i]) begin
          $display("gate %0s: micro-op %0d: dispatched %0d issued %0d completed %0d", test_name,
                   i, dispatched[i], issued[i], completed[i]);
          fail("micro-op never completed");
        end
      end
      if (!fill_taken) fail("the fill was never taken");
      $display("gate %0s: %0d micro-ops over %0d cycles, last completion in cycle %0d", test_name,
               UOPS, cycle, done_cycle);
    end
  endtask

  initial begin : run
    integer i;
    errors = 0;
    cycle = 0;
    next_uop = 0;
    flush_cycle = TIMEOUT;
    fill_uop = -1;
    fill_cycle = TIMEOUT;
    flush_done = 0;
    fill_taken = 0;
    for (i = 0; i < W * SLOTS; i = i + 1) result_due_valid[i] = 0;
    for (i = 0; i < LOADS * SLOTS; i = i + 1) ldres_due_valid[i] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset";
    if (test_name == "reset") begin
      run_reset;
    end else if (test_name == "directed") begin
      run_directed;
    end else begin
      fail("unknown test");
    end
    if (errors == 0) $display("gate %0s: PASS", test_name);
    else $display("gate %0s: FAIL, %0d errors", test_name, errors);
    $finish;
  end

endmodule

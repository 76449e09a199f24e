// Gate-level testbench of the rename engine

`timescale 1ns / 10ps

module pyr_ren_gate_tb;

  // Defaults of pyr_rename, overridden to match the netlist
  parameter THREADS = 4;
  parameter AREGS = 32;
  parameter PREGS = 512;
  parameter WIDTH = 8;
  parameter ROB_BITS = 8;
  parameter CKPTS = 8;
  parameter WR_LANES = 17;
  parameter OP_BITS = 8;

  localparam W = WIDTH;
  localparam THREAD_BITS = (THREADS > 1) ? $clog2(THREADS) : 1;
  localparam AREG_BITS = $clog2(AREGS);
  localparam TAG_BITS = $clog2(PREGS);
  localparam COUNT_BITS = $clog2(W + 1);
  localparam ROB_SPAN = 1 << ROB_BITS;
  localparam IN_FLIGHT = (1 << (ROB_BITS - 1)) - 1;
  localparam QUEUE_GROUPS = 3;
  localparam RESET_CYCLES = 5;
  localparam IDLE_CYCLES = 20;
  localparam TIMEOUT = 800;
  localparam HISTORY = TIMEOUT + IDLE_CYCLES + 8;
  localparam WALK_CYCLES = 12;
  localparam HOLD_AFTER_FLUSH = 5;

  // Program size and its landmarks
  localparam PROGRAM_SLOTS = 4;
  localparam HEAD_GROUPS = 14;
  localparam TAIL_GROUPS = 24;
  localparam GROUPS = HEAD_GROUPS + TAIL_GROUPS;
  localparam UOPS = GROUPS * PROGRAM_SLOTS;
  localparam GROUP_CKPT = 6;
  localparam GROUP_CKPT_MISS = 7;
  localparam GROUP_SHOWN_BEFORE_FLUSH = 8;
  localparam GROUP_HELD = 9;
  localparam GROUP_TAKEN_BEFORE_FLUSH = 10;
  localparam FLUSH_THREAD = 0;
  localparam FLUSH_SLOT = 1;
  localparam WAIT_NONE = 0;
  localparam WAIT_IN_FLUSH = 1;
  localparam WAIT_AFTER_FLUSH = 2;
  localparam NONE = -1;

  reg clk;
  reg rst;

  reg [W-1:0] s_ren_valid;
  wire [THREADS-1:0] s_ren_ready;
  reg [THREAD_BITS-1:0] s_ren_thread;
  reg [W*OP_BITS-1:0] s_ren_opcode;
  reg [W*2-1:0] s_ren_class;
  reg [W-1:0] s_ren_ckpt;
  reg [W-1:0] s_ren_src0_valid;
  reg [W*AREG_BITS-1:0] s_ren_src0_areg;
  reg [W-1:0] s_ren_src1_valid;
  reg [W*AREG_BITS-1:0] s_ren_src1_areg;
  reg [W-1:0] s_ren_dest_valid;
  reg [W*AREG_BITS-1:0] s_ren_dest_areg;

  wire [W-1:0] m_disp_valid;
  reg [THREADS-1:0] m_disp_ready;
  wire [W*THREAD_BITS-1:0] m_disp_thread;
  wire [W*ROB_BITS-1:0] m_disp_rob;
  wire [W*OP_BITS-1:0] m_disp_opcode;
  wire [W*2-1:0] m_disp_class;
  wire [W-1:0] m_disp_src0_valid;
  wire [W*TAG_BITS-1:0] m_disp_src0_tag;
  wire [W-1:0] m_disp_src0_ready;
  wire [W-1:0] m_disp_src1_valid;
  wire [W*TAG_BITS-1:0] m_disp_src1_tag;
  wire [W-1:0] m_disp_src1_ready;
  wire [W-1:0] m_disp_dest_valid;
  wire [W*TAG_BITS-1:0] m_disp_dest_tag;

  reg [WR_LANES-1:0] s_wr_valid;
  reg [WR_LANES*TAG_BITS-1:0] s_wr_tag;

  reg [W-1:0] s_cmt_valid;
  reg [THREAD_BITS-1:0] s_cmt_thread;
  reg [W*ROB_BITS-1:0] s_cmt_rob;

  reg s_flush_valid;
  reg [THREAD_BITS-1:0] s_flush_thread;
  reg [ROB_BITS-1:0] s_flush_rob;

  wire [COUNT_BITS-1:0] perf_renamed;
  wire [THREADS-1:0] perf_stall_free;
  wire [THREADS-1:0] perf_stall_log;
  wire [THREADS-1:0] perf_stall_recover;
  wire [THREADS-1:0] perf_stall_down;
  wire perf_ckpt_miss;
  wire [THREADS-1:0] perf_walk;

  // The synthesized netlist has its parameters built in
`ifdef RTL_DUT
  pyr_rename #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) dut (
`else
  pyr_rename dut (
`endif
      .clk(clk),
      .rst(rst),
      .s_ren_valid(s_ren_valid),
      .s_ren_ready(s_ren_ready),
      .s_ren_thread(s_ren_thread),
      .s_ren_opcode(s_ren_opcode),
      .s_ren_class(s_ren_class),
      .s_ren_ckpt(s_ren_ckpt),
      .s_ren_src0_valid(s_ren_src0_valid),
      .s_ren_src0_areg(s_ren_src0_areg),
      .s_ren_src1_valid(s_ren_src1_valid),
      .s_ren_src1_areg(s_ren_src1_areg),
      .s_ren_dest_valid(s_ren_dest_valid),
      .s_ren_dest_areg(s_ren_dest_areg),
      .m_disp_valid(m_disp_valid),
      .m_disp_ready(m_disp_ready),
      .m_disp_thread(m_disp_thread),
      .m_disp_rob(m_disp_rob),
      .m_disp_opcode(m_disp_opcode),
      .m_disp_class(m_disp_class),
      .m_disp_src0_valid(m_disp_src0_valid),
      .m_disp_src0_tag(m_disp_src0_tag),
      .m_disp_src0_ready(m_disp_src0_ready),
      .m_disp_src1_valid(m_disp_src1_valid),
      .m_disp_src1_tag(m_disp_src1_tag),
      .m_disp_src1_ready(m_disp_src1_ready),
      .m_disp_dest_valid(m_disp_dest_valid),
      .m_disp_dest_tag(m_disp_dest_tag),
      .s_wr_valid(s_wr_valid),
      .s_wr_tag(s_wr_tag),
      .s_cmt_valid(s_cmt_valid),
      .s_cmt_thread(s_cmt_thread),
      .s_cmt_rob(s_cmt_rob),
      .s_flush_valid(s_flush_valid),
      .s_flush_thread(s_flush_thread),
      .s_flush_rob(s_flush_rob),
      .perf_renamed(perf_renamed),
      .perf_stall_free(perf_stall_free),
      .perf_stall_log(perf_stall_log),
      .perf_stall_recover(perf_stall_recover),
      .perf_stall_down(perf_stall_down),
      .perf_ckpt_miss(perf_ckpt_miss),
      .perf_walk(perf_walk)
  );

  // Program, one entry per group and per slot of a group
  integer group_thread[0:GROUPS-1];
  integer group_count[0:GROUPS-1];
  integer group_wait[0:GROUPS-1];
  reg slot_ckpt[0:UOPS-1];
  integer slot_src0[0:UOPS-1];
  integer slot_src1[0:UOPS-1];
  integer slot_dest[0:UOPS-1];

  // Model state of each group
  reg group_taken[0:GROUPS-1];
  reg group_dropped[0:GROUPS-1];
  reg group_shown[0:GROUPS-1];
  integer group_take_cycle[0:GROUPS-1];
  integer group_show_cycle[0:GROUPS-1];
  integer group_rob[0:GROUPS-1];
  integer group_ckpt[0:GROUPS-1];
  integer group_ckpt_release[0:GROUPS-1];

  // Model state of each micro-op, index group x PROGRAM_SLOTS + slot
  localparam UOP_WAITING = 0;
  localparam UOP_IN_FLIGHT = 1;
  localparam UOP_COMMITTED = 2;
  localparam UOP_REMOVED = 3;
  integer uop_state[0:UOPS-1];
  integer uop_rob[0:UOPS-1];
  integer uop_dest_tag[0:UOPS-1];
  integer uop_old_tag[0:UOPS-1];
  integer uop_write_due[0:UOPS-1];
  reg uop_written[0:UOPS-1];

  // Model state of each thread and tag
  integer next_rob[0:THREADS-1];
  integer in_flight[0:THREADS-1];
  integer flush_cycle[0:THREADS-1];
  integer walk_count[0:THREADS-1];
  integer rob_wraps[0:THREADS-1];
  integer spec_map[0:THREADS*AREGS-1];
  reg tag_owned[0:PREGS-1];
  integer tag_free_from[0:PREGS-1];
  integer tag_take_cycle[0:PREGS-1];
  integer tag_last_write[0:PREGS-1];

  // Per-cycle history for the registered outputs
  reg [THREADS-1:0] ready_seen[0:HISTORY-1];
  reg [THREADS-1:0] log_room[0:HISTORY-1];
  reg [THREADS-1:0] queue_room[0:HISTORY-1];
  integer renamed_count[0:HISTORY-1];
  integer ckpt_miss_expected[0:HISTORY-1];

  // Stimulus of the current cycle
  integer offer_group;
  integer commit_uop[0:7];
  integer commit_count;
  integer write_uop[0:WR_LANES-1];
  integer write_tag[0:WR_LANES-1];
  integer write_count;
  reg flush_now;
  integer flush_rob;

  // Cases the directed test must reach
  integer seen_in_group;
  integer seen_own_dest;
  integer seen_reset_tag;
  integer seen_write_before;
  integer seen_write_same;
  integer seen_ready;
  integer seen_log_stall;
  integer seen_queue_stall;
  integer seen_ckpt_miss;
  integer seen_held;

  integer errors;
  integer cycle;
  integer next_group;
  integer first_cycle;
  integer tail_uops[0:THREADS-1];
  reg [8*16-1:0] test_name;

  // Add a group to the program
  task add_group;
    input integer index;
    input integer thread;
    input integer count;
    input integer wait_for;
    integer slot;
    begin
      group_thread[index] = thread;
      group_count[index] = count;
      group_wait[index] = wait_for;
      for (slot = 0; slot < PROGRAM_SLOTS; slot = slot + 1) begin
        slot_ckpt[index*PROGRAM_SLOTS+slot] = 0;
        slot_src0[index*PROGRAM_SLOTS+slot] = NONE;
        slot_src1[index*PROGRAM_SLOTS+slot] = NONE;
        slot_dest[index*PROGRAM_SLOTS+slot] = NONE;
      end
    end
  endtask

  // Fill one slot of a group
  task add_slot;
    input integer index;
    input integer slot;
    input integer src0;
    input integer src1;
    input integer dest;
    input ckpt;
    begin
      slot_src0[index*PROGRAM_SLOTS+slot] = src0;
      slot_src1[index*PROGRAM_SLOTS+slot] = src1;
      slot_dest[index*PROGRAM_SLOTS+slot] = dest;
      slot_ckpt[index*PROGRAM_SLOTS+slot] = ckpt;
    end
  endtask

  // Build the program
  // Registers are numbered per thread. A read of a register that no
  // micro-op of its thread has written since reset (thread 0 r5, r13 and r14,
  // thread 1 r3) shows the reset map, which the interface flags as a
  // protocol error but specifies.
  task build_program;
    integer g;
    integer slot;
    integer thread;
    integer n;
    begin
      // Dependences inside a group, a read of a register never written
      add_group(0, 0, 4, WAIT_NONE);
      add_slot(0, 0, NONE, NONE, 1, 0);
      add_slot(0, 1, 1, NONE, 2, 0);
      add_slot(0, 2, 1, 2, 1, 0);
      add_slot(0, 3, 1, 5, 3, 0);

      // Reset tag of thread 1 r3, written in the first cycle after reset
      add_group(1, 1, 3, WAIT_NONE);
      add_slot(1, 0, 3, NONE, 4, 0);
      add_slot(1, 1, 4, NONE, 4, 0);
      add_slot(1, 2, 4, 4, NONE, 0);

      add_group(2, 0, 4, WAIT_NONE);
      add_slot(2, 0, 2, 3, 7, 0);
      add_slot(2, 1, 2, NONE, 2, 0);
      add_slot(2, 2, 7, NONE, 8, 0);
      add_slot(2, 3, 8, 1, NONE, 0);

      // Thread 1 asks for three checkpoints without committing
      add_group(3, 1, 4, WAIT_NONE);
      add_slot(3, 0, 4, NONE, 5, 1);
      add_slot(3, 1, 5, NONE, 6, 0);
      add_slot(3, 2, 4, NONE, 4, 0);
      add_slot(3, 3, NONE, 6, 7, 0);

      add_group(4, 0, 2, WAIT_NONE);
      add_slot(4, 0, 7, 8, 9, 0);
      add_slot(4, 1, 9, NONE, 1, 0);

      add_group(5, 1, 2, WAIT_NONE);
      add_slot(5, 0, 7, NONE, 8, 0);
      add_slot(5, 1, 8, 5, 9, 1);

      // Checkpoint of thread 0, flushed behind its slot 1
      add_group(GROUP_CKPT, 0, 4, WAIT_NONE);
      add_slot(GROUP_CKPT, 0, 1, NONE, 10, 0);
      add_slot(GROUP_CKPT, 1, 10, NONE, 11, 0);
      add_slot(GROUP_CKPT, 2, 11, 9, 1, 1);
      add_slot(GROUP_CKPT, 3, 1, NONE, 12, 0);

      add_group(GROUP_CKPT_MISS, 1, 1, WAIT_NONE);
      add_slot(GROUP_CKPT_MISS, 0, 9, NONE, 10, 1);

      add_group(GROUP_SHOWN_BEFORE_FLUSH, 0, 4, WAIT_NONE);
      add_slot(GROUP_SHOWN_BEFORE_FLUSH, 0, 12, NONE, 1, 0);
      add_slot(GROUP_SHOWN_BEFORE_FLUSH, 1, 1, 2, 2, 0);
      add_slot(GROUP_SHOWN_BEFORE_FLUSH, 2, 2, NONE, 13, 0);
      add_slot(GROUP_SHOWN_BEFORE_FLUSH, 3, 13, 10, 10, 0);

      // Thread 1 held at the dispatch port until the queue fills after the flush
      add_group(GROUP_HELD, 1, 2, WAIT_NONE);
      add_slot(GROUP_HELD, 0, 10, NONE, 11, 0);
      add_slot(GROUP_HELD, 1, 11, 4, 4, 0);

      add_group(GROUP_TAKEN_BEFORE_FLUSH, 0, 3, WAIT_NONE);
      add_slot(GROUP_TAKEN_BEFORE_FLUSH, 0, 10, NONE, 1, 0);
      add_slot(GROUP_TAKEN_BEFORE_FLUSH, 1, 1, NONE, 14, 0);
      add_slot(GROUP_TAKEN_BEFORE_FLUSH, 2, 14, 2, 2, 0);

      // Taken in the flush cycle and dropped
      add_group(11, 0, 2, WAIT_IN_FLUSH);
      add_slot(11, 0, 1, NONE, 3, 0);
      add_slot(11, 1, 3, NONE, 1, 0);

      // Reads of the restored map
      add_group(12, 0, 4, WAIT_AFTER_FLUSH);
      add_slot(12, 0, 1, 2, 3, 0);
      add_slot(12, 1, 10, 11, 10, 0);
      add_slot(12, 2, 3, 13, 12, 0);
      add_slot(12, 3, 12, 14, 5, 0);

      add_group(13, 1, 3, WAIT_NONE);
      add_slot(13, 0, 11, 7, 12, 0);
      add_slot(13, 1, 12, NONE, 13, 0);
      add_slot(13, 2, 4, 13, 14, 0);

      // Tail on both threads, long enough to wrap thread 0's ROB ids
      // Micro-op n of a thread's tail writes r(n mod 16) and reads the
      // registers of micro-ops n - 1 and n - 3.
      tail_uops[0] = 0;
      tail_uops[1] = 0;
      for (g = HEAD_GROUPS; g < GROUPS; g = g + 1) begin
        thread = g % 2;
        add_group(g, thread, ((g / 2) % 4 == 3) ? 2 : 4, WAIT_NONE);
        for (slot = 0; slot < group_count[g]; slot = slot + 1) begin
          n = tail_uops[thread];
          add_slot(g, slot, (n >= 1) ? (n - 1) % 16 : NONE, (n >= 3 && n % 2) ? (n - 3) % 16 : NONE,
                   n % 16, 0);
          tail_uops[thread] = n + 1;
        end
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Report an error
  task fail;
    input [8*96-1:0] message;
    begin
      errors = errors + 1;
      if (errors <= 30) begin
        $display("gate %0s: error: cycle %0d: %0s", test_name, cycle, message);
      end
    end
  endtask

  // Drive every input to its idle value
  task idle_inputs;
    begin
      s_ren_valid = 0;
      s_ren_thread = 0;
      s_ren_opcode = 0;
      s_ren_class = 0;
      s_ren_ckpt = 0;
      s_ren_src0_valid = 0;
      s_ren_src0_areg = 0;
      s_ren_src1_valid = 0;
      s_ren_src1_areg = 0;
      s_ren_dest_valid = 0;
      s_ren_dest_areg = 0;
      m_disp_ready = {THREADS{1'b1}};
      s_wr_valid = 0;
      s_wr_tag = 0;
      s_cmt_valid = 0;
      s_cmt_thread = 0;
      s_cmt_rob = 0;
      s_flush_valid = 0;
      s_flush_thread = 0;
      s_flush_rob = 0;
    end
  endtask

  // Drive a busy pattern that reset must ignore
  task busy_inputs;
    begin
      s_ren_valid = {W{1'b1}};
      s_ren_thread = 0;
      s_ren_opcode = {W*OP_BITS{1'b1}};
      s_ren_class = {W{2'b01}};
      s_ren_ckpt = {W{1'b1}};
      s_ren_src0_valid = {W{1'b1}};
      s_ren_src0_areg = {W*AREG_BITS{1'b1}};
      s_ren_src1_valid = {W{1'b1}};
      s_ren_src1_areg = 0;
      s_ren_dest_valid = {W{1'b1}};
      s_ren_dest_areg = {W*AREG_BITS{1'b1}};
      m_disp_ready = {THREADS{1'b1}};
      s_wr_valid = {WR_LANES{1'b1}};
      s_wr_tag = {WR_LANES*TAG_BITS{1'b1}};
      s_cmt_valid = {W{1'b1}};
      s_cmt_thread = 0;
      s_cmt_rob = 0;
      s_flush_valid = 1;
      s_flush_thread = 0;
      s_flush_rob = 0;
    end
  endtask

  // Check that every control output is known
  task check_known;
    begin
      if (^s_ren_ready === 1'bx) fail("s_ren_ready is unknown");
      if (^m_disp_valid === 1'bx) fail("m_disp_valid is unknown");
      if (^perf_renamed === 1'bx) fail("perf_renamed is unknown");
      if (^perf_stall_free === 1'bx) fail("perf_stall_free is unknown");
      if (^perf_stall_log === 1'bx) fail("perf_stall_log is unknown");
      if (^perf_stall_recover === 1'bx) fail("perf_stall_recover is unknown");
      if (^perf_stall_down === 1'bx) fail("perf_stall_down is unknown");
      if (^perf_ckpt_miss === 1'bx) fail("perf_ckpt_miss is unknown");
      if (^perf_walk === 1'bx) fail("perf_walk is unknown");
    end
  endtask

  // Check that every event count is low
  task check_perf_idle;
    begin
      if (perf_renamed !== 0) fail("perf_renamed is not 0");
      if (perf_stall_free !== 0) fail("perf_stall_free is not 0");
      if (perf_stall_log !== 0) fail("perf_stall_log is not 0");
      if (perf_stall_recover !== 0) fail("perf_stall_recover is not 0");
      if (perf_stall_down !== 0) fail("perf_stall_down is not 0");
      if (perf_ckpt_miss !== 0) fail("perf_ckpt_miss is not 0");
      if (perf_walk !== 0) fail("perf_walk is not 0");
    end
  endtask

  // Step to the next cycle
  task next_cycle;
    begin
      @(posedge clk);
      #1;
      cycle = cycle + 1;
    end
  endtask

  // Hold reset from an unknown state
  // Flops start unknown in the cell models. The ready and valid outputs are
  // gated by rst, so they must be low even in the first cycle, and the event
  // counts from the second.
  task apply_reset;
    input busy;
    integer i;
    begin
      rst = 1'b1;
      for (i = 0; i < RESET_CYCLES; i = i + 1) begin
        if (busy) busy_inputs;
        else idle_inputs;
        @(negedge clk);
        if (s_ren_ready !== 0) fail("s_ren_ready is not 0 in reset");
        if (m_disp_valid !== 0) fail("m_disp_valid is not 0 in reset");
        if (i >= 1) begin
          check_known;
          check_perf_idle;
        end
        ready_seen[cycle] = 0;
        log_room[cycle] = {THREADS{1'b1}};
        queue_room[cycle] = {THREADS{1'b1}};
        renamed_count[cycle] = 0;
        ckpt_miss_expected[cycle] = 0;
        next_cycle;
      end
      rst = 1'b0;
      idle_inputs;
      first_cycle = cycle;
    end
  endtask

  // Reset test
  // Reset is held under a busy input pattern, which the engine must ignore.
  // Afterwards the engine must stay empty with known outputs, and
  // s_ren_ready rises in the second cycle after rst falls.
  task run_reset;
    integer i;
    begin
      apply_reset(1'b1);
      for (i = 0; i < IDLE_CYCLES; i = i + 1) begin
        @(negedge clk);
        check_known;
        check_perf_idle;
        if (m_disp_valid !== 0) fail("m_disp_valid without a group");
        if (i == 0 && s_ren_ready !== 0) fail("s_ren_ready high in the first cycle after reset");
        if (i >= 1 && s_ren_ready !== {THREADS{1'b1}}) fail("s_ren_ready low on an empty engine");
        next_cycle;
      end
      $display("gate %0s: %0d cycles of reset, %0d idle cycles checked", test_name, RESET_CYCLES,
               IDLE_CYCLES);
    end
  endtask

  // Tell whether ROB id a is younger than ROB id b
  function younger;
    input integer a;
    input integer b;
    integer distance;
    begin
      distance = (a - b + ROB_SPAN) % ROB_SPAN;
      younger = distance >= 1 && distance < ROB_SPAN / 2;
    end
  endfunction

  // Oldest group inside the engine
  function integer head_group;
    input dummy;
    integer g;
    begin
      head_group = NONE;
      for (g = GROUPS - 1; g >= 0; g = g - 1) begin
        if (group_taken[g] && !group_dropped[g] && !group_shown[g]) head_group = g;
      end
    end
  endfunction

  // Count the groups inside the engine
  function integer groups_inside;
    input dummy;
    integer g;
    begin
      groups_inside = 0;
      for (g = 0; g < GROUPS; g = g + 1) begin
        if (group_taken[g] && !group_dropped[g] && !group_shown[g]) groups_inside = groups_inside + 1;
      end
    end
  endfunction

  // Count the checkpoints a thread holds
  // The sure count leaves out checkpoints whose release is under way or
  // unspecified (a group removed by a flush), and the upper count keeps them.
  function integer ckpts_held;
    input integer thread;
    input upper;
    integer g;
    integer slot;
    reg removed;
    begin
      ckpts_held = 0;
      for (g = 0; g < GROUPS; g = g + 1) begin
        removed = group_dropped[g];
        for (slot = 0; slot < group_count[g]; slot = slot + 1) begin
          if (uop_state[g*PROGRAM_SLOTS+slot] == UOP_REMOVED) removed = 1;
        end
        if (group_thread[g] == thread && group_ckpt[g] > 0) begin
          if (upper && (group_ckpt_release[g] == NONE || group_ckpt_release[g] >= cycle - 1)) begin
            ckpts_held = ckpts_held + 1;
          end else if (!upper && group_ckpt[g] == 1 && group_ckpt_release[g] == NONE && !removed) begin
            ckpts_held = ckpts_held + 1;
          end
        end
      end
    end
  endfunction

  // Tell whether a thread is in the recovery window of its flush
  function in_recovery;
    input integer thread;
    input integer at;
    input integer first;
    input integer last;
    begin
      in_recovery = flush_cycle[thread] != NONE && at >= flush_cycle[thread] + first &&
          at <= flush_cycle[thread] + last;
    end
  endfunction

  // Choose the micro-ops committed in this cycle
  // A micro-op commits once it has been shown and its tag written in an
  // earlier cycle. Thread 1 commits nothing until its third checkpoint
  // request is taken, and thread 0 stops at the flushed micro-op until the
  // flush.
  task choose_commits;
    integer pick;
    integer thread;
    integer i;
    integer g;
    reg stop;
    begin
      commit_count = 0;
      for (pick = 0; pick < 2 && commit_count == 0; pick = pick + 1) begin
        thread = (cycle + pick) % 2;
        stop = thread == 1 && !group_taken[GROUP_CKPT_MISS];
        for (i = 0; i < UOPS && !stop; i = i + 1) begin
          g = i / PROGRAM_SLOTS;
          if (group_thread[g] == thread && uop_state[i] == UOP_IN_FLIGHT) begin
            if (commit_count == W || group_show_cycle[g] >= cycle
                || (slot_dest[i] != NONE && !(uop_written[i] && tag_last_write[uop_dest_tag[i]] < cycle))
                || (thread == FLUSH_THREAD && flush_cycle[thread] == NONE && g >= GROUP_CKPT)) begin
              stop = 1;
            end else begin
              commit_uop[commit_count] = i;
              commit_count = commit_count + 1;
            end
          end
        end
      end
    end
  endtask

  // Choose the tags written in this cycle
  // A shown micro-op's tag is written one to three cycles after it is shown.
  // A lone write is repeated on the last lane, which must act as one write.
  task choose_writes;
    integer i;
    begin
      write_count = 0;
      if (cycle == first_cycle) begin
        write_uop[0] = NONE;
        write_tag[0] = 1 * AREGS + 3;
        write_count = 1;
      end
      for (i = 0; i < UOPS && write_count < WR_LANES; i = i + 1) begin
        if (uop_state[i] == UOP_IN_FLIGHT && slot_dest[i] != NONE && !uop_written[i]
            && uop_write_due[i] <= cycle) begin
          write_uop[write_count] = i;
          write_tag[write_count] = uop_dest_tag[i];
          write_count = write_count + 1;
        end
      end
      if (write_count == 1 && WR_LANES > 1) begin
        write_uop[WR_LANES-1] = NONE;
        write_tag[WR_LANES-1] = write_tag[0];
        s_wr_valid[WR_LANES-1] = 1;
        s_wr_tag[(WR_LANES-1)*TAG_BITS+:TAG_BITS] = write_tag[0];
      end
      for (i = 0; i < write_count; i = i + 1) begin
        s_wr_valid[i] = 1;
        s_wr_tag[i*TAG_BITS+:TAG_BITS] = write_tag[i];
      end
    end
  endtask

  // Drive the group of the program
  // Slots above the group have their valid bits for sources and
  // destination set, which the engine must ignore.
  task drive_group;
    input integer g;
    integer slot;
    integer i;
    begin
      s_ren_thread = group_thread[g];
      for (slot = 0; slot < W; slot = slot + 1) begin
        i = g * PROGRAM_SLOTS + slot;
        s_ren_opcode[slot*OP_BITS+:OP_BITS] = g * 5 + slot * 3 + 1;
        s_ren_class[slot*2+:2] = g + slot;
        if (slot < group_count[g]) begin
          s_ren_valid[slot] = 1;
          s_ren_ckpt[slot] = slot_ckpt[i];
          s_ren_src0_valid[slot] = slot_src0[i] != NONE;
          s_ren_src0_areg[slot*AREG_BITS+:AREG_BITS] = (slot_src0[i] != NONE) ? slot_src0[i] : 0;
          s_ren_src1_valid[slot] = slot_src1[i] != NONE;
          s_ren_src1_areg[slot*AREG_BITS+:AREG_BITS] = (slot_src1[i] != NONE) ? slot_src1[i] : 0;
          s_ren_dest_valid[slot] = slot_dest[i] != NONE;
          s_ren_dest_areg[slot*AREG_BITS+:AREG_BITS] = (slot_dest[i] != NONE) ? slot_dest[i] : 0;
        end else begin
          s_ren_valid[slot] = 0;
          s_ren_ckpt[slot] = 1;
          s_ren_src0_valid[slot] = 1;
          s_ren_src1_valid[slot] = 1;
          s_ren_dest_valid[slot] = 1;
          s_ren_dest_areg[slot*AREG_BITS+:AREG_BITS] = slot;
        end
      end
    end
  endtask

  // Drive the inputs of one cycle
  task drive_cycle;
    integer thread;
    integer i;
    begin
      idle_inputs;
      offer_group = NONE;
      flush_now = 0;

      // Hold thread 1 at the dispatch port, and both threads now and then
      for (thread = 0; thread < THREADS; thread = thread + 1) begin
        if (next_group > HEAD_GROUPS && (cycle + 3 * thread) % 11 == 0) m_disp_ready[thread] = 0;
      end
      if (group_taken[GROUP_HELD]
          && (flush_cycle[FLUSH_THREAD] == NONE || cycle < flush_cycle[FLUSH_THREAD] + HOLD_AFTER_FLUSH)) begin
        m_disp_ready[1] = 0;
      end

      // Commit the oldest finished micro-ops
      choose_commits;
      if (commit_count > 0) begin
        s_cmt_thread = group_thread[commit_uop[0] / PROGRAM_SLOTS];
        for (i = 0; i < commit_count; i = i + 1) begin
          s_cmt_valid[i] = 1;
          s_cmt_rob[i*ROB_BITS+:ROB_BITS] = uop_rob[commit_uop[i]];
        end
      end

      // Flush thread 0 behind slot 1 of its checkpointed group
      if (flush_cycle[FLUSH_THREAD] == NONE && group_shown[GROUP_SHOWN_BEFORE_FLUSH]
          && group_show_cycle[GROUP_SHOWN_BEFORE_FLUSH] < cycle && group_taken[GROUP_TAKEN_BEFORE_FLUSH]) begin
        flush_now = 1;
        flush_rob = uop_rob[GROUP_CKPT*PROGRAM_SLOTS+FLUSH_SLOT];
        s_flush_valid = 1;
        s_flush_thread = FLUSH_THREAD;
        s_flush_rob = flush_rob;
        $display("gate %0s: cycle %0d: flush of thread %0d behind ROB id %0d", test_name, cycle,
                 FLUSH_THREAD, flush_rob);
      end

      // Offer the next group of the program
      if (next_group < GROUPS && group_wait[next_group] == WAIT_IN_FLUSH && !flush_now
          && flush_cycle[FLUSH_THREAD] != NONE) begin
        fail("the group of the flush cycle was not offered");
        next_group = next_group + 1;
      end
      if (next_group < GROUPS && s_ren_ready[group_thread[next_group]] === 1'b1
          && (group_wait[next_group] != WAIT_IN_FLUSH || flush_now)
          && (group_wait[next_group] != WAIT_AFTER_FLUSH || (flush_cycle[FLUSH_THREAD] != NONE
          && cycle > flush_cycle[FLUSH_THREAD]))) begin
        offer_group = next_group;
        drive_group(next_group);
      end

      // Write the due tags
      choose_writes;
    end
  endtask

  // Check the group shown in this cycle against the model and apply it
  // Slots are applied in order, so a source sees the map with every earlier
  // slot's destination in it, and its own slot's destination not yet.
  task take_show;
    input integer g;
    integer thread;
    integer slot;
    integer i;
    integer src;
    integer areg;
    integer tag;
    integer expected_tag;
    reg expected_ready;
    reg [AREGS-1:0] in_group;
    begin
      thread = group_thread[g];
      in_group = 0;
      group_shown[g] = 1;
      group_show_cycle[g] = cycle;
      $display("gate %0s: cycle %0d: group %0d of thread %0d shown, ROB id %0d, taken in cycle %0d",
               test_name, cycle, g, thread, group_rob[g], group_take_cycle[g]);
      if (m_disp_valid !== (1 << group_count[g]) - 1) fail("m_disp_valid differs from the group");
      for (slot = 0; slot < group_count[g]; slot = slot + 1) begin
        i = g * PROGRAM_SLOTS + slot;
        uop_rob[i] = (group_rob[g] + slot) % ROB_SPAN;
        if (m_disp_thread[slot*THREAD_BITS+:THREAD_BITS] !== thread) fail("m_disp_thread differs");
        if (m_disp_rob[slot*ROB_BITS+:ROB_BITS] !== uop_rob[i]) begin
          $display("gate %0s: group %0d slot %0d ROB id %0d, expected %0d", test_name, g, slot,
                   m_disp_rob[slot*ROB_BITS+:ROB_BITS], uop_rob[i]);
          fail("m_disp_rob differs");
        end
        if (m_disp_opcode[slot*OP_BITS+:OP_BITS] !== s_ren_opcode_of(g, slot)) fail("m_disp_opcode differs");
        if (m_disp_class[slot*2+:2] !== (g + slot) % 4) fail("m_disp_class differs");

        // Check the sources
        for (src = 0; src < 2; src = src + 1) begin
          areg = (src == 0) ? slot_src0[i] : slot_src1[i];
          if (src == 0) begin
            if (m_disp_src0_valid[slot] !== (areg != NONE)) fail("m_disp_src0_valid differs");
          end else begin
            if (m_disp_src1_valid[slot] !== (areg != NONE)) fail("m_disp_src1_valid differs");
          end
          expected_ready = 0;
          expected_tag = NONE;
          if (areg != NONE) begin
            expected_tag = spec_map[thread*AREGS+areg];
            expected_ready = !in_group[areg] && tag_last_write[expected_tag] > tag_take_cycle[expected_tag];
            if (in_group[areg]) seen_in_group = seen_in_group + 1;
            if (areg == slot_dest[i] && !in_group[areg]) seen_own_dest = seen_own_dest + 1;
            if (expected_tag == thread * AREGS + areg && tag_take_cycle[expected_tag] == RESET_CYCLES - 1) begin
              seen_reset_tag = seen_reset_tag + 1;
            end
            if (expected_ready) seen_ready = seen_ready + 1;
            if (!in_group[areg] && tag_last_write[expected_tag] == cycle - 1
                && tag_take_cycle[expected_tag] < cycle - 1) begin
              seen_write_before = seen_write_before + 1;
            end
            if (!in_group[areg] && written_now(expected_tag) && tag_last_write[expected_tag] <= tag_take_cycle[expected_tag]) begin
              seen_write_same = seen_write_same + 1;
            end
            tag = (src == 0) ? m_disp_src0_tag[slot*TAG_BITS+:TAG_BITS] : m_disp_src1_tag[slot*TAG_BITS+:TAG_BITS];
            if (tag !== expected_tag) begin
              $display("gate %0s: group %0d slot %0d source %0d r%0d tag %0d, expected %0d", test_name,
                       g, slot, src, areg, tag, expected_tag);
              fail("source tag differs");
            end
          end
          if (((src == 0) ? m_disp_src0_ready[slot] : m_disp_src1_ready[slot]) !== expected_ready) begin
            $display("gate %0s: group %0d slot %0d source %0d tag %0d ready %b, expected %b", test_name,
                     g, slot, src, expected_tag,
                     (src == 0) ? m_disp_src0_ready[slot] : m_disp_src1_ready[slot], expected_ready);
            fail("source ready bit differs");
          end
        end

        // Check the destination
        areg = slot_dest[i];
        if (m_disp_dest_valid[slot] !== (areg != NONE)) fail("m_disp_dest_valid differs");
        uop_state[i] = UOP_IN_FLIGHT;
        uop_written[i] = 0;
        uop_write_due[i] = cycle + 1 + uop_rob[i] % 3;
        if (areg != NONE) begin
          tag = m_disp_dest_tag[slot*TAG_BITS+:TAG_BITS];
          if (^m_disp_dest_tag[slot*TAG_BITS+:TAG_BITS] === 1'bx) begin
            fail("destination tag is unknown");
            tag = 0;
          end else if (tag_owned[tag]) begin
            $display("gate %0s: group %0d slot %0d destination tag %0d is live", test_name, g, slot, tag);
            fail("destination tag handed out while live");
          end else if (tag_free_from[tag] > group_take_cycle[g]) begin
            $display("gate %0s: group %0d slot %0d destination tag %0d taken in cycle %0d, free from %0d",
                     test_name, g, slot, tag, group_take_cycle[g], tag_free_from[tag]);
            fail("destination tag taken before its release");
          end
          uop_dest_tag[i] = tag;
          uop_old_tag[i] = spec_map[thread*AREGS+areg];
          spec_map[thread*AREGS+areg] = tag;
          in_group[areg] = 1;
          tag_owned[tag] = 1;
          tag_take_cycle[tag] = group_take_cycle[g];
        end
      end
    end
  endtask

  // Tell whether a tag is on a written lane in this cycle
  function written_now;
    input integer tag;
    integer lane;
    begin
      written_now = 0;
      for (lane = 0; lane < write_count; lane = lane + 1) begin
        if (write_tag[lane] == tag) written_now = 1;
      end
    end
  endfunction

  // Opcode offered in a slot
  function [OP_BITS-1:0] s_ren_opcode_of;
    input integer g;
    input integer slot;
    begin
      s_ren_opcode_of = g * 5 + slot * 3 + 1;
    end
  endfunction

  // Apply the flush of this cycle to the model
  // Shown micro-ops younger than the flushed one are undone youngest first,
  // and their tags may be taken again from F + 3, after the first release
  // cycle F + 2. Groups still inside the engine are dropped.
  task apply_flush;
    input integer thread;
    input integer rob;
    integer i;
    integer g;
    begin
      for (i = UOPS - 1; i >= 0; i = i - 1) begin
        g = i / PROGRAM_SLOTS;
        if (group_thread[g] == thread && uop_state[i] == UOP_IN_FLIGHT && younger(uop_rob[i], rob)) begin
          uop_state[i] = UOP_REMOVED;
          in_flight[thread] = in_flight[thread] - 1;
          if (slot_dest[i] != NONE) begin
            spec_map[thread*AREGS+slot_dest[i]] = uop_old_tag[i];
            tag_owned[uop_dest_tag[i]] = 0;
            tag_free_from[uop_dest_tag[i]] = cycle + 3;
          end
        end
      end
      for (g = 0; g < GROUPS; g = g + 1) begin
        if (group_thread[g] == thread && group_taken[g] && !group_dropped[g] && !group_shown[g]) begin
          group_dropped[g] = 1;
          in_flight[thread] = in_flight[thread] - group_count[g];
          $display("gate %0s: cycle %0d: group %0d dropped inside the engine", test_name, cycle, g);
        end
      end
      next_rob[thread] = (rob + 1) % ROB_SPAN;
      flush_cycle[thread] = cycle;
    end
  endtask

  // Sample the outputs of one cycle and advance the model
  task sample_cycle;
    integer thread;
    integer g;
    integer i;
    integer slot;
    reg expected;
    reg request;
    begin
      check_known;
      ready_seen[cycle] = s_ren_ready;
      renamed_count[cycle] = 0;
      ckpt_miss_expected[cycle] = 0;

      // Check the rename ready against the terms of the previous cycle
      for (thread = 0; thread < THREADS; thread = thread + 1) begin
        if (cycle == first_cycle || in_recovery(thread, cycle, 1, 1)) begin
          if (s_ren_ready[thread] !== 1'b0) fail("s_ren_ready high where it must be low");
        end else if (!in_recovery(thread, cycle, 2, 2)) begin
          expected = log_room[cycle-1][thread] && queue_room[cycle-1][thread];
          if (s_ren_ready[thread] !== expected) begin
            $display("gate %0s: thread %0d s_ren_ready %b, expected %b (log room %b, queue room %b)",
                     test_name, thread, s_ren_ready[thread], expected, log_room[cycle-1][thread],
                     queue_room[cycle-1][thread]);
            fail("s_ren_ready differs");
          end
        end
      end

      // Check the event counts of the previous cycle
      if (renamed_count[cycle-1] >= 0 && perf_renamed !== renamed_count[cycle-1]) fail("perf_renamed differs");
      if (ckpt_miss_expected[cycle-1] >= 0 && perf_ckpt_miss !== ckpt_miss_expected[cycle-1]) begin
        fail("perf_ckpt_miss differs");
      end
      for (thread = 0; thread < THREADS; thread = thread + 1) begin
        if (perf_stall_free[thread] !== 1'b0) fail("perf_stall_free set with free tags");
        if (in_recovery(thread, cycle, 2, 2)) begin
          if (perf_stall_recover[thread] !== 1'b1) fail("perf_stall_recover not set after the flush");
        end else if (!in_recovery(thread, cycle, 3, 3)) begin
          if (perf_stall_recover[thread] !== 1'b0) fail("perf_stall_recover set outside recovery");
        end
        if (!in_recovery(thread, cycle, 2, 3)) begin
          expected = !ready_seen[cycle-1][thread] && !log_room[cycle-2][thread];
          if (perf_stall_log[thread] !== expected) fail("perf_stall_log differs");
          expected = !ready_seen[cycle-1][thread] && !queue_room[cycle-2][thread];
          if (perf_stall_down[thread] !== expected) fail("perf_stall_down differs");
        end
        if (in_recovery(thread, cycle, 1, WALK_CYCLES)) begin
          if (perf_walk[thread] === 1'b1) walk_count[thread] = walk_count[thread] + 1;
        end else if (perf_walk[thread] !== 1'b0) begin
          fail("perf_walk set outside recovery");
        end
      end

      // Check the shown group
      g = head_group(0);
      if (g != NONE && group_take_cycle[g] + 2 <= cycle && !m_disp_ready[group_thread[g]]) begin
        seen_held = seen_held + 1;
      end
      if (g != NONE && group_take_cycle[g] + 2 <= cycle && m_disp_ready[group_thread[g]]) begin
        take_show(g);
      end else if (m_disp_valid !== 0) begin
        fail("m_disp_valid without a group due");
      end

      // Apply the commits
      for (i = 0; i < commit_count; i = i + 1) begin
        g = commit_uop[i] / PROGRAM_SLOTS;
        thread = group_thread[g];
        uop_state[commit_uop[i]] = UOP_COMMITTED;
        in_flight[thread] = in_flight[thread] - 1;
        if (slot_dest[commit_uop[i]] != NONE) begin
          tag_owned[uop_old_tag[commit_uop[i]]] = 0;
          tag_free_from[uop_old_tag[commit_uop[i]]] = cycle + 2;
        end
        if (commit_uop[i] % PROGRAM_SLOTS == 0 && group_ckpt[g] > 0) group_ckpt_release[g] = cycle;
      end

      // Record the written tags
      for (i = 0; i < write_count; i = i + 1) begin
        tag_last_write[write_tag[i]] = cycle;
        if (write_uop[i] != NONE) uop_written[write_uop[i]] = 1;
      end

      // Take the offered group
      if (offer_group != NONE && s_ren_ready[group_thread[offer_group]] === 1'b1) begin
        g = offer_group;
        thread = group_thread[g];
        group_taken[g] = 1;
        group_take_cycle[g] = cycle;
        next_group = next_group + 1;
        if (flush_now && thread == FLUSH_THREAD) begin
          group_dropped[g] = 1;
          renamed_count[cycle] = NONE;
          ckpt_miss_expected[cycle] = NONE;
          $display("gate %0s: cycle %0d: group %0d taken in the flush cycle", test_name, cycle, g);
        end else begin
          group_rob[g] = next_rob[thread];
          if (next_rob[thread] + group_count[g] >= ROB_SPAN) rob_wraps[thread] = rob_wraps[thread] + 1;
          next_rob[thread] = (next_rob[thread] + group_count[g]) % ROB_SPAN;
          in_flight[thread] = in_flight[thread] + group_count[g];
          renamed_count[cycle] = group_count[g];
          request = 0;
          for (slot = 0; slot < group_count[g]; slot = slot + 1) begin
            if (slot_ckpt[g*PROGRAM_SLOTS+slot]) request = 1;
          end
          if (request) begin
            if (ckpts_held(thread, 1) < CKPTS) begin
              group_ckpt[g] = 1;
              ckpt_miss_expected[cycle] = 0;
            end else if (ckpts_held(thread, 0) >= CKPTS) begin
              ckpt_miss_expected[cycle] = 1;
              seen_ckpt_miss = seen_ckpt_miss + 1;
            end else begin
              group_ckpt[g] = 2;
              ckpt_miss_expected[cycle] = NONE;
            end
          end
        end
      end

      // Apply the flush
      if (flush_now) apply_flush(FLUSH_THREAD, flush_rob);

      // Compute the ready terms after this cycle
      for (thread = 0; thread < THREADS; thread = thread + 1) begin
        log_room[cycle][thread] = in_flight[thread] + W <= IN_FLIGHT;
        queue_room[cycle][thread] = groups_inside(0) + 1 <= QUEUE_GROUPS;
        if (!log_room[cycle][thread]) seen_log_stall = seen_log_stall + 1;
        if (!queue_room[cycle][thread]) seen_queue_stall = seen_queue_stall + 1;
      end
    end
  endtask

  // Tell whether the program has finished
  function finished;
    input dummy;
    integer g;
    integer i;
    begin
      finished = next_group == GROUPS;
      for (g = 0; g < GROUPS; g = g + 1) begin
        if (group_taken[g] && !group_dropped[g] && !group_shown[g]) finished = 0;
      end
      for (i = 0; i < UOPS; i = i + 1) begin
        if (uop_state[i] == UOP_IN_FLIGHT) finished = 0;
      end
    end
  endfunction

  // Directed test
  // Every shown micro-op must carry the ROB id, tags and ready bits of the
  // testbench's model of the interface, in the cycle the model expects.
  task run_directed;
    integer g;
    integer i;
    integer done_cycle;
    integer shown;
    integer committed;
    integer removed;
    begin
      apply_reset(1'b0);
      done_cycle = NONE;
      while (cycle < TIMEOUT && (done_cycle == NONE || cycle < done_cycle + IDLE_CYCLES)) begin
        drive_cycle;
        @(negedge clk);
        sample_cycle;
        if (done_cycle == NONE && finished(0)) done_cycle = cycle;
        next_cycle;
      end
      if (done_cycle == NONE) fail("the program did not finish");
      shown = 0;
      committed = 0;
      removed = 0;
      for (g = 0; g < GROUPS; g = g + 1) begin
        if (group_shown[g]) shown = shown + 1;
        if (group_wait[g] == WAIT_IN_FLUSH && !group_dropped[g]) fail("the flush-cycle group was not dropped");
      end
      for (i = 0; i < UOPS; i = i + 1) begin
        if (uop_state[i] == UOP_COMMITTED) committed = committed + 1;
        if (uop_state[i] == UOP_REMOVED) removed = removed + 1;
      end
      if (!group_dropped[GROUP_TAKEN_BEFORE_FLUSH] && removed == 0) fail("the flush removed nothing");
      if (walk_count[FLUSH_THREAD] == 0) fail("perf_walk never set after the flush");
      if (rob_wraps[0] == 0) fail("the ROB ids of thread 0 never wrapped");
      $display("gate %0s: sources from an earlier slot %0d, of their own destination register %0d,",
               test_name, seen_in_group, seen_own_dest);
      $display("gate %0s: of the reset map %0d, ready %0d, written in the cycle before %0d and in",
               test_name, seen_reset_tag, seen_ready, seen_write_before);
      $display("gate %0s: the same cycle %0d. Cycles held %0d, without log room %0d, without queue",
               test_name, seen_write_same, seen_held, seen_log_stall);
      $display("gate %0s: room %0d. Checkpoint misses %0d", test_name, seen_queue_stall, seen_ckpt_miss);
      if (seen_in_group == 0 || seen_own_dest == 0 || seen_reset_tag == 0 || seen_ready == 0
          || seen_write_before == 0 || seen_write_same == 0 || seen_held == 0 || seen_log_stall == 0
          || seen_queue_stall == 0 || seen_ckpt_miss == 0) begin
        fail("the program missed a case it is written to reach");
      end
      $display("gate %0s: %0d groups shown, %0d micro-ops committed, %0d removed, done in cycle %0d",
               test_name, shown, committed, removed, done_cycle);
    end
  endtask

  initial begin : run
    integer i;
    errors = 0;
    cycle = 0;
    seen_in_group = 0;
    seen_own_dest = 0;
    seen_reset_tag = 0;
    seen_write_before = 0;
    seen_write_same = 0;
    seen_ready = 0;
    seen_log_stall = 0;
    seen_queue_stall = 0;
    seen_ckpt_miss = 0;
    seen_held = 0;
    next_group = 0;
    first_cycle = RESET_CYCLES;
    build_program;
    for (i = 0; i < GROUPS; i = i + 1) begin
      group_taken[i] = 0;
      group_dropped[i] = 0;
      group_shown[i] = 0;
      group_take_cycle[i] = NONE;
      group_show_cycle[i] = NONE;
      group_rob[i] = NONE;
      group_ckpt[i] = 0;
      group_ckpt_release[i] = NONE;
    end
    for (i = 0; i < UOPS; i = i + 1) begin
      uop_state[i] = UOP_WAITING;
      uop_rob[i] = NONE;
      uop_written[i] = 0;
    end
    for (i = 0; i < THREADS; i = i + 1) begin
      next_rob[i] = 0;
      in_flight[i] = 0;
      flush_cycle[i] = NONE;
      walk_count[i] = 0;
      rob_wraps[i] = 0;
    end

    // Start from the reset map and free list
    for (i = 0; i < THREADS * AREGS; i = i + 1) spec_map[i] = i;
    for (i = 0; i < PREGS; i = i + 1) begin
      tag_owned[i] = i < THREADS * AREGS;
      tag_free_from[i] = 0;
      tag_take_cycle[i] = RESET_CYCLES - 1;
      tag_last_write[i] = NONE;
    end

    if (!$value$plusargs("test=%s", test_name)) test_name = "reset";
    if (W < PROGRAM_SLOTS || THREADS < 2 || AREGS < 16) begin
      fail("the program needs WIDTH 4 or more, THREADS 2 or more and AREGS 16 or more");
    end else if (test_name == "reset") begin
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

// Top-level port checker

`include "pyr_chk_macros.svh"

module pyr_top_chk #(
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
    input wire [THREADS-1:0] s_disp_ready,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] s_disp_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] s_disp_rob,
    input wire [ISSUE_WIDTH*2-1:0] s_disp_class,

    // Issue ports
    input wire [ISSUE_WIDTH-1:0] m_issue_valid,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] m_issue_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] m_issue_rob,
    input wire [ISSUE_WIDTH*2-1:0] m_issue_class,

    // Load resolution
    input wire [$countones(PORT_CLASSES & {ISSUE_WIDTH{3'b100}})-1:0] s_ldres_valid,
    input wire [$countones(PORT_CLASSES & {ISSUE_WIDTH{3'b100}})-1:0] s_ldres_hit,

    // Flush
    input wire s_flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Completion
    input wire [2*ISSUE_WIDTH:0] m_cmpl_valid,
    input wire [(2*ISSUE_WIDTH+1)*pyr_index_bits(THREADS)-1:0] m_cmpl_thread,
    input wire [(2*ISSUE_WIDTH+1)*ROB_BITS-1:0] m_cmpl_rob,

    // Performance events
    input wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_selected,
    input wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_read,
    input wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_write,
    input wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_group,
    input wire [$clog2(2*ISSUE_WIDTH+1)-1:0] perf_kill_miss,
    input wire perf_guard
);

  `include "pyr_defs.vh"
  `include "pyr_chk_functions.svh"

  localparam ROB_IDS = 1 << ROB_BITS;
  localparam MICRO_OPS = THREADS * ROB_IDS;

  // Fields of each slot, port and lane
  logic [THREAD_BITS-1:0] disp_thread[ISSUE_WIDTH];
  logic [ROB_BITS-1:0] disp_rob[ISSUE_WIDTH];
  logic [CLASS_BITS-1:0] disp_class[ISSUE_WIDTH];
  logic [THREAD_BITS-1:0] issue_thread[ISSUE_WIDTH];
  logic [ROB_BITS-1:0] issue_rob[ISSUE_WIDTH];
  logic [CLASS_BITS-1:0] issue_class[ISSUE_WIDTH];
  logic [THREAD_BITS-1:0] cmpl_thread[COMPLETION_LANES];
  logic [ROB_BITS-1:0] cmpl_rob[COMPLETION_LANES];

  always_comb begin
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      disp_thread[p] = s_disp_thread[p*THREAD_BITS+:THREAD_BITS];
      disp_rob[p] = s_disp_rob[p*ROB_BITS+:ROB_BITS];
      disp_class[p] = s_disp_class[p*CLASS_BITS+:CLASS_BITS];
      issue_thread[p] = m_issue_thread[p*THREAD_BITS+:THREAD_BITS];
      issue_rob[p] = m_issue_rob[p*ROB_BITS+:ROB_BITS];
      issue_class[p] = m_issue_class[p*CLASS_BITS+:CLASS_BITS];
    end
    for (int k = 0; k < COMPLETION_LANES; k++) begin
      cmpl_thread[k] = m_cmpl_thread[k*THREAD_BITS+:THREAD_BITS];
      cmpl_rob[k] = m_cmpl_rob[k*ROB_BITS+:ROB_BITS];
    end
  end

  // Event counts, all of which stay zero in reset
  logic [5*COUNT_BITS+1:0] perf_events;

  assign perf_events = {
    perf_selected, perf_kill_read, perf_kill_write, perf_kill_group, perf_kill_miss, perf_guard
  };

  // Reset history
  //
  // Start it clear, so that the first cycle is not taken for one that follows
  // a reset cycle.
  logic rst_q1 = 1'b0;
  logic rst_q2 = 1'b0;

  always_ff @(posedge clk) begin
    rst_q1 <= rst;
    rst_q2 <= rst_q1;
  end

  // Live and issued micro-ops, one bit per thread and ROB id
  logic [MICRO_OPS-1:0] live_reg;
  logic [MICRO_OPS-1:0] live_next;
  logic [MICRO_OPS-1:0] issued_reg;
  logic [MICRO_OPS-1:0] issued_next;

  function automatic int unsigned micro_op(input logic [THREAD_BITS-1:0] thread,
                                           input logic [ROB_BITS-1:0] rob);
    return (int'(thread) < THREADS) ? int'(thread) * ROB_IDS + int'(rob) : 0;
  endfunction

  // Apply completions, issues, dispatches, then the flush
  always_comb begin
    live_next   = live_reg;
    issued_next = issued_reg;

    for (int k = 0; k < COMPLETION_LANES; k++) begin
      if (m_cmpl_valid[k]) live_next[micro_op(cmpl_thread[k], cmpl_rob[k])] = 1'b0;
    end

    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      if (m_issue_valid[p]) issued_next[micro_op(issue_thread[p], issue_rob[p])] = 1'b1;
    end

    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      if (s_disp_valid[p]) begin
        live_next[micro_op(disp_thread[p], disp_rob[p])]   = 1'b1;
        issued_next[micro_op(disp_thread[p], disp_rob[p])] = 1'b0;
      end
    end

    if (s_flush_valid && int'(s_flush_thread) < THREADS) begin
      for (int r = 0; r < ROB_IDS; r++) begin
        if (rob_younger(ROB_BITS'(r), s_flush_rob)) begin
          live_next[int'(s_flush_thread)*ROB_IDS+r] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      live_reg   <= '0;
      issued_reg <= '0;
    end else begin
      live_reg   <= live_next;
      issued_reg <= issued_next;
    end
  end

  // Check ready and quiet outputs around reset
  //
  // The registered outputs still show the cycle before a reset in its first
  // cycle, so they are checked from the cycle after, and ready from the first.
  `PYR_ASSERT_RESET(disp_ready_in_reset, rst || rst_q1, s_disp_ready == '0)
  `PYR_ASSERT_RESET(disp_ready_after_reset, !rst && !rst_q1 && rst_q2, &s_disp_ready)
  `PYR_ASSERT_RESET(issue_quiet_in_reset, rst_q1, m_issue_valid == '0)
  `PYR_ASSERT_RESET(cmpl_quiet_in_reset, rst_q1, m_cmpl_valid == '0)
  `PYR_ASSERT_RESET(perf_quiet_in_reset, rst_q1, perf_events == '0)

  // Check that no count passes what one cycle can hold
  //
  // A micro-op is counted once, the read and write kills come from the read
  // stage, the following group from arbitration, and a miss from either.
  int read_stage_kills;
  int all_kills;

  assign read_stage_kills = int'(perf_kill_read) + int'(perf_kill_write);
  assign all_kills = read_stage_kills + int'(perf_kill_group) + int'(perf_kill_miss);

  `PYR_ASSERT(perf_selected_limit, 1'b1, int'(perf_selected) <= ISSUE_WIDTH)
  `PYR_ASSERT(perf_read_stage_limit, 1'b1, read_stage_kills <= ISSUE_WIDTH)
  `PYR_ASSERT(perf_group_limit, 1'b1, int'(perf_kill_group) <= ISSUE_WIDTH)
  `PYR_ASSERT(perf_kill_limit, 1'b1, all_kills <= 2 * ISSUE_WIDTH)

  // Check dispatch slots
  for (genvar p = 0; p < ISSUE_WIDTH; p++) begin : g_slot
    logic completing;
    logic live;

    assign live = live_reg[micro_op(disp_thread[p], disp_rob[p])];

    always_comb begin
      completing = 1'b0;
      for (int k = 0; k < COMPLETION_LANES; k++) begin
        if (m_cmpl_valid[k] && cmpl_thread[k] == disp_thread[p] && cmpl_rob[k] == disp_rob[p]) begin
          completing = 1'b1;
        end
      end
    end

    `PYR_ASSUME(env_disp_ready, s_disp_valid[p],
                int'(disp_thread[p]) < THREADS && s_disp_ready[disp_thread[p]])
    `PYR_ASSUME(env_disp_class, s_disp_valid[p], disp_class[p] <= CLASS_LOAD)
    `PYR_ASSUME(env_disp_rob_free, s_disp_valid[p], !live || completing)

    for (genvar q = p + 1; q < ISSUE_WIDTH; q++) begin : g_pair
      `PYR_ASSUME(env_disp_distinct, s_disp_valid[p] && s_disp_valid[q],
                  disp_thread[p] != disp_thread[q] || disp_rob[p] != disp_rob[q])
    end
  end

  // Check issue ports
  for (genvar p = 0; p < ISSUE_WIDTH; p++) begin : g_port
    localparam [MASK_BITS-1:0] PORT_MASK = PORT_CLASSES[p*MASK_BITS+:MASK_BITS];
    logic known;
    logic live;
    logic issued;

    assign known  = int'(issue_thread[p]) < THREADS;
    assign live   = live_reg[micro_op(issue_thread[p], issue_rob[p])];
    assign issued = issued_reg[micro_op(issue_thread[p], issue_rob[p])];

    `PYR_ASSERT(issue_on_class_port, m_issue_valid[p],
                issue_class[p] <= CLASS_LOAD && PORT_MASK[issue_class[p]])
    `PYR_ASSERT(issue_live, m_issue_valid[p], known && live)
    `PYR_ASSERT(issue_once, m_issue_valid[p], !issued)

    for (genvar q = p + 1; q < ISSUE_WIDTH; q++) begin : g_pair
      `PYR_ASSERT(issue_distinct, m_issue_valid[p] && m_issue_valid[q],
                  issue_thread[p] != issue_thread[q] || issue_rob[p] != issue_rob[q])
    end
  end

  // Check that every live load gets its hit or miss
  //
  // The test of a missing resolution turns this check off, because it leaves
  // one off on purpose to see the block recover.
  localparam LDRES_DELAY = LAT_LOAD - 2;

`ifdef FORMAL
  wire ldres_required = 1'b1;
`else
  logic ldres_required;

  initial begin
    string test;
    ldres_required = 1'b1;
    if ($value$plusargs("test=%s", test) && test == "missing_resolution") ldres_required = 1'b0;
  end
`endif

  for (genvar p = 0; p < ISSUE_WIDTH; p++) begin : g_load
    localparam [MASK_BITS-1:0] PORT_MASK = PORT_CLASSES[p*MASK_BITS+:MASK_BITS];
    if (PORT_MASK[MASK_LOAD]) begin : g_used
      localparam INDEX = pyr_load_index(PORT_CLASSES, p);
      logic [LDRES_DELAY-1:0] load_q;
      logic [THREAD_BITS-1:0] thread_q[LDRES_DELAY];
      logic [ROB_BITS-1:0] rob_q[LDRES_DELAY];
      logic [THREAD_BITS-1:0] load_thread;
      logic [ROB_BITS-1:0] load_rob;
      logic load_live;
      logic owed;

      // Follow each load from its issue port to its resolution cycle
      always_ff @(posedge clk) begin
        if (rst) begin
          load_q <= '0;
        end else begin
          load_q[0] <= m_issue_valid[p] && issue_class[p] == CLASS_LOAD;
          for (int d = 1; d < LDRES_DELAY; d++) load_q[d] <= load_q[d-1];
        end
        thread_q[0] <= issue_thread[p];
        rob_q[0] <= issue_rob[p];
        for (int d = 1; d < LDRES_DELAY; d++) begin
          thread_q[d] <= thread_q[d-1];
          rob_q[d] <= rob_q[d-1];
        end
      end

      assign load_thread = thread_q[LDRES_DELAY-1];
      assign load_rob = rob_q[LDRES_DELAY-1];
      assign load_live = live_reg[micro_op(load_thread, load_rob)];
      assign owed = load_q[LDRES_DELAY-1] && load_live && !removed(load_thread, load_rob);

      `PYR_ASSUME(env_ldres_present, ldres_required && owed, s_ldres_valid[INDEX])
      `PYR_ASSUME(env_ldres_issued, s_ldres_valid[INDEX], load_q[LDRES_DELAY-1])
    end
  end

  // Check completion lanes
  for (genvar k = 0; k < COMPLETION_LANES; k++) begin : g_lane
    logic known;
    logic live;
    logic issued;

    assign known  = int'(cmpl_thread[k]) < THREADS;
    assign live   = live_reg[micro_op(cmpl_thread[k], cmpl_rob[k])];
    assign issued = issued_reg[micro_op(cmpl_thread[k], cmpl_rob[k])];

    `PYR_ASSERT(cmpl_live, m_cmpl_valid[k], known && live)
    `PYR_ASSERT(cmpl_issued, m_cmpl_valid[k], issued)

    for (genvar j = k + 1; j < COMPLETION_LANES; j++) begin : g_pair
      `PYR_ASSERT(cmpl_distinct, m_cmpl_valid[k] && m_cmpl_valid[j],
                  cmpl_thread[k] != cmpl_thread[j] || cmpl_rob[k] != cmpl_rob[j])
    end
  end

  // Check that no port owes two results in one cycle
  logic [LAT_MAX-1:0] stage_valid[ISSUE_WIDTH];
  logic [CLASS_BITS-1:0] stage_class[ISSUE_WIDTH][LAT_MAX];

  for (genvar p = 0; p < ISSUE_WIDTH; p++) begin : g_result
    int due;

    always_comb begin
      due = 0;
      for (int a = 0; a < LAT_MAX; a++) begin
        if (stage_valid[p][a] && pyr_latency(stage_class[p][a]) == a + 1) due++;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        stage_valid[p] <= '0;
      end else begin
        stage_valid[p] <= {stage_valid[p][LAT_MAX-2:0], m_issue_valid[p]};
      end
      stage_class[p][0] <= issue_class[p];
      for (int a = 1; a < LAT_MAX; a++) stage_class[p][a] <= stage_class[p][a-1];
    end

    `PYR_ASSERT(result_once, 1'b1, due <= 1)
  end

  // Check that an issued micro-op completes by X+L+2
  //
  // The count reads 1 in the cycle after the issue. A flush up to X+L+1
  // excuses the micro-op, and a load that missed leaves for the fill path.
  localparam WAIT_BITS = $clog2(LAT_MAX + 3);

  logic [ MICRO_OPS-1:0] waiting_reg;
  logic [ WAIT_BITS-1:0] waited_reg  [MICRO_OPS];
  logic [CLASS_BITS-1:0] wait_class  [MICRO_OPS];
  logic [ MICRO_OPS-1:0] missed_reg;
  logic [ MICRO_OPS-1:0] missed;
  logic [ MICRO_OPS-1:0] completing;
  logic [ MICRO_OPS-1:0] issuing;
  logic [ MICRO_OPS-1:0] flushed;

  // Issue port of each load port
  function automatic int load_port_issue(input int index);
    int count = 0;
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      if (PORT_CLASSES[p*MASK_BITS+MASK_LOAD]) begin
        if (count == index) return p;
        count++;
      end
    end
    return 0;
  endfunction

  // Loads on their way to their resolution
  logic [LDRES_DELAY-1:0] load_valid[LOAD_PORTS];
  logic [THREAD_BITS-1:0] load_thread[LOAD_PORTS][LDRES_DELAY];
  logic [ROB_BITS-1:0] load_rob[LOAD_PORTS][LDRES_DELAY];

  for (genvar n = 0; n < LOAD_PORTS; n++) begin : g_ldres
    localparam ISSUE_PORT = load_port_issue(n);

    always_ff @(posedge clk) begin
      if (rst) begin
        load_valid[n] <= '0;
      end else begin
        load_valid[n][0] <= m_issue_valid[ISSUE_PORT] && issue_class[ISSUE_PORT] == CLASS_LOAD;
        for (int i = 1; i < LDRES_DELAY; i++) load_valid[n][i] <= load_valid[n][i-1];
      end
      load_thread[n][0] <= issue_thread[ISSUE_PORT];
      load_rob[n][0] <= issue_rob[ISSUE_PORT];
      for (int i = 1; i < LDRES_DELAY; i++) begin
        load_thread[n][i] <= load_thread[n][i-1];
        load_rob[n][i] <= load_rob[n][i-1];
      end
    end
  end

  always_comb begin
    completing = '0;
    issuing = '0;
    flushed = '0;
    missed = '0;
    for (int k = 0; k < COMPLETION_LANES; k++) begin
      if (m_cmpl_valid[k]) completing[micro_op(cmpl_thread[k], cmpl_rob[k])] = 1'b1;
    end
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      if (m_issue_valid[p]) issuing[micro_op(issue_thread[p], issue_rob[p])] = 1'b1;
    end
    if (s_flush_valid && int'(s_flush_thread) < THREADS) begin
      for (int r = 0; r < ROB_IDS; r++) begin
        if (rob_younger(ROB_BITS'(r), s_flush_rob)) flushed[int'(s_flush_thread)*ROB_IDS+r] = 1'b1;
      end
    end
    for (int n = 0; n < LOAD_PORTS; n++) begin
      if (load_valid[n][LDRES_DELAY-1] && s_ldres_valid[n] && !s_ldres_hit[n]) begin
        missed[micro_op(load_thread[n][LDRES_DELAY-1], load_rob[n][LDRES_DELAY-1])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting_reg <= '0;
      missed_reg  <= '0;
    end else begin
      waiting_reg <= (waiting_reg | (issuing & live_reg)) & ~completing & ~flushed & ~missed_reg;
      missed_reg  <= missed;
    end
    for (int m = 0; m < MICRO_OPS; m++) begin
      if (!waiting_reg[m]) begin
        waited_reg[m] <= WAIT_BITS'(1);
      end else if (waited_reg[m] != '1) begin
        waited_reg[m] <= waited_reg[m] + 1'b1;
      end
    end
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      if (m_issue_valid[p]) wait_class[micro_op(issue_thread[p], issue_rob[p])] <= issue_class[p];
    end
  end

  logic [MICRO_OPS-1:0] late;

  // A load the test leaves unresolved on purpose has no deadline
  always_comb begin
    for (int m = 0; m < MICRO_OPS; m++) begin
      late[m] = waiting_reg[m] && waited_reg[m] >= WAIT_BITS'(pyr_latency(wait_class[m]) + 2) &&
          !completing[m] && (ldres_required || wait_class[m] != CLASS_LOAD);
    end
  end

  `PYR_ASSERT(cmpl_in_time, 1'b1, late == '0)

endmodule

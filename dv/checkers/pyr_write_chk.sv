// Result write checker

`include "pyr_chk_macros.svh"

module pyr_write_chk #(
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

    // Read stage
    input wire [ISSUE_WIDTH-1:0] rd_pass,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] rd_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] rd_rob,
    input wire [ISSUE_WIDTH-1:0] rd_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_dest_tag,
    input wire [ISSUE_WIDTH*2-1:0] rd_class,
    input wire [ISSUE_WIDTH-1:0] rd_hold,

    // Issue ports
    input wire [ISSUE_WIDTH-1:0] m_issue_valid,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] m_issue_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] m_issue_rob,
    input wire [ISSUE_WIDTH*2-1:0] m_issue_class,
    input wire [ISSUE_WIDTH-1:0] m_issue_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] m_issue_dest_tag,

    // Load resolution
    input wire [pyr_load_ports(PORT_CLASSES)-1:0] s_ldres_valid,
    input wire [pyr_load_ports(PORT_CLASSES)-1:0] s_ldres_hit,

    // Flush
    input wire s_flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Write lanes
    input wire [2*ISSUE_WIDTH:0] wr_valid,
    input wire [(2*ISSUE_WIDTH+1)*$clog2(PREGS)-1:0] wr_tag
);

  `include "pyr_defs.vh"
  `include "pyr_chk_functions.svh"

  localparam RESULT_LANES = 2 * ISSUE_WIDTH;
  localparam LDRES_DELAY = LAT_LOAD - 2;

  typedef struct packed {
    logic valid;
    logic [PORT_BITS-1:0] port;
    logic [THREAD_BITS-1:0] thread;
    logic [ROB_BITS-1:0] rob;
  } writer_t;

  typedef struct packed {
    logic issued;
    logic valid;
    logic [THREAD_BITS-1:0] thread;
    logic [ROB_BITS-1:0] rob;
    logic dest_valid;
    logic [TAG_BITS-1:0] tag;
  } load_t;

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

  // The test of a missing resolution turns the resolution check off, because
  // it leaves one off on purpose to see the block recover.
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

  // Loads on their way to their resolution, one stage per cycle
  load_t load_reg[LOAD_PORTS][LDRES_DELAY];
  load_t resolved[LOAD_PORTS];
  logic [LOAD_PORTS-1:0] missed;

  for (genvar n = 0; n < LOAD_PORTS; n++) begin : g_load
    localparam ISSUE_PORT = load_port_issue(n);
    load_t issued;

    always_comb begin
      issued.issued = m_issue_valid[ISSUE_PORT]
          && m_issue_class[ISSUE_PORT*CLASS_BITS+:CLASS_BITS] == CLASS_LOAD;
      issued.valid = issued.issued;
      issued.thread = m_issue_thread[ISSUE_PORT*THREAD_BITS+:THREAD_BITS];
      issued.rob = m_issue_rob[ISSUE_PORT*ROB_BITS+:ROB_BITS];
      issued.dest_valid = m_issue_dest_valid[ISSUE_PORT];
      issued.tag = m_issue_dest_tag[ISSUE_PORT*TAG_BITS+:TAG_BITS];
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        for (int i = 0; i < LDRES_DELAY; i++) load_reg[n][i] <= '0;
      end else begin
        load_reg[n][0] <= issued;
        if (removed(issued.thread, issued.rob)) begin
          load_reg[n][0].valid <= 1'b0;
        end
        for (int i = 1; i < LDRES_DELAY; i++) begin
          load_reg[n][i] <= load_reg[n][i-1];
          if (removed(load_reg[n][i-1].thread, load_reg[n][i-1].rob)) begin
            load_reg[n][i].valid <= 1'b0;
          end
        end
      end
    end

    logic due;

    assign resolved[n] = load_reg[n][LDRES_DELAY-1];
    assign missed[n] = resolved[n].valid && resolved[n].dest_valid
        && s_ldres_valid[n] && !s_ldres_hit[n];
    assign due = resolved[n].valid && !removed(resolved[n].thread, resolved[n].rob);

    // Check resolution timing, which a removed load may skip
    `PYR_ASSUME(env_ldres_presented, ldres_required && due, s_ldres_valid[n])
    `PYR_ASSUME(env_ldres_timed, s_ldres_valid[n], resolved[n].issued)
  end

  // Micro-ops past their read stage whose write is still owed, one per tag
  writer_t writer_reg [PREGS];
  writer_t writer_next[PREGS];

  always_comb begin
    writer_next = writer_reg;

    // Clear tags written on result and hold lanes
    for (int k = 0; k < RESULT_LANES; k++) begin
      if (wr_valid[k]) writer_next[wr_tag[k*TAG_BITS+:TAG_BITS]].valid = 1'b0;
    end

    // Clear missed loads, which write through a fill instead
    for (int n = 0; n < LOAD_PORTS; n++) begin
      if (missed[n] && writer_reg[resolved[n].tag].thread == resolved[n].thread
          && writer_reg[resolved[n].tag].rob == resolved[n].rob) begin
        writer_next[resolved[n].tag].valid = 1'b0;
      end
    end

    // Record micro-ops leaving the read stage
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      if (rd_pass[p] && rd_dest_valid[p]) begin
        writer_next[rd_dest_tag[p*TAG_BITS+:TAG_BITS]] = '{
            valid: 1'b1,
            port: PORT_BITS'(p),
            thread: rd_thread[p*THREAD_BITS+:THREAD_BITS],
            rob: rd_rob[p*ROB_BITS+:ROB_BITS]
        };
      end
    end

    // Remove micro-ops the flush removes
    for (int t = 0; t < PREGS; t++) begin
      if (removed(writer_next[t].thread, writer_next[t].rob)) begin
        writer_next[t].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int t = 0; t < PREGS; t++) writer_reg[t] <= '0;
    end else begin
      writer_reg <= writer_next;
    end
  end

  // Check each result and hold lane against the owed writes
  for (genvar k = 0; k < RESULT_LANES; k++) begin : g_lane
    localparam PORT = k % ISSUE_WIDTH;
    writer_t writer;

    assign writer = writer_reg[wr_tag[k*TAG_BITS+:TAG_BITS]];

    `PYR_ASSERT(write_owed, wr_valid[k], writer.valid && int'(writer.port) == PORT)
    `PYR_ASSERT(write_not_flushed, wr_valid[k] && writer.valid, !removed(writer.thread, writer.rob))
  end

  // Micro-ops that left their read stage, by port and cycles since
  //
  // Age a holds the micro-op that passed a cycles ago. Its direct write is
  // due at age L + 1 and its held write at age L + 2. A flush or a load miss
  // takes it out, so a write no passed micro-op owes shows a killed, flushed
  // or missed micro-op being written.
  localparam AGES = LAT_MAX + 2;

  typedef struct packed {
    logic owed;
    logic [CLASS_BITS-1:0] op_class;
    logic dest_valid;
    logic [TAG_BITS-1:0] tag;
    logic hold;
    logic [THREAD_BITS-1:0] thread;
    logic [ROB_BITS-1:0] rob;
  } passed_t;

  // A pass ignores the flush of its own cycle, so the flush is applied here
  for (genvar p = 0; p < ISSUE_WIDTH; p++) begin : g_kill
    localparam LOAD_PORT = PORT_CLASSES[p*MASK_BITS+MASK_LOAD];
    localparam LOAD_INDEX = pyr_load_index(PORT_CLASSES, p);

    passed_t passed_reg[AGES];
    logic [AGES-1:0] gone;
    logic direct_owed;
    logic held_owed;

    always_comb begin
      direct_owed = 1'b0;
      held_owed   = 1'b0;
      for (int a = 0; a < AGES; a++) begin
        gone[a] = removed(passed_reg[a].thread, passed_reg[a].rob);
        if (LOAD_PORT && a + 1 == LDRES_DELAY + 1 && passed_reg[a].op_class == CLASS_LOAD
            && s_ldres_valid[LOAD_INDEX] && !s_ldres_hit[LOAD_INDEX]) begin
          gone[a] = 1'b1;
        end
        if (passed_reg[a].owed && !removed(
                passed_reg[a].thread, passed_reg[a].rob
            ) && passed_reg[a].dest_valid) begin
          if (!passed_reg[a].hold && pyr_latency(
                  passed_reg[a].op_class
              ) + 1 == a + 1 && passed_reg[a].tag == wr_tag[p*TAG_BITS+:TAG_BITS]) begin
            direct_owed = 1'b1;
          end
          if (passed_reg[a].hold && pyr_latency(
                  passed_reg[a].op_class
              ) + 2 == a + 1 &&
                  passed_reg[a].tag == wr_tag[(ISSUE_WIDTH+p)*TAG_BITS+:TAG_BITS]) begin
            held_owed = 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        for (int a = 0; a < AGES; a++) passed_reg[a] <= '0;
      end else begin
        passed_reg[0] <= '{
            owed: rd_pass[p] && !removed(
                rd_thread[p*THREAD_BITS+:THREAD_BITS], rd_rob[p*ROB_BITS+:ROB_BITS]
            ),
            op_class: rd_class[p*CLASS_BITS+:CLASS_BITS],
            dest_valid: rd_dest_valid[p],
            tag: rd_dest_tag[p*TAG_BITS+:TAG_BITS],
            hold: rd_hold[p],
            thread: rd_thread[p*THREAD_BITS+:THREAD_BITS],
            rob: rd_rob[p*ROB_BITS+:ROB_BITS]
        };
        for (int a = 1; a < AGES; a++) begin
          passed_reg[a] <= passed_reg[a-1];
          if (gone[a-1]) passed_reg[a].owed <= 1'b0;
        end
      end
    end

    `PYR_ASSERT(kill_write_direct, wr_valid[p], direct_owed)
    `PYR_ASSERT(kill_write_held, wr_valid[ISSUE_WIDTH+p], held_owed)
  end

endmodule

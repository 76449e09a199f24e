// Pyracantha-RF top-level testbench

module pyr_tb_top #(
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

  import pyr_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.302ns;

  logic clk;

  initial clk = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  pyr_tb_if tb (.clk(clk));

  // Flat port vectors
  wire [ISSUE_WIDTH-1:0] s_disp_valid;
  wire [THREADS-1:0] s_disp_ready;
  wire [ISSUE_WIDTH*THREAD_BITS-1:0] s_disp_thread;
  wire [ISSUE_WIDTH*ROB_BITS-1:0] s_disp_rob;
  wire [ISSUE_WIDTH*OP_BITS-1:0] s_disp_opcode;
  wire [ISSUE_WIDTH*CLASS_BITS-1:0] s_disp_class;
  wire [ISSUE_WIDTH-1:0] s_disp_src0_valid;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] s_disp_src0_tag;
  wire [ISSUE_WIDTH-1:0] s_disp_src0_ready;
  wire [ISSUE_WIDTH-1:0] s_disp_src1_valid;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] s_disp_src1_tag;
  wire [ISSUE_WIDTH-1:0] s_disp_src1_ready;
  wire [ISSUE_WIDTH-1:0] s_disp_dest_valid;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] s_disp_dest_tag;

  wire [ISSUE_WIDTH-1:0] m_issue_valid;
  wire [ISSUE_WIDTH*THREAD_BITS-1:0] m_issue_thread;
  wire [ISSUE_WIDTH*ROB_BITS-1:0] m_issue_rob;
  wire [ISSUE_WIDTH*OP_BITS-1:0] m_issue_opcode;
  wire [ISSUE_WIDTH*CLASS_BITS-1:0] m_issue_class;
  wire [ISSUE_WIDTH-1:0] m_issue_dest_valid;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] m_issue_dest_tag;
  wire [ISSUE_WIDTH*DATA_BITS-1:0] m_issue_operand0;
  wire [ISSUE_WIDTH*DATA_BITS-1:0] m_issue_operand1;

  wire [ISSUE_WIDTH-1:0] s_result_valid;
  wire [ISSUE_WIDTH*DATA_BITS-1:0] s_result_data;
  wire [LOAD_PORTS-1:0] s_ldres_valid;
  wire [LOAD_PORTS-1:0] s_ldres_hit;

  wire [COMPLETION_LANES-1:0] m_cmpl_valid;
  wire [COMPLETION_LANES*THREAD_BITS-1:0] m_cmpl_thread;
  wire [COMPLETION_LANES*ROB_BITS-1:0] m_cmpl_rob;

  wire [COUNT_BITS-1:0] perf_selected;
  wire [COUNT_BITS-1:0] perf_kill_read;
  wire [COUNT_BITS-1:0] perf_kill_write;
  wire [COUNT_BITS-1:0] perf_kill_group;
  wire [COUNT_BITS:0] perf_kill_miss;

  // Slice the bundle per slot
  genvar p;
  generate
    for (p = 0; p < 8; p = p + 1) begin : g_slot
      if (p < ISSUE_WIDTH) begin : g_used
        assign s_disp_valid[p] = tb.disp_valid[p];
        assign s_disp_thread[p*THREAD_BITS+:THREAD_BITS] = tb.disp_thread[p][THREAD_BITS-1:0];
        assign s_disp_rob[p*ROB_BITS+:ROB_BITS] = tb.disp_rob[p][ROB_BITS-1:0];
        assign s_disp_opcode[p*OP_BITS+:OP_BITS] = tb.disp_opcode[p][OP_BITS-1:0];
        assign s_disp_class[p*CLASS_BITS+:CLASS_BITS] = tb.disp_class[p];
        assign s_disp_src0_valid[p] = tb.disp_src_valid[p][0];
        assign s_disp_src0_tag[p*TAG_BITS+:TAG_BITS] = tb.disp_src_tag[p][0][TAG_BITS-1:0];
        assign s_disp_src0_ready[p] = tb.disp_src_ready[p][0];
        assign s_disp_src1_valid[p] = tb.disp_src_valid[p][1];
        assign s_disp_src1_tag[p*TAG_BITS+:TAG_BITS] = tb.disp_src_tag[p][1][TAG_BITS-1:0];
        assign s_disp_src1_ready[p] = tb.disp_src_ready[p][1];
        assign s_disp_dest_valid[p] = tb.disp_dest_valid[p];
        assign s_disp_dest_tag[p*TAG_BITS+:TAG_BITS] = tb.disp_dest_tag[p][TAG_BITS-1:0];

        assign tb.issue_valid[p] = m_issue_valid[p];
        assign tb.issue_thread[p] = 3'(m_issue_thread[p*THREAD_BITS+:THREAD_BITS]);
        assign tb.issue_rob[p] = 16'(m_issue_rob[p*ROB_BITS+:ROB_BITS]);
        assign tb.issue_opcode[p] = 32'(m_issue_opcode[p*OP_BITS+:OP_BITS]);
        assign tb.issue_class[p] = m_issue_class[p*CLASS_BITS+:CLASS_BITS];
        assign tb.issue_dest_valid[p] = m_issue_dest_valid[p];
        assign tb.issue_dest_tag[p] = 9'(m_issue_dest_tag[p*TAG_BITS+:TAG_BITS]);
        assign tb.issue_operand[p][0] = 64'(m_issue_operand0[p*DATA_BITS+:DATA_BITS]);
        assign tb.issue_operand[p][1] = 64'(m_issue_operand1[p*DATA_BITS+:DATA_BITS]);

        assign s_result_valid[p] = tb.result_valid[p];
        assign s_result_data[p*DATA_BITS+:DATA_BITS] = tb.result_data[p][DATA_BITS-1:0];
      end else begin : g_unused
        assign tb.issue_valid[p] = 1'b0;
        assign tb.issue_thread[p] = '0;
        assign tb.issue_rob[p] = '0;
        assign tb.issue_opcode[p] = '0;
        assign tb.issue_class[p] = '0;
        assign tb.issue_dest_valid[p] = 1'b0;
        assign tb.issue_dest_tag[p] = '0;
        assign tb.issue_operand[p][0] = '0;
        assign tb.issue_operand[p][1] = '0;
      end
    end

    for (p = 0; p < 8; p = p + 1) begin : g_thread
      if (p < THREADS) begin : g_used
        assign tb.disp_ready[p] = s_disp_ready[p];
      end else begin : g_unused
        assign tb.disp_ready[p] = 1'b0;
      end
    end

    for (p = 0; p < LOAD_PORTS; p = p + 1) begin : g_load
      assign s_ldres_valid[p] = tb.ldres_valid[p];
      assign s_ldres_hit[p]   = tb.ldres_hit[p];
    end

    for (p = 0; p < 17; p = p + 1) begin : g_lane
      if (p < COMPLETION_LANES) begin : g_used
        assign tb.cmpl_valid[p] = m_cmpl_valid[p];
        assign tb.cmpl_thread[p] = 3'(m_cmpl_thread[p*THREAD_BITS+:THREAD_BITS]);
        assign tb.cmpl_rob[p] = 16'(m_cmpl_rob[p*ROB_BITS+:ROB_BITS]);
      end else begin : g_unused
        assign tb.cmpl_valid[p] = 1'b0;
        assign tb.cmpl_thread[p] = '0;
        assign tb.cmpl_rob[p] = '0;
      end
    end
  endgenerate

  assign tb.perf_selected   = 4'(perf_selected);
  assign tb.perf_kill_read  = 4'(perf_kill_read);
  assign tb.perf_kill_write = 4'(perf_kill_write);
  assign tb.perf_kill_group = 4'(perf_kill_group);
  assign tb.perf_kill_miss  = 5'(perf_kill_miss);

  pyr_top #(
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
      .rst(tb.rst),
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
      .s_fill_valid(tb.fill_valid),
      .s_fill_ready(tb.fill_ready),
      .s_fill_thread(tb.fill_thread[THREAD_BITS-1:0]),
      .s_fill_rob(tb.fill_rob[ROB_BITS-1:0]),
      .s_fill_dest_valid(tb.fill_dest_valid),
      .s_fill_tag(tb.fill_tag[TAG_BITS-1:0]),
      .s_fill_data(tb.fill_data[DATA_BITS-1:0]),
      .s_flush_valid(tb.flush_valid),
      .s_flush_thread(tb.flush_thread[THREAD_BITS-1:0]),
      .s_flush_rob(tb.flush_rob[ROB_BITS-1:0]),
      .m_cmpl_valid(m_cmpl_valid),
      .m_cmpl_thread(m_cmpl_thread),
      .m_cmpl_rob(m_cmpl_rob),
      .perf_selected(perf_selected),
      .perf_kill_read(perf_kill_read),
      .perf_kill_write(perf_kill_write),
      .perf_kill_group(perf_kill_group),
      .perf_kill_miss(perf_kill_miss),
      .perf_guard(tb.perf_guard)
  );

  // Build configuration
  function automatic pyr_tb_cfg make_cfg();
    pyr_tb_cfg cfg = new();
    cfg.threads = THREADS;
    cfg.pregs = PREGS;
    cfg.banks = BANKS;
    cfg.read_ports = READ_PORTS;
    cfg.write_ports = WRITE_PORTS;
    cfg.issue_width = ISSUE_WIDTH;
    cfg.data_bits = DATA_BITS;
    cfg.iq_entries = IQ_ENTRIES;
    cfg.iq_thread_cap = IQ_THREAD_CAP;
    cfg.lat_alu = LAT_ALU;
    cfg.lat_mul = LAT_MUL;
    cfg.lat_load = LAT_LOAD;
    cfg.bypass_skip = BYPASS_SKIP;
    cfg.read_share = READ_SHARE;
    cfg.rob_bits = ROB_BITS;
    cfg.op_bits = OP_BITS;
    cfg.guard_kills = GUARD_KILLS;
    cfg.guard_wait = GUARD_WAIT;
    cfg.set_port_classes(24'(PORT_CLASSES));
    return cfg;
  endfunction

  // Run the selected test
  initial begin : run
    pyr_tb_env env;
    tb.rst = 1'b1;
    env = new(make_cfg(), tb);
    env.run_test(pyr_create_test(env.test_name, env));
    $finish;
  end
endmodule

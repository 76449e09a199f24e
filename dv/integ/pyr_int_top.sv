// Rename engine and register file integration testbench

module pyr_int_top #(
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
    parameter AREGS = 32,
    parameter CKPTS = 8
);

  `include "pyr_defs.vh"

  import pyr_tb_pkg::*;
  import pyr_int_pkg::*;

  // The engine renames a dispatch group of the register file per cycle and
  // has one written lane for each write lane of the register file
  localparam WIDTH = ISSUE_WIDTH;
  localparam WR_LANES = COMPLETION_LANES;
  localparam AREG_BITS = $clog2(AREGS);

  localparam realtime HALF_PERIOD = 1.302ns;

  logic clk;

  initial clk = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  pyr_int_if tb (.clk(clk));

  // Rename input
  wire [WIDTH-1:0] s_ren_valid;
  wire [THREADS-1:0] s_ren_ready;
  wire [THREAD_BITS-1:0] s_ren_thread;
  wire [WIDTH*OP_BITS-1:0] s_ren_opcode;
  wire [WIDTH*CLASS_BITS-1:0] s_ren_class;
  wire [WIDTH-1:0] s_ren_ckpt;
  wire [WIDTH-1:0] s_ren_src0_valid;
  wire [WIDTH*AREG_BITS-1:0] s_ren_src0_areg;
  wire [WIDTH-1:0] s_ren_src1_valid;
  wire [WIDTH*AREG_BITS-1:0] s_ren_src1_areg;
  wire [WIDTH-1:0] s_ren_dest_valid;
  wire [WIDTH*AREG_BITS-1:0] s_ren_dest_areg;

  // Dispatch, from the engine to the register file
  wire [WIDTH-1:0] disp_valid;
  wire [THREADS-1:0] disp_ready;
  wire [WIDTH*THREAD_BITS-1:0] disp_thread;
  wire [WIDTH*ROB_BITS-1:0] disp_rob;
  wire [WIDTH*OP_BITS-1:0] disp_opcode;
  wire [WIDTH*CLASS_BITS-1:0] disp_class;
  wire [WIDTH-1:0] disp_src0_valid;
  wire [WIDTH*TAG_BITS-1:0] disp_src0_tag;
  wire [WIDTH-1:0] disp_src0_ready;
  wire [WIDTH-1:0] disp_src1_valid;
  wire [WIDTH*TAG_BITS-1:0] disp_src1_tag;
  wire [WIDTH-1:0] disp_src1_ready;
  wire [WIDTH-1:0] disp_dest_valid;
  wire [WIDTH*TAG_BITS-1:0] disp_dest_tag;

  // Written lanes and commit
  wire [WR_LANES-1:0] written_valid;
  wire [WR_LANES*TAG_BITS-1:0] written_tag;
  wire [WIDTH-1:0] s_cmt_valid;
  wire [THREAD_BITS-1:0] s_cmt_thread;
  wire [WIDTH*ROB_BITS-1:0] s_cmt_rob;

  // Engine events, left to its own checkers
  wire [$clog2(WIDTH+1)-1:0] perf_renamed;
  wire [THREADS-1:0] perf_stall_free;
  wire [THREADS-1:0] perf_stall_log;
  wire [THREADS-1:0] perf_stall_recover;
  wire [THREADS-1:0] perf_stall_down;
  wire perf_ckpt_miss;
  wire [THREADS-1:0] perf_walk;

  // Register file issue, result and completion ports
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
  wire perf_guard;

  // Take the write lanes from inside the register file
  assign written_valid = u_regfile.wr_valid;
  assign written_tag   = u_regfile.wr_tag;

  // Slice the bundle per slot
  genvar p;
  generate
    for (p = 0; p < 8; p = p + 1) begin : g_slot
      if (p < WIDTH) begin : g_used
        assign s_ren_valid[p] = tb.ren_valid[p];
        assign s_ren_opcode[p*OP_BITS+:OP_BITS] = tb.ren_opcode[p][OP_BITS-1:0];
        assign s_ren_class[p*CLASS_BITS+:CLASS_BITS] = tb.ren_class[p];
        assign s_ren_ckpt[p] = tb.ren_ckpt[p];
        assign s_ren_src0_valid[p] = tb.ren_src_valid[p][0];
        assign s_ren_src0_areg[p*AREG_BITS+:AREG_BITS] = tb.ren_src_areg[p][0][AREG_BITS-1:0];
        assign s_ren_src1_valid[p] = tb.ren_src_valid[p][1];
        assign s_ren_src1_areg[p*AREG_BITS+:AREG_BITS] = tb.ren_src_areg[p][1][AREG_BITS-1:0];
        assign s_ren_dest_valid[p] = tb.ren_dest_valid[p];
        assign s_ren_dest_areg[p*AREG_BITS+:AREG_BITS] = tb.ren_dest_areg[p][AREG_BITS-1:0];

        assign s_cmt_valid[p] = tb.cmt_valid[p];
        assign s_cmt_rob[p*ROB_BITS+:ROB_BITS] = tb.cmt_rob[p][ROB_BITS-1:0];

        assign tb.disp_valid[p] = disp_valid[p];
        assign tb.disp_thread[p] = 3'(disp_thread[p*THREAD_BITS+:THREAD_BITS]);
        assign tb.disp_rob[p] = 16'(disp_rob[p*ROB_BITS+:ROB_BITS]);
        assign tb.disp_opcode[p] = 32'(disp_opcode[p*OP_BITS+:OP_BITS]);
        assign tb.disp_class[p] = disp_class[p*CLASS_BITS+:CLASS_BITS];
        assign tb.disp_src_valid[p][0] = disp_src0_valid[p];
        assign tb.disp_src_tag[p][0] = 9'(disp_src0_tag[p*TAG_BITS+:TAG_BITS]);
        assign tb.disp_src_ready[p][0] = disp_src0_ready[p];
        assign tb.disp_src_valid[p][1] = disp_src1_valid[p];
        assign tb.disp_src_tag[p][1] = 9'(disp_src1_tag[p*TAG_BITS+:TAG_BITS]);
        assign tb.disp_src_ready[p][1] = disp_src1_ready[p];
        assign tb.disp_dest_valid[p] = disp_dest_valid[p];
        assign tb.disp_dest_tag[p] = 9'(disp_dest_tag[p*TAG_BITS+:TAG_BITS]);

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
        assign tb.disp_valid[p] = 1'b0;
        assign tb.disp_thread[p] = '0;
        assign tb.disp_rob[p] = '0;
        assign tb.disp_opcode[p] = '0;
        assign tb.disp_class[p] = '0;
        assign tb.disp_src_valid[p][0] = 1'b0;
        assign tb.disp_src_tag[p][0] = '0;
        assign tb.disp_src_ready[p][0] = 1'b0;
        assign tb.disp_src_valid[p][1] = 1'b0;
        assign tb.disp_src_tag[p][1] = '0;
        assign tb.disp_src_ready[p][1] = 1'b0;
        assign tb.disp_dest_valid[p] = 1'b0;
        assign tb.disp_dest_tag[p] = '0;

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
        assign tb.ren_ready[p]  = s_ren_ready[p];
        assign tb.disp_ready[p] = disp_ready[p];
      end else begin : g_unused
        assign tb.ren_ready[p]  = 1'b0;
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
        assign tb.written_valid[p] = written_valid[p];
        assign tb.written_tag[p] = 9'(written_tag[p*TAG_BITS+:TAG_BITS]);
      end else begin : g_unused
        assign tb.cmpl_valid[p] = 1'b0;
        assign tb.cmpl_thread[p] = '0;
        assign tb.cmpl_rob[p] = '0;
        assign tb.written_valid[p] = 1'b0;
        assign tb.written_tag[p] = '0;
      end
    end
  endgenerate

  assign s_ren_thread = tb.ren_thread[THREAD_BITS-1:0];
  assign s_cmt_thread = tb.cmt_thread[THREAD_BITS-1:0];

  pyr_rename #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_rename (
      .clk(clk),
      .rst(tb.rst),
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
      .m_disp_valid(disp_valid),
      .m_disp_ready(disp_ready),
      .m_disp_thread(disp_thread),
      .m_disp_rob(disp_rob),
      .m_disp_opcode(disp_opcode),
      .m_disp_class(disp_class),
      .m_disp_src0_valid(disp_src0_valid),
      .m_disp_src0_tag(disp_src0_tag),
      .m_disp_src0_ready(disp_src0_ready),
      .m_disp_src1_valid(disp_src1_valid),
      .m_disp_src1_tag(disp_src1_tag),
      .m_disp_src1_ready(disp_src1_ready),
      .m_disp_dest_valid(disp_dest_valid),
      .m_disp_dest_tag(disp_dest_tag),
      .s_wr_valid(written_valid),
      .s_wr_tag(written_tag),
      .s_cmt_valid(s_cmt_valid),
      .s_cmt_thread(s_cmt_thread),
      .s_cmt_rob(s_cmt_rob),
      .s_flush_valid(tb.flush_valid),
      .s_flush_thread(tb.flush_thread[THREAD_BITS-1:0]),
      .s_flush_rob(tb.flush_rob[ROB_BITS-1:0]),
      .perf_renamed(perf_renamed),
      .perf_stall_free(perf_stall_free),
      .perf_stall_log(perf_stall_log),
      .perf_stall_recover(perf_stall_recover),
      .perf_stall_down(perf_stall_down),
      .perf_ckpt_miss(perf_ckpt_miss),
      .perf_walk(perf_walk)
  );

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
  ) u_regfile (
      .clk(clk),
      .rst(tb.rst),
      .s_disp_valid(disp_valid),
      .s_disp_ready(disp_ready),
      .s_disp_thread(disp_thread),
      .s_disp_rob(disp_rob),
      .s_disp_opcode(disp_opcode),
      .s_disp_class(disp_class),
      .s_disp_src0_valid(disp_src0_valid),
      .s_disp_src0_tag(disp_src0_tag),
      .s_disp_src0_ready(disp_src0_ready),
      .s_disp_src1_valid(disp_src1_valid),
      .s_disp_src1_tag(disp_src1_tag),
      .s_disp_src1_ready(disp_src1_ready),
      .s_disp_dest_valid(disp_dest_valid),
      .s_disp_dest_tag(disp_dest_tag),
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
      .perf_guard(perf_guard)
  );

  // Build configuration
  function automatic pyr_int_cfg make_cfg();
    pyr_int_cfg cfg = new();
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
    cfg.aregs = AREGS;
    cfg.ckpts = CKPTS;
    cfg.wr_lanes = WR_LANES;
    return cfg;
  endfunction

  // Run the selected test
  initial begin : run
    pyr_int_env env;
    tb.rst = 1'b1;
    env = new(make_cfg(), tb);
    env.run();
    $finish;
  end
endmodule

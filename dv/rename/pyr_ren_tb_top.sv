// Rename engine testbench

module pyr_ren_tb_top #(
    parameter THREADS = 4,
    parameter AREGS = 32,
    parameter PREGS = 512,
    parameter WIDTH = 8,
    parameter ROB_BITS = 8,
    parameter CKPTS = 8,
    parameter WR_LANES = 17,
    parameter OP_BITS = 8
);

  `include "pyr_ren_defs.vh"

  import pyr_ren_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.302ns;

  logic clk;

  initial clk = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  pyr_ren_tb_if tb (.clk(clk));

  // Flat port vectors
  wire [WIDTH-1:0] s_ren_valid;
  wire [THREADS-1:0] s_ren_ready;
  wire [WIDTH*OP_BITS-1:0] s_ren_opcode;
  wire [WIDTH*CLASS_BITS-1:0] s_ren_class;
  wire [WIDTH-1:0] s_ren_ckpt;
  wire [WIDTH-1:0] s_ren_src0_valid;
  wire [WIDTH*AREG_BITS-1:0] s_ren_src0_areg;
  wire [WIDTH-1:0] s_ren_src1_valid;
  wire [WIDTH*AREG_BITS-1:0] s_ren_src1_areg;
  wire [WIDTH-1:0] s_ren_dest_valid;
  wire [WIDTH*AREG_BITS-1:0] s_ren_dest_areg;

  wire [WIDTH-1:0] m_disp_valid;
  wire [THREADS-1:0] m_disp_ready;
  wire [WIDTH*THREAD_BITS-1:0] m_disp_thread;
  wire [WIDTH*ROB_BITS-1:0] m_disp_rob;
  wire [WIDTH*OP_BITS-1:0] m_disp_opcode;
  wire [WIDTH*CLASS_BITS-1:0] m_disp_class;
  wire [WIDTH-1:0] m_disp_src0_valid;
  wire [WIDTH*TAG_BITS-1:0] m_disp_src0_tag;
  wire [WIDTH-1:0] m_disp_src0_ready;
  wire [WIDTH-1:0] m_disp_src1_valid;
  wire [WIDTH*TAG_BITS-1:0] m_disp_src1_tag;
  wire [WIDTH-1:0] m_disp_src1_ready;
  wire [WIDTH-1:0] m_disp_dest_valid;
  wire [WIDTH*TAG_BITS-1:0] m_disp_dest_tag;

  wire [WR_LANES-1:0] s_wr_valid;
  wire [WR_LANES*TAG_BITS-1:0] s_wr_tag;
  wire [WIDTH-1:0] s_cmt_valid;
  wire [WIDTH*ROB_BITS-1:0] s_cmt_rob;

  wire [COUNT_BITS-1:0] perf_renamed;
  wire [THREADS-1:0] perf_stall_free;
  wire [THREADS-1:0] perf_stall_log;
  wire [THREADS-1:0] perf_stall_recover;
  wire [THREADS-1:0] perf_stall_down;
  wire [THREADS-1:0] perf_walk;

  // Slice the bundle per slot, thread and lane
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

        assign tb.disp_valid[p] = m_disp_valid[p];
        assign tb.disp_thread[p] = 3'(m_disp_thread[p*THREAD_BITS+:THREAD_BITS]);
        assign tb.disp_rob[p] = 16'(m_disp_rob[p*ROB_BITS+:ROB_BITS]);
        assign tb.disp_opcode[p] = 32'(m_disp_opcode[p*OP_BITS+:OP_BITS]);
        assign tb.disp_class[p] = m_disp_class[p*CLASS_BITS+:CLASS_BITS];
        assign tb.disp_src_valid[p][0] = m_disp_src0_valid[p];
        assign tb.disp_src_tag[p][0] = 9'(m_disp_src0_tag[p*TAG_BITS+:TAG_BITS]);
        assign tb.disp_src_ready[p][0] = m_disp_src0_ready[p];
        assign tb.disp_src_valid[p][1] = m_disp_src1_valid[p];
        assign tb.disp_src_tag[p][1] = 9'(m_disp_src1_tag[p*TAG_BITS+:TAG_BITS]);
        assign tb.disp_src_ready[p][1] = m_disp_src1_ready[p];
        assign tb.disp_dest_valid[p] = m_disp_dest_valid[p];
        assign tb.disp_dest_tag[p] = 9'(m_disp_dest_tag[p*TAG_BITS+:TAG_BITS]);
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
      end
    end

    for (p = 0; p < 8; p = p + 1) begin : g_thread
      if (p < THREADS) begin : g_used
        assign m_disp_ready[p] = tb.disp_ready[p];
        assign tb.ren_ready[p] = s_ren_ready[p];
        assign tb.perf_stall_free[p] = perf_stall_free[p];
        assign tb.perf_stall_log[p] = perf_stall_log[p];
        assign tb.perf_stall_recover[p] = perf_stall_recover[p];
        assign tb.perf_stall_down[p] = perf_stall_down[p];
        assign tb.perf_walk[p] = perf_walk[p];
      end else begin : g_unused
        assign tb.ren_ready[p] = 1'b0;
        assign tb.perf_stall_free[p] = 1'b0;
        assign tb.perf_stall_log[p] = 1'b0;
        assign tb.perf_stall_recover[p] = 1'b0;
        assign tb.perf_stall_down[p] = 1'b0;
        assign tb.perf_walk[p] = 1'b0;
      end
    end

    for (p = 0; p < WR_LANES; p = p + 1) begin : g_lane
      assign s_wr_valid[p] = tb.wr_valid[p];
      assign s_wr_tag[p*TAG_BITS+:TAG_BITS] = tb.wr_tag[p][TAG_BITS-1:0];
    end
  endgenerate

  assign tb.perf_renamed = 4'(perf_renamed);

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
      .clk(clk),
      .rst(tb.rst),
      .s_ren_valid(s_ren_valid),
      .s_ren_ready(s_ren_ready),
      .s_ren_thread(tb.ren_thread[THREAD_BITS-1:0]),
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
      .s_cmt_thread(tb.cmt_thread[THREAD_BITS-1:0]),
      .s_cmt_rob(s_cmt_rob),
      .s_flush_valid(tb.flush_valid),
      .s_flush_thread(tb.flush_thread[THREAD_BITS-1:0]),
      .s_flush_rob(tb.flush_rob[ROB_BITS-1:0]),
      .perf_renamed(perf_renamed),
      .perf_stall_free(perf_stall_free),
      .perf_stall_log(perf_stall_log),
      .perf_stall_recover(perf_stall_recover),
      .perf_stall_down(perf_stall_down),
      .perf_ckpt_miss(tb.perf_ckpt_miss),
      .perf_walk(perf_walk)
  );

  // Build configuration
  function automatic pyr_ren_cfg make_cfg();
    pyr_ren_cfg cfg = new();
    cfg.threads = THREADS;
    cfg.aregs = AREGS;
    cfg.pregs = PREGS;
    cfg.width = WIDTH;
    cfg.rob_bits = ROB_BITS;
    cfg.ckpts = CKPTS;
    cfg.wr_lanes = WR_LANES;
    cfg.op_bits = OP_BITS;
    return cfg;
  endfunction

  // Run the selected test
  initial begin : run
    pyr_ren_env env;
    tb.rst = 1'b1;
    env = new(make_cfg(), tb);
    env.run_test(pyr_ren_create_test(env.test_name, env));
    $finish;
  end
endmodule

// Formal harness for pyr_top

module pyr_formal_top #(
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
    input wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_disp_thread,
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

    // Results, resolutions and fills
    input wire [ISSUE_WIDTH*DATA_BITS-1:0] s_result_data,
    input wire [pyr_formal_load_ports(PORT_CLASSES)-1:0] s_ldres_hit,
    input wire s_fill_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_fill_thread,
    input wire [ROB_BITS-1:0] s_fill_rob,
    input wire s_fill_dest_valid,
    input wire [$clog2(PREGS)-1:0] s_fill_tag,
    input wire [DATA_BITS-1:0] s_fill_data,

    // Flush
    input wire s_flush_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob
);

  // Count the load ports of a class mask vector
  function automatic integer pyr_formal_load_ports(input [3*ISSUE_WIDTH-1:0] classes);
    integer count;
    count = 0;
    for (integer p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      if (classes[3*p+2]) count = count + 1;
    end
    return count;
  endfunction

  // Field widths and counts, derived here rather than from the design
  localparam THREAD_BITS = (THREADS > 1) ? $clog2(THREADS) : 1;
  localparam TAG_BITS = $clog2(PREGS);
  localparam LANES = 2 * ISSUE_WIDTH + 1;
  localparam ROB_IDS = 1 << ROB_BITS;
  localparam WINDOW = ROB_IDS / 2;
  localparam MICRO_OPS = THREADS * ROB_IDS;
  localparam LOAD_PORTS = pyr_formal_load_ports(PORT_CLASSES);
  localparam LAT_MAX = (LAT_ALU > LAT_MUL)
      ? ((LAT_ALU > LAT_LOAD) ? LAT_ALU : LAT_LOAD)
      : ((LAT_MUL > LAT_LOAD) ? LAT_MUL : LAT_LOAD);
  localparam LAT_MIN = (LAT_ALU < LAT_MUL)
      ? ((LAT_ALU < LAT_LOAD) ? LAT_ALU : LAT_LOAD)
      : ((LAT_MUL < LAT_LOAD) ? LAT_MUL : LAT_LOAD);
  localparam WAIT_BITS = $clog2(LAT_MAX + 3);
  localparam [1:0] CLASS_MUL = 2'd1;
  localparam [1:0] CLASS_LOAD = 2'd2;

  // Latency of a class
  function automatic integer latency(input [1:0] class_code);
    case (class_code)
      CLASS_MUL: return LAT_MUL;
      CLASS_LOAD: return LAT_LOAD;
      default: return LAT_ALU;
    endcase
  endfunction

  // Compare ROB ids with their wrap bit
  function automatic logic younger(input [ROB_BITS-1:0] a, input [ROB_BITS-1:0] b);
    if (a[ROB_BITS-1] == b[ROB_BITS-1]) return a[ROB_BITS-2:0] > b[ROB_BITS-2:0];
    return a[ROB_BITS-2:0] < b[ROB_BITS-2:0];
  endfunction

  // Design under test
  wire [THREADS-1:0] s_disp_ready;
  wire [ISSUE_WIDTH-1:0] m_issue_valid;
  wire [ISSUE_WIDTH*THREAD_BITS-1:0] m_issue_thread;
  wire [ISSUE_WIDTH*ROB_BITS-1:0] m_issue_rob;
  wire [ISSUE_WIDTH*OP_BITS-1:0] m_issue_opcode;
  wire [ISSUE_WIDTH*2-1:0] m_issue_class;
  wire [ISSUE_WIDTH-1:0] m_issue_dest_valid;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] m_issue_dest_tag;
  wire [ISSUE_WIDTH*DATA_BITS-1:0] m_issue_operand0;
  wire [ISSUE_WIDTH*DATA_BITS-1:0] m_issue_operand1;
  wire [ISSUE_WIDTH-1:0] s_result_valid;
  wire [LOAD_PORTS-1:0] s_ldres_valid;
  wire s_fill_ready;
  wire [LANES-1:0] m_cmpl_valid;
  wire [LANES*THREAD_BITS-1:0] m_cmpl_thread;
  wire [LANES*ROB_BITS-1:0] m_cmpl_rob;
  wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_selected;
  wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_read;
  wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_write;
  wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_group;
  wire [$clog2(2*ISSUE_WIDTH+1)-1:0] perf_kill_miss;
  wire perf_guard;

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


  // Reset in the first cycle only
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  env_reset_first :
  assume property (@(posedge clk) rst == !started_reg);

  // Flush fields
  wire flush_known = s_flush_valid && int'(s_flush_thread) < THREADS;

  // Micro-op table, one entry per thread and ROB id
  //
  // An entry is live from dispatch until its completion is reported or a
  // flush removes it. The table also holds what the execution and load
  // units need to answer for it.
  reg [MICRO_OPS-1:0] live_reg;
  reg [MICRO_OPS-1:0] dest_valid_reg;
  reg [MICRO_OPS*TAG_BITS-1:0] dest_tag_reg;
  reg [MICRO_OPS-1:0] issued_reg;
  reg [MICRO_OPS-1:0] fill_owed_reg;
  reg [MICRO_OPS-1:0] fill_pending_reg;
  reg [MICRO_OPS-1:0] waiting_reg;
  reg [MICRO_OPS*WAIT_BITS-1:0] wait_reg;
  reg [MICRO_OPS*2-1:0] class_reg;
  reg [THREADS*ROB_BITS-1:0] next_rob_reg;
  reg [PREGS-1:0] named_reg;

  wire [MICRO_OPS-1:0] completing;
  wire [MICRO_OPS-1:0] removed;
  wire [MICRO_OPS-1:0] dispatched;
  wire [MICRO_OPS-1:0] issuing;
  wire [MICRO_OPS-1:0] live_after;
  wire [MICRO_OPS-1:0] fill_marked;
  wire [MICRO_OPS-1:0] fill_offered;
  wire [MICRO_OPS-1:0] fill_completing;

  genvar m;
  generate
    for (m = 0; m < MICRO_OPS; m = m + 1) begin : g_uop
      localparam [THREAD_BITS-1:0] THREAD = THREAD_BITS'(m / ROB_IDS);
      localparam [ROB_BITS-1:0] ROB = ROB_BITS'(m % ROB_IDS);
      logic hit_cmpl;
      logic hit_disp;
      logic hit_issue;

      always_comb begin
        hit_cmpl = 1'b0;
        for (int k = 0; k < LANES; k++) begin
          if (m_cmpl_valid[k] && m_cmpl_thread[k*THREAD_BITS+:THREAD_BITS] == THREAD
              && m_cmpl_rob[k*ROB_BITS+:ROB_BITS] == ROB) begin
            hit_cmpl = 1'b1;
          end
        end
        hit_disp  = 1'b0;
        hit_issue = 1'b0;
        for (int p = 0; p < ISSUE_WIDTH; p++) begin
          if (s_disp_valid[p] && s_disp_thread[p*THREAD_BITS+:THREAD_BITS] == THREAD
              && s_disp_rob[p*ROB_BITS+:ROB_BITS] == ROB) begin
            hit_disp = 1'b1;
          end
          if (m_issue_valid[p] && m_issue_thread[p*THREAD_BITS+:THREAD_BITS] == THREAD
              && m_issue_rob[p*ROB_BITS+:ROB_BITS] == ROB) begin
            hit_issue = 1'b1;
          end
        end
      end

      assign completing[m] = hit_cmpl;
      assign dispatched[m] = hit_disp;
      assign issuing[m] = hit_issue;
      assign removed[m] = flush_known && s_flush_thread == THREAD && younger(ROB, s_flush_rob);
      assign live_after[m] = live_reg[m] && !hit_cmpl;
      assign fill_offered[m] = s_fill_valid && s_fill_thread == THREAD && s_fill_rob == ROB;
      assign fill_completing[m] = m_cmpl_valid[LANES-1]
          && m_cmpl_thread[(LANES-1)*THREAD_BITS+:THREAD_BITS] == THREAD
          && m_cmpl_rob[(LANES-1)*ROB_BITS+:ROB_BITS] == ROB;
    end
  endgenerate

  // Dispatch slots

  genvar p;
  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_slot
      wire [THREAD_BITS-1:0] thread = s_disp_thread[p*THREAD_BITS+:THREAD_BITS];
      wire [ROB_BITS-1:0] rob = s_disp_rob[p*ROB_BITS+:ROB_BITS];
      wire [1:0] class_code = s_disp_class[p*2+:2];
      wire [TAG_BITS-1:0] src_tag[2];
      wire src_valid[2];
      wire src_ready[2];
      wire [TAG_BITS-1:0] dest_tag = s_disp_dest_tag[p*TAG_BITS+:TAG_BITS];
      wire dest_valid = s_disp_dest_valid[p];

      assign src_tag[0]   = s_disp_src0_tag[p*TAG_BITS+:TAG_BITS];
      assign src_tag[1]   = s_disp_src1_tag[p*TAG_BITS+:TAG_BITS];
      assign src_valid[0] = s_disp_src0_valid[p];
      assign src_valid[1] = s_disp_src1_valid[p];
      assign src_ready[0] = s_disp_src0_ready[p];
      assign src_ready[1] = s_disp_src1_ready[p];

      // Expected ROB id, after the lower slots of the same thread
      logic [ROB_BITS-1:0] rob_expected;
      logic window_clear;

      always_comb begin
        rob_expected = next_rob_reg[thread*ROB_BITS+:ROB_BITS];
        for (int q = 0; q < p; q++) begin
          if (s_disp_valid[q] && s_disp_thread[q*THREAD_BITS+:THREAD_BITS] == thread) begin
            rob_expected = rob_expected + 1'b1;
          end
        end
        window_clear = 1'b1;
        for (int n = 0; n < MICRO_OPS; n++) begin
          if (live_after[n] && n / ROB_IDS == int'(thread)) begin
            if (ROB_BITS'(rob - ROB_BITS'(n % ROB_IDS)) == '0
                || ROB_BITS'(rob - ROB_BITS'(n % ROB_IDS)) >= WINDOW) begin
              window_clear = 1'b0;
            end
          end
        end
      end

      env_disp_ready :
      assume property (@(posedge clk)
          !s_disp_valid[p] || (int'(thread) < THREADS && s_disp_ready[thread]));
      env_disp_class :
      assume property (@(posedge clk) !s_disp_valid[p] || class_code <= CLASS_LOAD);
      env_disp_rob_order :
      assume property (@(posedge clk) !s_disp_valid[p] || rob == rob_expected);
      env_disp_rob_window :
      assume property (@(posedge clk) !s_disp_valid[p] || window_clear);

      // Sources name a written tag or an earlier writer of the same thread
      genvar s;
      for (s = 0; s < 2; s = s + 1) begin : g_src
        logic writer_own;
        logic writer_other;
        logic writer_done;

        always_comb begin
          writer_own   = 1'b0;
          writer_other = 1'b0;
          writer_done  = 1'b0;
          for (int n = 0; n < MICRO_OPS; n++) begin
            if (dest_valid_reg[n] && dest_tag_reg[n*TAG_BITS+:TAG_BITS] == src_tag[s]) begin
              if (live_after[n]) begin
                if (n / ROB_IDS == int'(thread)) writer_own = 1'b1;
                else writer_other = 1'b1;
              end else if (live_reg[n]) begin
                writer_done = 1'b1;
              end
            end
          end
        end

        logic lower_own;
        logic lower_other;

        always_comb begin
          lower_own   = 1'b0;
          lower_other = 1'b0;
          for (int q = 0; q < p; q++) begin
            if (s_disp_valid[q] && s_disp_dest_valid[q]
                && s_disp_dest_tag[q*TAG_BITS+:TAG_BITS] == src_tag[s]) begin
              if (s_disp_thread[q*THREAD_BITS+:THREAD_BITS] == thread) lower_own = 1'b1;
              else lower_other = 1'b1;
            end
          end
        end

        env_src_owner :
        assume property (@(posedge clk)
            !(s_disp_valid[p] && src_valid[s])
            || (!writer_other && !lower_other
                && (writer_own || lower_own || writer_done || named_reg[src_tag[s]])));
        env_src_ready :
        assume property (@(posedge clk)
            !(s_disp_valid[p] && src_valid[s] && src_ready[s]) || (!writer_own && !writer_other));
        env_src_not_dest :
        assume property (@(posedge clk)
            !(s_disp_valid[p] && src_valid[s] && dest_valid) || src_tag[s] != dest_tag);
      end

      // Destinations are free of writers still in the block
      logic dest_busy;

      always_comb begin
        dest_busy = 1'b0;
        for (int n = 0; n < MICRO_OPS; n++) begin
          if (live_after[n] && dest_valid_reg[n]
              && dest_tag_reg[n*TAG_BITS+:TAG_BITS] == dest_tag) begin
            dest_busy = 1'b1;
          end
        end
        for (int q = 0; q < p; q++) begin
          if (s_disp_valid[q] && s_disp_dest_valid[q]
              && s_disp_dest_tag[q*TAG_BITS+:TAG_BITS] == dest_tag) begin
            dest_busy = 1'b1;
          end
        end
      end

      env_dest_free :
      assume property (@(posedge clk) !(s_disp_valid[p] && dest_valid) || !dest_busy);
    end
  endgenerate

  // Flushes name one of the last WINDOW ids given to the thread
  logic [ROB_BITS-1:0] flush_next_rob;

  always_comb begin
    flush_next_rob = next_rob_reg[s_flush_thread*ROB_BITS+:ROB_BITS];
    for (int q = 0; q < ISSUE_WIDTH; q++) begin
      if (s_disp_valid[q] && s_disp_thread[q*THREAD_BITS+:THREAD_BITS] == s_flush_thread) begin
        flush_next_rob = flush_next_rob + 1'b1;
      end
    end
  end

  wire [ROB_BITS-1:0] flush_distance = flush_next_rob - s_flush_rob;

  env_flush_thread :
  assume property (@(posedge clk) !s_flush_valid || int'(s_flush_thread) < THREADS);
  env_flush_window :
  assume property (@(posedge clk)
      !s_flush_valid || (flush_distance != '0 && flush_distance <= WINDOW));
  env_flush_quiet_in_reset :
  assume property (@(posedge clk) !rst || !s_flush_valid);

  // Execution and load units
  //
  // Each port keeps the micro-ops it issued, one stage per cycle, so that
  // the result, resolution and fill of each can be checked against its age.
  // A load resolution is recorded at age LAT_LOAD-2 and travels along.
  reg [ISSUE_WIDTH*LAT_MAX-1:0] stage_valid_reg;
  reg [ISSUE_WIDTH*LAT_MAX*2-1:0] stage_class_reg;
  reg [ISSUE_WIDTH*LAT_MAX*THREAD_BITS-1:0] stage_thread_reg;
  reg [ISSUE_WIDTH*LAT_MAX*ROB_BITS-1:0] stage_rob_reg;
  reg [ISSUE_WIDTH*LAT_MAX-1:0] stage_miss_reg;
  reg [ISSUE_WIDTH*LAT_MAX-1:0] stage_alive_reg;

  wire [ISSUE_WIDTH*LAT_MAX-1:0] stage_live;
  wire [ISSUE_WIDTH-1:0] result_due;
  wire [ISSUE_WIDTH-1:0] result_clash;
  wire [LOAD_PORTS-1:0] ldres_due;
  wire [LOAD_PORTS-1:0] ldres_miss;

  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_port
      localparam LOAD_PORT = PORT_CLASSES[3*p+2];
      localparam LOAD_INDEX = pyr_formal_load_ports(PORT_CLASSES & ((1 << (3 * p)) - 1));
      localparam BASE = p * LAT_MAX;

      // Results due this cycle, at most one per port
      logic [1:0] due_count;
      logic ldres_here;
      logic miss_here;

      always_comb begin
        due_count = '0;
        for (int a = 1; a <= LAT_MAX; a++) begin
          if (stage_valid_reg[BASE+a-1] && latency(
                  stage_class_reg[(BASE+a-1)*2+:2]
              ) == a && !(stage_class_reg[(BASE+a-1)*2+:2] == CLASS_LOAD &&
                          stage_miss_reg[BASE+a-1])) begin
            due_count = due_count + 1'b1;
          end
        end
        ldres_here = stage_valid_reg[BASE+LAT_LOAD-3]
            && stage_class_reg[(BASE+LAT_LOAD-3)*2+:2] == CLASS_LOAD;
      end

      // Flushes that remove the micro-op on the port and in each stage
      wire issue_removed = flush_known && s_flush_thread == m_issue_thread[p*THREAD_BITS+:THREAD_BITS]
          && younger(
          m_issue_rob[p*ROB_BITS+:ROB_BITS], s_flush_rob
      );
      logic [LAT_MAX-1:0] stage_removed;

      always_comb begin
        for (int a = 0; a < LAT_MAX; a++) begin
          stage_removed[a] = flush_known
              && s_flush_thread == stage_thread_reg[(BASE+a)*THREAD_BITS+:THREAD_BITS]
              && younger(stage_rob_reg[(BASE+a)*ROB_BITS+:ROB_BITS], s_flush_rob);
        end
      end

      assign stage_live[BASE+:LAT_MAX] = stage_alive_reg[BASE+:LAT_MAX] & ~stage_removed;

      assign result_due[p] = due_count != '0;
      assign result_clash[p] = due_count > 1;

      if (LOAD_PORT) begin : g_load
        assign ldres_due[LOAD_INDEX] = ldres_here;
        assign ldres_miss[LOAD_INDEX] = ldres_here && !s_ldres_hit[LOAD_INDEX];
        assign miss_here = ldres_miss[LOAD_INDEX];
      end else begin : g_plain
        assign miss_here = 1'b0;
      end

      always @(posedge clk) begin
        if (rst) begin
          stage_valid_reg[BASE+:LAT_MAX] <= '0;
          stage_alive_reg[BASE+:LAT_MAX] <= '0;
        end else begin
          stage_valid_reg[BASE] <= m_issue_valid[p];
          stage_alive_reg[BASE] <= m_issue_valid[p] && !issue_removed;
          stage_class_reg[BASE*2+:2] <= m_issue_class[p*2+:2];
          stage_thread_reg[BASE*THREAD_BITS+:THREAD_BITS] <= m_issue_thread[p*THREAD_BITS+:THREAD_BITS];
          stage_rob_reg[BASE*ROB_BITS+:ROB_BITS] <= m_issue_rob[p*ROB_BITS+:ROB_BITS];
          stage_miss_reg[BASE] <= 1'b0;
          for (int a = 1; a < LAT_MAX; a++) begin
            stage_valid_reg[BASE+a] <= stage_valid_reg[BASE+a-1];
            stage_alive_reg[BASE+a] <= stage_live[BASE+a-1];
            stage_class_reg[(BASE+a)*2+:2] <= stage_class_reg[(BASE+a-1)*2+:2];
            stage_thread_reg[(BASE+a)*THREAD_BITS+:THREAD_BITS] <=
                stage_thread_reg[(BASE+a-1)*THREAD_BITS+:THREAD_BITS];
            stage_rob_reg[(BASE+a)*ROB_BITS+:ROB_BITS] <= stage_rob_reg[(BASE+a-1)*ROB_BITS+:ROB_BITS];
            stage_miss_reg[BASE+a] <= (a == LAT_LOAD - 2) ? miss_here : stage_miss_reg[BASE+a-1];
          end
        end
      end
    end
  endgenerate

  assign s_result_valid = rst ? '0 : result_due;
  assign s_ldres_valid  = rst ? '0 : ldres_due;

  // Mark missed loads whose fill may be offered from the next cycle
  generate
    for (m = 0; m < MICRO_OPS; m = m + 1) begin : g_mark
      localparam [THREAD_BITS-1:0] THREAD = THREAD_BITS'(m / ROB_IDS);
      localparam [ROB_BITS-1:0] ROB = ROB_BITS'(m % ROB_IDS);
      logic marked;

      always_comb begin
        marked = 1'b0;
        for (int q = 0; q < ISSUE_WIDTH; q++) begin
          if (PORT_CLASSES[3*q+2]) begin
            if (stage_live[q*LAT_MAX+LAT_LOAD-2] && stage_miss_reg[q*LAT_MAX+LAT_LOAD-2]
                && stage_thread_reg[(q*LAT_MAX+LAT_LOAD-2)*THREAD_BITS+:THREAD_BITS] == THREAD
                && stage_rob_reg[(q*LAT_MAX+LAT_LOAD-2)*ROB_BITS+:ROB_BITS] == ROB) begin
              marked = 1'b1;
            end
          end
        end
      end

      assign fill_marked[m] = marked;
    end
  endgenerate

  // Fills name an owed load, with its destination tag when it has one
  logic fill_tag_right;
  logic fill_named_owed;

  always_comb begin
    fill_named_owed = 1'b0;
    fill_tag_right  = 1'b1;
    for (int n = 0; n < MICRO_OPS; n++) begin
      if (fill_owed_reg[n] && live_reg[n]) begin
        if (fill_offered[n]) fill_named_owed = 1'b1;
      end
      if (fill_offered[n] && (dest_valid_reg[n] != s_fill_dest_valid
          || (dest_valid_reg[n] && dest_tag_reg[n*TAG_BITS+:TAG_BITS] != s_fill_tag))) begin
        fill_tag_right = 1'b0;
      end
    end
  end

  env_fill_owed :
  assume property (@(posedge clk) !s_fill_valid || (!rst && fill_named_owed));
  env_fill_tag :
  assume property (@(posedge clk) !s_fill_valid || fill_tag_right);

  // Tags a reader may name without a writer in the block
  //
  // Reset treats every tag as ready, so all start set. A dispatched writer
  // clears its tag and its completion sets it again. A flushed writer leaves
  // it clear, so that no reader names a tag whose writer was removed.
  reg [PREGS-1:0] named_next;

  always_comb begin
    named_next = named_reg;
    for (int n = 0; n < MICRO_OPS; n++) begin
      if (completing[n] && live_reg[n] && dest_valid_reg[n]) begin
        named_next[dest_tag_reg[n*TAG_BITS+:TAG_BITS]] = 1'b1;
      end
    end
    for (int q = 0; q < ISSUE_WIDTH; q++) begin
      if (s_disp_valid[q] && s_disp_dest_valid[q]) begin
        named_next[s_disp_dest_tag[q*TAG_BITS+:TAG_BITS]] = 1'b0;
      end
    end
  end

  // Update the table
  always @(posedge clk) begin
    if (rst) begin
      live_reg <= '0;
      issued_reg <= '0;
      fill_owed_reg <= '0;
      fill_pending_reg <= '0;
      waiting_reg <= '0;
      next_rob_reg <= '0;
      named_reg <= '1;
    end else begin
      named_reg <= named_next;
      live_reg <= (live_after | dispatched) & ~removed;
      issued_reg <= (issued_reg | issuing) & ~dispatched;
      fill_owed_reg <= (fill_owed_reg | fill_marked)
          & ~(fill_offered & {MICRO_OPS{s_fill_ready}}) & live_after & ~removed;

      fill_pending_reg <= (fill_pending_reg | (fill_offered & {MICRO_OPS{s_fill_ready}}))
          & ~fill_completing & ~removed;
      waiting_reg <= (waiting_reg | (issuing & live_reg)) & ~completing & ~removed & ~fill_marked;
      for (int t = 0; t < THREADS; t++) begin
        for (int q = 0; q < ISSUE_WIDTH; q++) begin
          if (s_disp_valid[q] && s_disp_thread[q*THREAD_BITS+:THREAD_BITS] == THREAD_BITS'(t)) begin
            next_rob_reg[t*ROB_BITS+:ROB_BITS] <= s_disp_rob[q*ROB_BITS+:ROB_BITS] + 1'b1;
          end
        end
        if (flush_known && s_flush_thread == THREAD_BITS'(t)) begin
          next_rob_reg[t*ROB_BITS+:ROB_BITS] <= s_flush_rob + 1'b1;
        end
      end
    end

    for (int n = 0; n < MICRO_OPS; n++) begin
      if (!waiting_reg[n]) begin
        wait_reg[n*WAIT_BITS+:WAIT_BITS] <= WAIT_BITS'(1);
      end else if (wait_reg[n*WAIT_BITS+:WAIT_BITS] != '1) begin
        wait_reg[n*WAIT_BITS+:WAIT_BITS] <= wait_reg[n*WAIT_BITS+:WAIT_BITS] + 1'b1;
      end
    end

    for (int q = 0; q < ISSUE_WIDTH; q++) begin
      if (m_issue_valid[q]) begin
        for (int n = 0; n < MICRO_OPS; n++) begin
          if (n / ROB_IDS == int'(m_issue_thread[q*THREAD_BITS+:THREAD_BITS])
              && n % ROB_IDS == int'(m_issue_rob[q*ROB_BITS+:ROB_BITS])) begin
            class_reg[n*2+:2] <= m_issue_class[q*2+:2];
          end
        end
      end
      if (s_disp_valid[q]) begin
        for (int n = 0; n < MICRO_OPS; n++) begin
          if (n / ROB_IDS == int'(s_disp_thread[q*THREAD_BITS+:THREAD_BITS])
              && n % ROB_IDS == int'(s_disp_rob[q*ROB_BITS+:ROB_BITS])) begin
            dest_valid_reg[n] <= s_disp_dest_valid[q];
            dest_tag_reg[n*TAG_BITS+:TAG_BITS] <= s_disp_dest_tag[q*TAG_BITS+:TAG_BITS];
          end
        end
      end
    end
  end

  // Completion lanes
  //
  // Each micro-op completes once, so a lane may report only a live micro-op
  // that has issued, and no two lanes may report the same one in a cycle. A
  // completion in the cycle of the flush that removes it is legal, so the
  // check uses the table as it stood before this cycle's flush.
`ifdef PYR_FORMAL_TIME
  result_once :
  assert property (@(posedge clk) rst || result_clash == '0);
`endif

`ifdef PYR_FORMAL_CMPL
  generate
    for (p = 0; p < LANES; p = p + 1) begin : g_lane
      wire [THREAD_BITS-1:0] thread = m_cmpl_thread[p*THREAD_BITS+:THREAD_BITS];
      wire [ROB_BITS-1:0] rob = m_cmpl_rob[p*ROB_BITS+:ROB_BITS];
      wire live = int'(thread) < THREADS && live_reg[int'(thread)*ROB_IDS+int'(rob)];
      wire issued = int'(thread) < THREADS && issued_reg[int'(thread)*ROB_IDS+int'(rob)];
      logic twice;

      always_comb begin
        twice = 1'b0;
        for (int k = p + 1; k < LANES; k++) begin
          if (m_cmpl_valid[k] && m_cmpl_thread[k*THREAD_BITS+:THREAD_BITS] == thread
              && m_cmpl_rob[k*ROB_BITS+:ROB_BITS] == rob) begin
            twice = 1'b1;
          end
        end
      end

      cmpl_live :
      assert property (@(posedge clk) rst || !m_cmpl_valid[p] || live);
      cmpl_issued :
      assert property (@(posedge clk) rst || !m_cmpl_valid[p] || issued);
      cmpl_distinct :
      assert property (@(posedge clk) rst || !m_cmpl_valid[p] || !twice);
    end
  endgenerate
`endif

  // Bounded response: an issued micro-op completes in time
  //
  // A result arrives at X+L and is written then or a cycle later from the
  // hold register, so the completion is due by X+L+2. A flush up to X+L+1
  // excuses it, and a missed load leaves this check for the fill path. The
  // count reads 1 in the cycle after the issue.
`ifdef PYR_FORMAL_TIME
  generate
    for (m = 0; m < MICRO_OPS; m = m + 1) begin : g_time
      wire [WAIT_BITS-1:0] waited = wait_reg[m*WAIT_BITS+:WAIT_BITS];
      wire [WAIT_BITS-1:0] deadline = WAIT_BITS'(latency(class_reg[m*2+:2]) + 2);

      cmpl_in_time :
      assert property (@(posedge clk) rst || !waiting_reg[m] || waited < deadline || completing[m]);
    end
  endgenerate
`endif

  // Helper invariants
`ifdef PYR_FORMAL_LEMMAS
  // Gather the micro-op holders of each port past the read stage
  localparam FLIGHT_HOLDERS = LAT_MAX + 5;
  localparam FILL_STAGES = LAT_MAX + ((READ_PORTS == 1) ? 1 : 0) + 4;

  wire [ISSUE_WIDTH*FLIGHT_HOLDERS-1:0] flight_valid;
  wire [ISSUE_WIDTH*FLIGHT_HOLDERS*THREAD_BITS-1:0] flight_thread;
  wire [ISSUE_WIDTH*FLIGHT_HOLDERS*ROB_BITS-1:0] flight_rob;
  wire [ISSUE_WIDTH*(LAT_MAX+1)-1:0] flight_spec_any;
  wire [ISSUE_WIDTH*(LAT_MAX+1)*4*LOAD_PORTS-1:0] flight_spec;
  wire [ISSUE_WIDTH*(LAT_LOAD-1)-1:0] load_valid;
  wire [ISSUE_WIDTH*(LAT_LOAD-1)*4-1:0] load_slot;
  wire [ISSUE_WIDTH*(LAT_LOAD-1)*THREAD_BITS-1:0] load_thread;
  wire [ISSUE_WIDTH*(LAT_LOAD-1)*ROB_BITS-1:0] load_rob;
  wire [ISSUE_WIDTH-1:0] resolve_valid;
  wire [ISSUE_WIDTH-1:0] resolve_hit;
  wire [ISSUE_WIDTH*4-1:0] resolve_slot;

  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_holders
      localparam BASE = p * FLIGHT_HOLDERS;

      assign flight_valid[BASE+:FLIGHT_HOLDERS] = {
        dut.u_byp.gen_port[p].u_port.issue_valid_reg,
        dut.u_byp.gen_port[p].u_port.hold_valid_reg,
        dut.u_byp.gen_port[p].u_port.direct_cmpl_valid_reg,
        dut.u_byp.gen_port[p].u_port.held_cmpl_valid_reg,
        dut.u_byp.gen_port[p].u_port.flight_valid_reg
      };
      assign flight_thread[BASE*THREAD_BITS+:FLIGHT_HOLDERS*THREAD_BITS] = {
        dut.u_byp.gen_port[p].u_port.issue_thread_reg,
        dut.u_byp.gen_port[p].u_port.hold_thread_reg,
        dut.u_byp.gen_port[p].u_port.direct_cmpl_thread_reg,
        dut.u_byp.gen_port[p].u_port.held_cmpl_thread_reg,
        dut.u_byp.gen_port[p].u_port.flight_thread_reg
      };
      assign flight_rob[BASE*ROB_BITS+:FLIGHT_HOLDERS*ROB_BITS] = {
        dut.u_byp.gen_port[p].u_port.issue_rob_reg,
        dut.u_byp.gen_port[p].u_port.hold_rob_reg,
        dut.u_byp.gen_port[p].u_port.direct_cmpl_rob_reg,
        dut.u_byp.gen_port[p].u_port.held_cmpl_rob_reg,
        dut.u_byp.gen_port[p].u_port.flight_rob_reg
      };
      assign flight_spec[p*(LAT_MAX+1)*4*LOAD_PORTS+:(LAT_MAX+1)*4*LOAD_PORTS] =
          dut.u_byp.gen_port[p].u_port.flight_spec_reg;

      if (PORT_CLASSES[3*p+2]) begin : g_load
        assign load_valid[p*(LAT_LOAD-1)+:LAT_LOAD-1] = dut.u_repair.g_load[p].g_port.stage_valid_reg;
        assign load_slot[p*(LAT_LOAD-1)*4+:(LAT_LOAD-1)*4] = dut.u_repair.g_load[p].g_port.stage_slot_reg;
        assign load_thread[p*(LAT_LOAD-1)*THREAD_BITS+:(LAT_LOAD-1)*THREAD_BITS] =
            dut.u_repair.g_load[p].g_port.stage_thread_reg;
        assign load_rob[p*(LAT_LOAD-1)*ROB_BITS+:(LAT_LOAD-1)*ROB_BITS] =
            dut.u_repair.g_load[p].g_port.stage_rob_reg;
        localparam LOAD_INDEX = pyr_formal_load_ports(PORT_CLASSES & ((1 << (3 * p)) - 1));
        wire [3:0] hit_slot = dut.u_repair.spec_hit_reg[LOAD_INDEX*4+:4];
        wire [3:0] miss_slot = dut.u_repair.spec_miss_reg[LOAD_INDEX*4+:4];

        assign resolve_valid[p] = (hit_slot | miss_slot) != '0;
        assign resolve_hit[p] = miss_slot == '0;
        assign resolve_slot[p*4+:4] = hit_slot | miss_slot;
      end else begin : g_plain
        assign load_valid[p*(LAT_LOAD-1)+:LAT_LOAD-1] = '0;
        assign load_slot[p*(LAT_LOAD-1)*4+:(LAT_LOAD-1)*4] = '0;
        assign load_thread[p*(LAT_LOAD-1)*THREAD_BITS+:(LAT_LOAD-1)*THREAD_BITS] = '0;
        assign load_rob[p*(LAT_LOAD-1)*ROB_BITS+:(LAT_LOAD-1)*ROB_BITS] = '0;
        assign resolve_valid[p] = 1'b0;
        assign resolve_hit[p] = 1'b0;
        assign resolve_slot[p*4+:4] = '0;
      end

      for (genvar slot = 0; slot <= LAT_MAX; slot = slot + 1) begin : g_spec
        assign flight_spec_any[p*(LAT_MAX+1)+slot] =
            |dut.u_byp.gen_port[p].u_port.flight_spec_reg[slot*4*LOAD_PORTS+:4*LOAD_PORTS];
      end
    end
  endgenerate

  pyr_formal_lemmas #(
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
      .GUARD_WAIT(GUARD_WAIT),
      .FILL_STAGES(FILL_STAGES),
      .FLIGHT_HOLDERS(FLIGHT_HOLDERS),
      .STAGES(LAT_MAX),
      .SPEC_BITS(4 * LOAD_PORTS),
      .WRITE_COLUMNS(LAT_MAX - LAT_MIN + ((READ_PORTS == 1) ? 1 : 0) + 2),
      .DRAIN_CYCLES(LAT_MAX - LAT_MIN + ((READ_PORTS == 1) ? 1 : 0) + 1),
      .WAIT_BITS(WAIT_BITS)
  ) lemmas (
      .clk(clk),
      .rst(rst),
      .live_reg(live_reg),
      .issued_reg(issued_reg),
      .waiting_reg(waiting_reg),
      .fill_owed_reg(fill_owed_reg),
      .fill_pending_reg(fill_pending_reg),
      .dest_valid_reg(dest_valid_reg),
      .dest_tag_reg(dest_tag_reg),
      .exec_valid(stage_valid_reg),
      .exec_alive(stage_alive_reg),
      .exec_class(stage_class_reg),
      .exec_thread(stage_thread_reg),
      .exec_rob(stage_rob_reg),
      .entry_valid(dut.entry_valid),
      .entry_waiting(dut.entry_waiting),
      .entry_thread(dut.entry_thread),
      .entry_rob(dut.entry_rob),
      .entry_class(dut.entry_class),
      .entry_dest_valid(dut.entry_dest_valid),
      .entry_dest_tag(dut.entry_dest_tag),
      .entry_port(dut.entry_port),
      .entry_src0_valid(dut.entry_src0_valid),
      .entry_src0_tag(dut.entry_src0_tag),
      .entry_src1_valid(dut.entry_src1_valid),
      .entry_src1_tag(dut.entry_src1_tag),
      .entry_two_beat(dut.entry_two_beat),
      .age_same_port(dut.u_sched.u_age.same_port),
      .age_same_thread(dut.u_sched.u_age.same_thread),
      .ar_valid(dut.ar_valid),
      .ar_entry(dut.ar_entry),
      .ar_thread(dut.ar_thread),
      .ar_rob(dut.ar_rob),
      .ar_class(dut.ar_class),
      .ar_dest_valid(dut.ar_dest_valid),
      .ar_dest_tag(dut.ar_dest_tag),
      .ar_older(dut.ar_older),
      .ar_flush(dut.ar_flush),
      .ar_src0_valid(dut.ar_src0_valid),
      .ar_src0_tag(dut.ar_src0_tag),
      .ar_src1_valid(dut.ar_src1_valid),
      .ar_src1_tag(dut.ar_src1_tag),
      .ar_two_beat(dut.ar_two_beat),
      .ar_spec_self(dut.ar_spec_self),
      .rd_valid(dut.rd_valid),
      .rd_entry(dut.rd_entry),
      .rd_thread(dut.rd_thread),
      .rd_rob(dut.rd_rob),
      .rd_class(dut.rd_class),
      .rd_dest_valid(dut.rd_dest_valid),
      .rd_dest_tag(dut.rd_dest_tag),
      .rd_src0_valid(dut.rd_src0_valid),
      .rd_src0_tag(dut.rd_src0_tag),
      .rd_src1_valid(dut.rd_src1_valid),
      .rd_src1_tag(dut.rd_src1_tag),
      .rd_two_beat(dut.rd_two_beat),
      .rd_spec_self(dut.rd_spec_self),
      .buffer_valid(dut.u_arb.u_fill.valid_reg),
      .buffer_thread(dut.u_arb.u_fill.thread_reg),
      .buffer_rob(dut.u_arb.u_fill.rob_reg),
      .stage_valid(dut.u_byp.u_fill.stage_valid_reg),
      .stage_thread(dut.u_byp.u_fill.stage_thread_reg),
      .stage_rob(dut.u_byp.u_fill.stage_rob_reg),
      .fill_cmpl_valid(dut.u_byp.u_fill.cmpl_valid_reg),
      .fill_cmpl_thread(dut.u_byp.u_fill.cmpl_thread_reg),
      .fill_cmpl_rob(dut.u_byp.u_fill.cmpl_rob_reg),
      .issuing(issuing),
      .issue_valid(m_issue_valid),
      .issue_thread(m_issue_thread),
      .issue_rob(m_issue_rob),
      .issue_class(m_issue_class),
      .flight_valid(flight_valid),
      .flight_thread(flight_thread),
      .flight_rob(flight_rob),
      .flight_spec_any(flight_spec_any),
      .flight_spec(flight_spec),
      .load_valid(load_valid),
      .load_slot(load_slot),
      .load_thread(load_thread),
      .load_rob(load_rob),
      .resolve_valid(resolve_valid),
      .resolve_hit(resolve_hit),
      .resolve_slot(resolve_slot),
      .exec_miss(stage_miss_reg),
      .busy(dut.u_sched.busy_reg),
      .second_beat(dut.u_sched.second_beat_reg),
      .rd_last(dut.rd_last),
      .ar_due_held(dut.u_sched.ar_due_reg),
      .guard_active(dut.u_sched.u_guard.active_reg),
      .guard_draining(dut.u_sched.u_guard.draining_reg),
      .guard_drain(3'(dut.u_sched.u_guard.drain_reg)),
      .guard_entry(dut.u_sched.u_guard.entry_reg),
`ifdef PYR_FORMAL_GUARD
      .guard_cycles(5'(dut.u_sched.u_formal_guard.active_reg)),
`else
      .guard_cycles(5'd0),
`endif
      .source_settled(dut.u_sched.settled),
      .ar_spec(dut.ar_spec),
      .write_table(dut.u_arb.u_write.table_reg),
      .bank_busy(dut.u_arb.bank_busy_reg),
      .wait_count(wait_reg),
      .op_class(class_reg)
  );
`endif

  // Events the runs must be able to reach
`ifdef PYR_FORMAL_REACH
  reach_direct :
  cover property (@(posedge clk) !rst && m_cmpl_valid[0+:ISSUE_WIDTH] != '0);
  reach_hold :
  cover property (@(posedge clk) !rst && m_cmpl_valid[ISSUE_WIDTH+:ISSUE_WIDTH] != '0);
  reach_fill :
  cover property (@(posedge clk) !rst && m_cmpl_valid[2*ISSUE_WIDTH]);
  reach_miss :
  cover property (@(posedge clk) !rst && fill_marked != '0);
  reach_flush_issued :
  cover property (@(posedge clk) !rst && (waiting_reg & removed) != '0);
  reach_kill_read :
  cover property (@(posedge clk) !rst && perf_kill_read != '0);
  reach_kill_write :
  cover property (@(posedge clk) !rst && perf_kill_write != '0);
  reach_guard :
  cover property (@(posedge clk) !rst && perf_guard);
`endif

endmodule

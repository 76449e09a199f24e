// Write lane properties for killed micro-ops

module pyr_formal_kill #(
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
    input wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] rd_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] rd_rob,
    input wire [ISSUE_WIDTH*2-1:0] rd_class,
    input wire [ISSUE_WIDTH-1:0] rd_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_dest_tag,
    input wire [ISSUE_WIDTH-1:0] rd_hold,

    // Load resolution
    input wire [pyr_kill_load_ports(PORT_CLASSES)-1:0] s_ldres_valid,
    input wire [pyr_kill_load_ports(PORT_CLASSES)-1:0] s_ldres_hit,

    // Flush
    input wire s_flush_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Write lanes
    input wire [2*ISSUE_WIDTH:0] wr_valid,
    input wire [(2*ISSUE_WIDTH+1)*$clog2(PREGS)-1:0] wr_tag
);

  // Count the load ports of a class mask vector
  function automatic integer pyr_kill_load_ports(input [3*ISSUE_WIDTH-1:0] classes);
    integer count;
    count = 0;
    for (integer p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      if (classes[3*p+2]) count = count + 1;
    end
    return count;
  endfunction

  localparam THREAD_BITS = (THREADS > 1) ? $clog2(THREADS) : 1;
  localparam TAG_BITS = $clog2(PREGS);
  localparam LAT_MAX = (LAT_ALU > LAT_MUL)
      ? ((LAT_ALU > LAT_LOAD) ? LAT_ALU : LAT_LOAD)
      : ((LAT_MUL > LAT_LOAD) ? LAT_MUL : LAT_LOAD);
  localparam AGES = LAT_MAX + 2;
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

  // Follow the micro-ops that left their read stage, by port and cycles since
  //
  // Age a holds the micro-op that passed a cycles ago. Its direct write is
  // due at age L + 1 and its held write at age L + 2. A flush or a load miss
  // takes it out, so that a write owed by no passed micro-op shows a killed,
  // flushed or missed one being written.
  genvar p;
  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_port
      localparam LOAD_INDEX = pyr_kill_load_ports(PORT_CLASSES & ((1 << (3 * p)) - 1));
      localparam LOAD_PORT = PORT_CLASSES[3*p+2];

      reg [AGES-1:0] owed_reg;
      reg [AGES*2-1:0] class_reg;
      reg [AGES-1:0] dest_reg;
      reg [AGES*TAG_BITS-1:0] tag_reg;
      reg [AGES-1:0] hold_reg;
      reg [AGES*THREAD_BITS-1:0] thread_reg;
      reg [AGES*ROB_BITS-1:0] rob_reg;

      logic [AGES-1:0] removed;
      logic [AGES-1:0] missed;
      logic direct_owed;
      logic held_owed;

      // Leave out a pass that this cycle's flush cancels, because the pass
      // itself ignores that flush
      wire passed = rd_pass[p] && !(s_flush_valid
          && s_flush_thread == rd_thread[p*THREAD_BITS+:THREAD_BITS]
          && younger(rd_rob[p*ROB_BITS+:ROB_BITS], s_flush_rob));

      always_comb begin
        direct_owed = 1'b0;
        held_owed   = 1'b0;
        for (int a = 0; a < AGES; a++) begin
          removed[a] = s_flush_valid && s_flush_thread == thread_reg[a*THREAD_BITS+:THREAD_BITS]
              && younger(rob_reg[a*ROB_BITS+:ROB_BITS], s_flush_rob);
          missed[a] = 1'b0;
          if (LOAD_PORT && a + 1 == LAT_LOAD - 1 && class_reg[a*2+:2] == CLASS_LOAD) begin
            missed[a] = s_ldres_valid[LOAD_INDEX] && !s_ldres_hit[LOAD_INDEX];
          end
          if (owed_reg[a] && !removed[a] && dest_reg[a]
              && tag_reg[a*TAG_BITS+:TAG_BITS] == wr_tag[p*TAG_BITS+:TAG_BITS]) begin
            if (!hold_reg[a] && latency(class_reg[a*2+:2]) + 1 == a + 1) direct_owed = 1'b1;
          end
          if (owed_reg[a] && !removed[a] && dest_reg[a]
              && tag_reg[a*TAG_BITS+:TAG_BITS] == wr_tag[(ISSUE_WIDTH+p)*TAG_BITS+:TAG_BITS]) begin
            if (hold_reg[a] && latency(class_reg[a*2+:2]) + 2 == a + 1) held_owed = 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          owed_reg <= '0;
        end else begin
          owed_reg[0] <= passed;
          for (int a = 1; a < AGES; a++) begin
            owed_reg[a] <= owed_reg[a-1] && !removed[a-1] && !missed[a-1];
          end
        end
        class_reg[0+:2] <= rd_class[p*2+:2];
        dest_reg[0] <= rd_dest_valid[p];
        tag_reg[0+:TAG_BITS] <= rd_dest_tag[p*TAG_BITS+:TAG_BITS];
        hold_reg[0] <= rd_hold[p];
        thread_reg[0+:THREAD_BITS] <= rd_thread[p*THREAD_BITS+:THREAD_BITS];
        rob_reg[0+:ROB_BITS] <= rd_rob[p*ROB_BITS+:ROB_BITS];
        for (int a = 1; a < AGES; a++) begin
          class_reg[a*2+:2] <= class_reg[(a-1)*2+:2];
          dest_reg[a] <= dest_reg[a-1];
          tag_reg[a*TAG_BITS+:TAG_BITS] <= tag_reg[(a-1)*TAG_BITS+:TAG_BITS];
          hold_reg[a] <= hold_reg[a-1];
          thread_reg[a*THREAD_BITS+:THREAD_BITS] <= thread_reg[(a-1)*THREAD_BITS+:THREAD_BITS];
          rob_reg[a*ROB_BITS+:ROB_BITS] <= rob_reg[(a-1)*ROB_BITS+:ROB_BITS];
        end
      end

      kill_write_direct :
      assert property (@(posedge clk) rst || !wr_valid[p] || direct_owed);
      kill_write_held :
      assert property (@(posedge clk) rst || !wr_valid[ISSUE_WIDTH+p] || held_owed);
    end
  endgenerate

endmodule

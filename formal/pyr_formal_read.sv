// Bank read port properties

module pyr_formal_read #(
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
    input wire [ISSUE_WIDTH-1:0] rd_valid,
    input wire [ISSUE_WIDTH-1:0] rd_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_src0_tag,
    input wire [ISSUE_WIDTH-1:0] rd_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_src1_tag,

    // Bank reads
    input wire [BANKS*READ_PORTS-1:0] rd_bank_read_en,
    input wire [BANKS*READ_PORTS*$clog2(PREGS/BANKS)-1:0] rd_bank_read_row,
    input wire [2*ISSUE_WIDTH-1:0] rd_slot_read,
    input wire [2*ISSUE_WIDTH*$clog2(BANKS*READ_PORTS)-1:0] rd_slot_port
);

  localparam TAG_BITS = $clog2(PREGS);
  localparam BANK_BITS = $clog2(BANKS);
  localparam ROW_BITS = TAG_BITS - BANK_BITS;
  localparam OPERANDS = 2 * ISSUE_WIDTH;
  localparam BANK_PORTS = BANKS * READ_PORTS;
  localparam BANK_PORT_BITS = $clog2(BANK_PORTS);
  localparam COUNT_BITS = $clog2(OPERANDS + 1);

  // Operand slot fields, slot 2p+s being source s of port p
  wire [OPERANDS-1:0] slot_source;
  wire [OPERANDS*TAG_BITS-1:0] slot_tag;
  wire [OPERANDS-1:0] slot_reads;

  genvar p;
  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_port
      assign slot_source[2*p] = rd_src0_valid[p];
      assign slot_source[2*p+1] = rd_src1_valid[p];
      assign slot_tag[2*p*TAG_BITS+:TAG_BITS] = rd_src0_tag[p*TAG_BITS+:TAG_BITS];
      assign slot_tag[(2*p+1)*TAG_BITS+:TAG_BITS] = rd_src1_tag[p*TAG_BITS+:TAG_BITS];
    end
  endgenerate

  // Check every slot that reads against the port it names
  genvar o;
  genvar j;
  generate
    for (o = 0; o < OPERANDS; o = o + 1) begin : g_slot
      wire [TAG_BITS-1:0] tag = slot_tag[o*TAG_BITS+:TAG_BITS];
      wire [BANK_BITS-1:0] bank = tag[BANK_BITS-1:0];
      wire [ROW_BITS-1:0] row = tag[TAG_BITS-1:BANK_BITS];
      wire [BANK_PORT_BITS-1:0] port = rd_slot_port[o*BANK_PORT_BITS+:BANK_PORT_BITS];
      wire port_known = int'(port) < BANK_PORTS;
      wire port_in_bank = int'(port) / READ_PORTS == int'(bank);
      wire port_enabled = port_known && rd_bank_read_en[port];
      wire [ROW_BITS-1:0] port_row = rd_bank_read_row[int'(port)*ROW_BITS+:ROW_BITS];

      assign slot_reads[o] = rd_slot_read[o] && rd_valid[o/2] && slot_source[o];

      read_slot_bank :
      assert property (@(posedge clk) rst || !slot_reads[o] || (port_known && port_in_bank));
      read_slot_row :
      assert property (@(posedge clk) rst || !slot_reads[o] || (port_enabled && port_row == row));

      for (j = o + 1; j < OPERANDS; j = j + 1) begin : g_pair
        wire same_port = port == rd_slot_port[j*BANK_PORT_BITS+:BANK_PORT_BITS];

        read_port_shared :
        assert property (@(posedge clk)
            rst || !(slot_reads[o] && slot_reads[j] && same_port)
            || tag == slot_tag[j*TAG_BITS+:TAG_BITS]);
      end
    end
  endgenerate

  // Count the distinct rows each bank serves
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      logic [COUNT_BITS-1:0] rows;

      always_comb begin
        rows = '0;
        for (int k = 0; k < OPERANDS; k++) begin
          logic first;
          first = slot_reads[k] && int'(slot_tag[k*TAG_BITS+:BANK_BITS]) == b;
          for (int i = 0; i < k; i++) begin
            if (slot_reads[i] && slot_tag[i*TAG_BITS+:TAG_BITS] == slot_tag[k*TAG_BITS+:TAG_BITS]) begin
              first = 1'b0;
            end
          end
          if (first) rows = rows + 1'b1;
        end
      end

      read_bank_limit :
      assert property (@(posedge clk) rst || rows <= READ_PORTS);
    end
  endgenerate

endmodule

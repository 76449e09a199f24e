// Physical register file

module pyr_prf #(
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

    // Bank reads
    // The flop banks read every cycle, so rd_bank_read_en only matters to a
    // macro that replaces pyr_bank_ram.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [BANKS*READ_PORTS-1:0] rd_bank_read_en,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [BANKS*READ_PORTS*$clog2(PREGS/BANKS)-1:0] rd_bank_read_row,

    // Operand crossbar
    input wire [2*ISSUE_WIDTH*$clog2(BANKS*READ_PORTS)-1:0] rd_slot_port,
    output wire [2*ISSUE_WIDTH*DATA_BITS-1:0] slot_data,

    // Write lanes
    input wire [2*ISSUE_WIDTH:0] wr_due,
    input wire [2*ISSUE_WIDTH:0] wr_valid,
    input wire [(2*ISSUE_WIDTH+1)*$clog2(PREGS)-1:0] wr_tag,
    input wire [(2*ISSUE_WIDTH+1)*DATA_BITS-1:0] wr_data
);

  `include "pyr_defs.vh"

  wire [DATA_BITS-1:0] port_data[0:BANK_PORTS-1];

  genvar bank;
  genvar lane;
  genvar port;
  genvar slot;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_bank
      localparam [BANK_BITS-1:0] BANK_ID = bank;

      wire [COMPLETION_LANES-1:0] lane_hit;
      wire [COMPLETION_LANES-1:0] one_below;
      wire [COMPLETION_LANES*WRITE_PORTS-1:0] lane_select;
      reg [WRITE_PORTS-1:0] write_en;
      reg [WRITE_PORTS*ROW_BITS-1:0] write_addr;
      reg [WRITE_PORTS*DATA_BITS-1:0] write_data;
      wire [READ_PORTS*DATA_BITS-1:0] read_data;
      integer l;
      integer k;

      // Rank lanes due in this bank
      // Ranking on the registered wr_due keeps the flush compare behind
      // wr_valid out of the steering, and wr_valid gates only the enables.
      // The write-slot reservation lets at most WRITE_PORTS lanes be due in
      // one bank, so every due lane gets a port.
      for (lane = 0; lane < COMPLETION_LANES; lane = lane + 1) begin : gen_lane
        assign lane_hit[lane] = wr_due[lane] && wr_tag[lane*TAG_BITS+:BANK_BITS] == BANK_ID;

        if (lane == 0) begin : gen_first
          assign one_below[lane] = 1'b0;
        end else begin : gen_later
          assign one_below[lane] = |lane_hit[lane-1:0];
        end

        assign lane_select[lane*WRITE_PORTS] = lane_hit[lane] && !one_below[lane];

        if (WRITE_PORTS > 1 && lane == 0) begin : gen_second_first
          assign lane_select[lane*WRITE_PORTS+1] = 1'b0;
        end else if (WRITE_PORTS > 1) begin : gen_second
          wire two_below = |(lane_hit[lane-1:0] & one_below[lane-1:0]);
          assign lane_select[lane*WRITE_PORTS+1] = lane_hit[lane] && one_below[lane] && !two_below;
        end
      end

      // Mux ranked lanes onto write ports
      always @* begin
        write_en   = {WRITE_PORTS{1'b0}};
        write_addr = {WRITE_PORTS * ROW_BITS{1'b0}};
        write_data = {WRITE_PORTS * DATA_BITS{1'b0}};
        for (k = 0; k < WRITE_PORTS; k = k + 1) begin
          for (l = 0; l < COMPLETION_LANES; l = l + 1) begin
            write_en[k] = write_en[k] | (lane_select[l*WRITE_PORTS+k] & wr_valid[l]);
            write_addr[k*ROW_BITS+:ROW_BITS] = write_addr[k*ROW_BITS+:ROW_BITS]
                | ({ROW_BITS{lane_select[l*WRITE_PORTS+k]}}
                & wr_tag[l*TAG_BITS+BANK_BITS+:ROW_BITS]);
            write_data[k*DATA_BITS+:DATA_BITS] = write_data[k*DATA_BITS+:DATA_BITS]
                | ({DATA_BITS{lane_select[l*WRITE_PORTS+k]}} & wr_data[l*DATA_BITS+:DATA_BITS]);
          end
        end
      end

      pyr_bank_ram #(
          .ROWS(ROWS),
          .WIDTH(DATA_BITS),
          .READ_PORTS(READ_PORTS),
          .WRITE_PORTS(WRITE_PORTS)
      ) u_ram (
          .clk(clk),
          .read_addr(rd_bank_read_row[bank*READ_PORTS*ROW_BITS+:READ_PORTS*ROW_BITS]),
          .read_data(read_data),
          .write_en(write_en),
          .write_addr(write_addr),
          .write_data(write_data)
      );

      for (port = 0; port < READ_PORTS; port = port + 1) begin : gen_port
        assign port_data[bank*READ_PORTS+port] = read_data[port*DATA_BITS+:DATA_BITS];
      end
    end
  endgenerate

  // Route bank ports to operand slots
  // Each slot is a one-hot AND-OR on its decoded port number, which keeps the
  // late bank data off a mux tree built on the encoded select.
  generate
    for (slot = 0; slot < OPERANDS; slot = slot + 1) begin : gen_slot
      wire [BANK_PORT_BITS-1:0] slot_port = rd_slot_port[slot*BANK_PORT_BITS+:BANK_PORT_BITS];
      wire [BANK_PORTS-1:0] port_select;
      reg [DATA_BITS-1:0] slot_value;

      for (port = 0; port < BANK_PORTS; port = port + 1) begin : gen_select
        localparam [BANK_PORT_BITS-1:0] PORT_ID = port;
        assign port_select[port] = slot_port == PORT_ID;
      end

      always @* begin : gather
        integer index;
        slot_value = {DATA_BITS{1'b0}};
        for (index = 0; index < BANK_PORTS; index = index + 1) begin
          slot_value = slot_value | ({DATA_BITS{port_select[index]}} & port_data[index]);
        end
      end

      assign slot_data[slot*DATA_BITS+:DATA_BITS] = slot_value;
    end
  endgenerate

endmodule

// Age and same-port order of queue entries

module pyr_sched_age #(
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

    // Entries written this cycle
    input wire [ISSUE_WIDTH*$clog2(ISSUE_WIDTH)-1:0] disp_port,
    input wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] disp_thread,
    input wire [ISSUE_WIDTH*IQ_ENTRIES-1:0] disp_onehot,
    input wire [IQ_ENTRIES*$clog2(ISSUE_WIDTH)-1:0] entry_port,
    input wire [IQ_ENTRIES*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] entry_thread,

    // Oldest request per port and oldest candidate per thread
    input  wire [IQ_ENTRIES-1:0] request,
    output wire [IQ_ENTRIES-1:0] grant,
    input  wire [IQ_ENTRIES-1:0] candidate,
    output wire [IQ_ENTRIES-1:0] oldest_in_thread,

    // Relative age of the selected group
    input  wire [ ISSUE_WIDTH*IQ_ENTRIES-1:0] port_grant,
    output wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] group_older
);

  `include "pyr_defs.vh"

  // Slot of each entry written this cycle
  reg [IQ_ENTRIES-1:0] written;
  reg [IQ_ENTRIES*PORT_BITS-1:0] slot_of;
  reg [IQ_ENTRIES*PORT_BITS-1:0] port_of;
  reg [IQ_ENTRIES*THREAD_BITS-1:0] thread_of;
  integer e;
  integer k;

  always @(*) begin
    written   = {IQ_ENTRIES{1'b0}};
    slot_of   = {IQ_ENTRIES * PORT_BITS{1'b0}};
    port_of   = entry_port;
    thread_of = entry_thread;
    for (e = 0; e < IQ_ENTRIES; e = e + 1) begin
      for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin
        if (disp_onehot[k*IQ_ENTRIES+e]) begin
          written[e] = 1'b1;
          slot_of[e*PORT_BITS+:PORT_BITS] = k[PORT_BITS-1:0];
          port_of[e*PORT_BITS+:PORT_BITS] = disp_port[k*PORT_BITS+:PORT_BITS];
          thread_of[e*THREAD_BITS+:THREAD_BITS] = disp_thread[k*THREAD_BITS+:THREAD_BITS];
        end
      end
    end
  end

  // Keep one bit per pair, for i below j: i is older, same port, same thread
  wire [IQ_ENTRIES*IQ_ENTRIES-1:0] older;
  wire [IQ_ENTRIES*IQ_ENTRIES-1:0] same_port;
  wire [IQ_ENTRIES*IQ_ENTRIES-1:0] same_thread;

  genvar i;
  genvar j;
  generate
    for (i = 0; i < IQ_ENTRIES; i = i + 1) begin : g_row
      assign older[i*IQ_ENTRIES+i] = 1'b0;
      assign same_port[i*IQ_ENTRIES+i] = 1'b0;
      assign same_thread[i*IQ_ENTRIES+i] = 1'b0;

      for (j = i + 1; j < IQ_ENTRIES; j = j + 1) begin : g_col
        reg older_reg;
        reg same_port_reg;
        reg same_thread_reg;

        wire update = written[i] | written[j];
        wire both = written[i] & written[j];
        wire older_next = both ? (slot_of[i*PORT_BITS+:PORT_BITS] < slot_of[j*PORT_BITS+:PORT_BITS])
            : written[j];

        always @(posedge clk) begin
          if (rst) begin
            older_reg <= 1'b0;
            same_port_reg <= 1'b0;
            same_thread_reg <= 1'b0;
          end else if (update) begin
            older_reg <= older_next;
            same_port_reg <= (port_of[i*PORT_BITS+:PORT_BITS] == port_of[j*PORT_BITS+:PORT_BITS]);
            same_thread_reg <=
                (thread_of[i*THREAD_BITS+:THREAD_BITS] == thread_of[j*THREAD_BITS+:THREAD_BITS]);
          end
        end

        assign older[i*IQ_ENTRIES+j] = older_reg;
        assign older[j*IQ_ENTRIES+i] = ~older_reg;
        assign same_port[i*IQ_ENTRIES+j] = same_port_reg;
        assign same_port[j*IQ_ENTRIES+i] = same_port_reg;
        assign same_thread[i*IQ_ENTRIES+j] = same_thread_reg;
        assign same_thread[j*IQ_ENTRIES+i] = same_thread_reg;
      end
    end
  endgenerate

  // Pick the oldest request of each port and oldest candidate of each thread
  generate
    for (j = 0; j < IQ_ENTRIES; j = j + 1) begin : g_pick
      wire [IQ_ENTRIES-1:0] older_than_me;

      for (i = 0; i < IQ_ENTRIES; i = i + 1) begin : g_bit
        assign older_than_me[i] = older[i*IQ_ENTRIES+j];
      end

      wire [IQ_ENTRIES-1:0] port_column = older_than_me & same_port_column(j);
      wire [IQ_ENTRIES-1:0] thread_column = older_than_me & same_thread_column(j);

      assign grant[j] = request[j] & ~|(request & port_column);
      assign oldest_in_thread[j] = candidate[j] & ~|(candidate & thread_column);
    end
  endgenerate

  // Column of a pair matrix
  function [IQ_ENTRIES-1:0] same_port_column;
    input integer column;
    integer m;
    begin
      for (m = 0; m < IQ_ENTRIES; m = m + 1) begin
        same_port_column[m] = same_port[m*IQ_ENTRIES+column];
      end
    end
  endfunction

  function [IQ_ENTRIES-1:0] same_thread_column;
    input integer column;
    integer m;
    begin
      for (m = 0; m < IQ_ENTRIES; m = m + 1) begin
        same_thread_column[m] = same_thread[m*IQ_ENTRIES+column];
      end
    end
  endfunction

  // Compare the selected entries of every pair of ports
  reg [ISSUE_WIDTH*IQ_ENTRIES-1:0] older_than_selected;
  reg [ISSUE_WIDTH*ISSUE_WIDTH-1:0] group_older_bits;
  integer a;
  integer b;
  integer f;

  always @(*) begin
    older_than_selected = {ISSUE_WIDTH * IQ_ENTRIES{1'b0}};
    for (b = 0; b < ISSUE_WIDTH; b = b + 1) begin
      for (e = 0; e < IQ_ENTRIES; e = e + 1) begin
        for (f = 0; f < IQ_ENTRIES; f = f + 1) begin
          older_than_selected[b*IQ_ENTRIES+e] = older_than_selected[b*IQ_ENTRIES+e]
              | (port_grant[b*IQ_ENTRIES+f] & older[e*IQ_ENTRIES+f]);
        end
      end
    end
    for (a = 0; a < ISSUE_WIDTH; a = a + 1) begin
      for (b = 0; b < ISSUE_WIDTH; b = b + 1) begin
        group_older_bits[a*ISSUE_WIDTH+b] =
            |(port_grant[a*IQ_ENTRIES+:IQ_ENTRIES] & older_than_selected[b*IQ_ENTRIES+:IQ_ENTRIES]);
      end
    end
  end

  assign group_older = group_older_bits;

endmodule

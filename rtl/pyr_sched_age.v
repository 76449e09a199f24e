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
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] disp_thread,
    input wire [ISSUE_WIDTH*IQ_ENTRIES-1:0] disp_onehot,
    input wire [IQ_ENTRIES*$clog2(ISSUE_WIDTH)-1:0] entry_port,
    input wire [IQ_ENTRIES*pyr_index_bits(THREADS)-1:0] entry_thread,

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

  // Slot, port and thread of each entry, with this cycle's writes applied
  wire [IQ_ENTRIES-1:0] written;
  wire [IQ_ENTRIES*PORT_BITS-1:0] slot_of;
  wire [IQ_ENTRIES*PORT_BITS-1:0] port_of;
  wire [IQ_ENTRIES*THREAD_BITS-1:0] thread_of;

  genvar i;
  genvar j;
  genvar k;
  generate
    for (i = 0; i < IQ_ENTRIES; i = i + 1) begin : g_write
      wire [ISSUE_WIDTH-1:0] by_slot;
      wire [ISSUE_WIDTH*PORT_BITS-1:0] slot_field;
      wire [ISSUE_WIDTH*PORT_BITS-1:0] port_field;
      wire [ISSUE_WIDTH*THREAD_BITS-1:0] thread_field;

      for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_slot
        localparam [PORT_BITS-1:0] SLOT = k;

        assign by_slot[k] = disp_onehot[k*IQ_ENTRIES+i];
        assign slot_field[k*PORT_BITS+:PORT_BITS] = {PORT_BITS{by_slot[k]}} & SLOT;
        assign port_field[k*PORT_BITS+:PORT_BITS] =
            {PORT_BITS{by_slot[k]}} & disp_port[k*PORT_BITS+:PORT_BITS];
        assign thread_field[k*THREAD_BITS+:THREAD_BITS] =
            {THREAD_BITS{by_slot[k]}} & disp_thread[k*THREAD_BITS+:THREAD_BITS];
      end

      assign written[i] = |by_slot;
      assign slot_of[i*PORT_BITS+:PORT_BITS] = or_ports(slot_field);
      wire [  PORT_BITS-1:0] new_port = or_ports(port_field);
      wire [THREAD_BITS-1:0] new_thread = or_threads(thread_field);

      assign port_of[i*PORT_BITS+:PORT_BITS] =
          written[i] ? new_port : entry_port[i*PORT_BITS+:PORT_BITS];
      assign thread_of[i*THREAD_BITS+:THREAD_BITS] =
          written[i] ? new_thread : entry_thread[i*THREAD_BITS+:THREAD_BITS];
    end
  endgenerate

  // Keep one bit per pair, for i below j: i is older, same port, same thread
  wire [IQ_ENTRIES*IQ_ENTRIES-1:0] older;
  wire [IQ_ENTRIES*IQ_ENTRIES-1:0] same_port;
  wire [IQ_ENTRIES*IQ_ENTRIES-1:0] same_thread;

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

  // Pick the oldest request of each port and oldest candidate of each thread.
  // The masks come from registers, so a request passes one AND-OR only.
  generate
    for (j = 0; j < IQ_ENTRIES; j = j + 1) begin : g_pick
      wire [IQ_ENTRIES-1:0] port_column;
      wire [IQ_ENTRIES-1:0] thread_column;

      for (i = 0; i < IQ_ENTRIES; i = i + 1) begin : g_bit
        assign port_column[i]   = older[i*IQ_ENTRIES+j] & same_port[i*IQ_ENTRIES+j];
        assign thread_column[i] = older[i*IQ_ENTRIES+j] & same_thread[i*IQ_ENTRIES+j];
      end

      assign grant[j] = request[j] & ~|(request & port_column);
      assign oldest_in_thread[j] = candidate[j] & ~|(candidate & thread_column);
    end
  endgenerate

  // Compare the selected entries of every pair of ports
  wire [ISSUE_WIDTH*IQ_ENTRIES-1:0] older_than_selected;

  generate
    for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_selected
      for (i = 0; i < IQ_ENTRIES; i = i + 1) begin : g_entry
        assign older_than_selected[k*IQ_ENTRIES+i] =
            |(port_grant[k*IQ_ENTRIES+:IQ_ENTRIES] & older[i*IQ_ENTRIES+:IQ_ENTRIES]);
      end

      for (j = 0; j < ISSUE_WIDTH; j = j + 1) begin : g_other
        assign group_older[j*ISSUE_WIDTH+k] =
            |(port_grant[j*IQ_ENTRIES+:IQ_ENTRIES] & older_than_selected[k*IQ_ENTRIES+:IQ_ENTRIES]);
      end
    end
  endgenerate

  // OR the fields of all slots
  function [PORT_BITS-1:0] or_ports;
    input [ISSUE_WIDTH*PORT_BITS-1:0] fields;
    integer f;
    begin
      or_ports = {PORT_BITS{1'b0}};
      for (f = 0; f < ISSUE_WIDTH; f = f + 1) begin
        or_ports = or_ports | fields[f*PORT_BITS+:PORT_BITS];
      end
    end
  endfunction

  function [THREAD_BITS-1:0] or_threads;
    input [ISSUE_WIDTH*THREAD_BITS-1:0] fields;
    integer f;
    begin
      or_threads = {THREAD_BITS{1'b0}};
      for (f = 0; f < ISSUE_WIDTH; f = f + 1) begin
        or_threads = or_threads | fields[f*THREAD_BITS+:THREAD_BITS];
      end
    end
  endfunction

endmodule

// Register bank RAM

module pyr_bank_ram #(
    parameter ROWS = 32,
    parameter WIDTH = 64,
    parameter READ_PORTS = 4,
    parameter WRITE_PORTS = 2
) (
    input wire clk,

    input wire [READ_PORTS*((ROWS > 1) ? $clog2(ROWS) : 1)-1:0] read_addr,
    output wire [READ_PORTS*WIDTH-1:0] read_data,

    input wire [WRITE_PORTS-1:0] write_en,
    input wire [WRITE_PORTS*((ROWS > 1) ? $clog2(ROWS) : 1)-1:0] write_addr,
    input wire [WRITE_PORTS*WIDTH-1:0] write_data
);

  localparam ADDR_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;

  wire [WIDTH-1:0] row_data[0:ROWS-1];

  genvar row;
  genvar port;

  // Store rows
  // Writes to one row never meet, so a later write port simply overrides an
  // earlier one here.
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : gen_row
      localparam [ADDR_BITS-1:0] ROW_ADDR = row;
      reg [WIDTH-1:0] data_reg;
      reg [WIDTH-1:0] data_next;
      integer w;

      always @* begin
        data_next = data_reg;
        for (w = 0; w < WRITE_PORTS; w = w + 1) begin
          if (write_en[w] && write_addr[w*ADDR_BITS+:ADDR_BITS] == ROW_ADDR) begin
            data_next = write_data[w*WIDTH+:WIDTH];
          end
        end
      end

      always @(posedge clk) begin
        data_reg <= data_next;
      end

      assign row_data[row] = data_reg;
    end
  endgenerate

  // Read rows
  generate
    for (port = 0; port < READ_PORTS; port = port + 1) begin : gen_read
      assign read_data[port*WIDTH+:WIDTH] = row_data[read_addr[port*ADDR_BITS+:ADDR_BITS]];
    end
  endgenerate

endmodule

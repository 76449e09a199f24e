// Rename write values of the map

module pyr_ren_map_write #(
    parameter THREADS = 4,
    parameter AREGS = 32,
    parameter PREGS = 512,
    parameter WIDTH = 8,
    parameter ROB_BITS = 8,
    parameter CKPTS = 8,
    parameter WR_LANES = 17,
    parameter OP_BITS = 8
) (
    // Register written by each slot, one-hot, and the slot's new tag
    input wire [WIDTH*AREGS-1:0] dest_write,
    input wire [WIDTH*$clog2(PREGS)-1:0] new_tag,

    // Registers written by the group, and the tag each one takes
    output wire [AREGS-1:0] rename_hit,
    output wire [AREGS*$clog2(PREGS)-1:0] rename_value
);

  `include "pyr_ren_defs.vh"

  genvar a;
  genvar i;

  generate
    for (a = 0; a < AREGS; a = a + 1) begin : g_register
      wire [WIDTH-1:0] slot;
      reg [TAG_BITS-1:0] value;
      integer n;

      for (i = 0; i < WIDTH; i = i + 1) begin : g_slot
        assign slot[i] = dest_write[i*AREGS+a];
      end

      // Select the tag of the one slot that writes the register
      always @* begin
        value = {TAG_BITS{1'b0}};
        for (n = 0; n < WIDTH; n = n + 1) begin
          value = value | ({TAG_BITS{slot[n]}} & new_tag[n*TAG_BITS+:TAG_BITS]);
        end
      end

      assign rename_hit[a] = |slot;
      assign rename_value[a*TAG_BITS+:TAG_BITS] = value;
    end
  endgenerate

endmodule

// Integration testbench signal bundle

// Fields are sized for the largest legal build (8 slots, 8 threads, 64
// registers, 9-bit tags, 16-bit ROB ids, 32-bit opcodes, 64-bit data, 17
// lanes), so the classes need no parameters. The top slices each field to the
// build in use.
interface pyr_int_if (
    input logic clk
);
  logic        rst;

  // Rename input
  logic        ren_valid       [ 8];
  logic        ren_ready       [ 8];
  logic [ 2:0] ren_thread;
  logic [31:0] ren_opcode      [ 8];
  logic [ 1:0] ren_class       [ 8];
  logic        ren_ckpt        [ 8];
  logic        ren_src_valid   [ 8] [2];
  logic [ 5:0] ren_src_areg    [ 8] [2];
  logic        ren_dest_valid  [ 8];
  logic [ 5:0] ren_dest_areg   [ 8];

  // Dispatch, between the engine and the register file
  logic        disp_valid      [ 8];
  logic        disp_ready      [ 8];
  logic [ 2:0] disp_thread     [ 8];
  logic [15:0] disp_rob        [ 8];
  logic [31:0] disp_opcode     [ 8];
  logic [ 1:0] disp_class      [ 8];
  logic        disp_src_valid  [ 8] [2];
  logic [ 8:0] disp_src_tag    [ 8] [2];
  logic        disp_src_ready  [ 8] [2];
  logic        disp_dest_valid [ 8];
  logic [ 8:0] disp_dest_tag   [ 8];

  // Written lanes, from inside the register file
  logic        written_valid   [17];
  logic [ 8:0] written_tag     [17];

  // Commit
  logic        cmt_valid       [ 8];
  logic [ 2:0] cmt_thread;
  logic [15:0] cmt_rob         [ 8];

  // Flush, to both blocks
  logic        flush_valid;
  logic [ 2:0] flush_thread;
  logic [15:0] flush_rob;

  // Issue ports
  logic        issue_valid     [ 8];
  logic [ 2:0] issue_thread    [ 8];
  logic [15:0] issue_rob       [ 8];
  logic [31:0] issue_opcode    [ 8];
  logic [ 1:0] issue_class     [ 8];
  logic        issue_dest_valid[ 8];
  logic [ 8:0] issue_dest_tag  [ 8];
  logic [63:0] issue_operand   [ 8] [2];

  // Results and load resolution
  logic        result_valid    [ 8];
  logic [63:0] result_data     [ 8];
  logic        ldres_valid     [ 8];
  logic        ldres_hit       [ 8];

  // Fill
  logic        fill_valid;
  logic        fill_ready;
  logic [ 2:0] fill_thread;
  logic [15:0] fill_rob;
  logic        fill_dest_valid;
  logic [ 8:0] fill_tag;
  logic [63:0] fill_data;

  // Completion lanes
  logic        cmpl_valid      [17];
  logic [ 2:0] cmpl_thread     [17];
  logic [15:0] cmpl_rob        [17];
endinterface

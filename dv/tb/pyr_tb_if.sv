// Testbench signal bundle

// Every field is sized for the largest legal build (8 slots, 8 threads, 9-bit
// tags, 16-bit ROB ids, 32-bit opcodes, 64-bit data), so the classes need no
// parameters. The top slices each field to the build in use.
interface pyr_tb_if (
    input logic clk
);
  logic        rst;

  // Dispatch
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
  logic        fill_dest_valid = 1'b1;
  logic [ 8:0] fill_tag;
  logic [63:0] fill_data;

  // Flush
  logic        flush_valid;
  logic [ 2:0] flush_thread;
  logic [15:0] flush_rob;

  // Completion lanes
  logic        cmpl_valid      [17];
  logic [ 2:0] cmpl_thread     [17];
  logic [15:0] cmpl_rob        [17];

  // Performance events
  logic [ 3:0] perf_selected;
  logic [ 3:0] perf_kill_read;
  logic [ 3:0] perf_kill_write;
  logic [ 3:0] perf_kill_group;
  logic [ 4:0] perf_kill_miss;
  logic        perf_guard;
endinterface

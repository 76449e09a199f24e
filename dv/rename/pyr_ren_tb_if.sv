// Rename testbench signal bundle

// Every field is sized for the largest legal build (8 slots, 8 threads, 17
// lanes, 9-bit tags, 6-bit registers, 32-bit opcodes), so the classes need no
// parameters. The top slices each field to the build in use.
interface pyr_ren_tb_if (
    input logic clk
);
  logic        rst;

  // Rename input
  logic        ren_valid         [ 8];
  logic        ren_ready         [ 8];
  logic [ 2:0] ren_thread;
  logic [31:0] ren_opcode        [ 8];
  logic [ 1:0] ren_class         [ 8];
  logic        ren_ckpt          [ 8];
  logic        ren_src_valid     [ 8] [2];
  logic [ 5:0] ren_src_areg      [ 8] [2];
  logic        ren_dest_valid    [ 8];
  logic [ 5:0] ren_dest_areg     [ 8];

  // Dispatch
  logic        disp_valid        [ 8];
  logic        disp_ready        [ 8];
  logic [ 2:0] disp_thread       [ 8];
  logic [15:0] disp_rob          [ 8];
  logic [31:0] disp_opcode       [ 8];
  logic [ 1:0] disp_class        [ 8];
  logic        disp_src_valid    [ 8] [2];
  logic [ 8:0] disp_src_tag      [ 8] [2];
  logic        disp_src_ready    [ 8] [2];
  logic        disp_dest_valid   [ 8];
  logic [ 8:0] disp_dest_tag     [ 8];

  // Written tags
  logic        wr_valid          [17];
  logic [ 8:0] wr_tag            [17];

  // Commit
  logic        cmt_valid         [ 8];
  logic [ 2:0] cmt_thread;
  logic [15:0] cmt_rob           [ 8];

  // Flush
  logic        flush_valid;
  logic [ 2:0] flush_thread;
  logic [15:0] flush_rob;

  // Performance events
  logic [ 3:0] perf_renamed;
  logic        perf_stall_free   [ 8];
  logic        perf_stall_log    [ 8];
  logic        perf_stall_recover[ 8];
  logic        perf_stall_down   [ 8];
  logic        perf_ckpt_miss;
  logic        perf_walk         [ 8];
endinterface

// Pyracantha-RF top level

module pyr_top #(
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

    // Dispatch
    input wire [ISSUE_WIDTH-1:0] s_disp_valid,
    output wire [THREADS-1:0] s_disp_ready,
    input wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_disp_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] s_disp_rob,
    input wire [ISSUE_WIDTH*OP_BITS-1:0] s_disp_opcode,
    input wire [ISSUE_WIDTH*2-1:0] s_disp_class,
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src0_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_ready,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src1_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_ready,
    input wire [ISSUE_WIDTH-1:0] s_disp_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_dest_tag,

    // Issue ports
    output wire [ISSUE_WIDTH-1:0] m_issue_valid,
    output wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] m_issue_thread,
    output wire [ISSUE_WIDTH*ROB_BITS-1:0] m_issue_rob,
    output wire [ISSUE_WIDTH*OP_BITS-1:0] m_issue_opcode,
    output wire [ISSUE_WIDTH*2-1:0] m_issue_class,
    output wire [ISSUE_WIDTH-1:0] m_issue_dest_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] m_issue_dest_tag,
    output wire [ISSUE_WIDTH*DATA_BITS-1:0] m_issue_operand0,
    output wire [ISSUE_WIDTH*DATA_BITS-1:0] m_issue_operand1,

    // Results
    input wire [ISSUE_WIDTH-1:0] s_result_valid,
    input wire [ISSUE_WIDTH*DATA_BITS-1:0] s_result_data,

    // Load resolution, one lane per load port
    input wire [pyr_load_ports(PORT_CLASSES)-1:0] s_ldres_valid,
    input wire [pyr_load_ports(PORT_CLASSES)-1:0] s_ldres_hit,

    // Fill
    input wire s_fill_valid,
    output wire s_fill_ready,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_fill_thread,
    input wire [ROB_BITS-1:0] s_fill_rob,
    input wire [$clog2(PREGS)-1:0] s_fill_tag,
    input wire [DATA_BITS-1:0] s_fill_data,

    // Flush
    input wire s_flush_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Completion
    output wire [2*ISSUE_WIDTH:0] m_cmpl_valid,
    output wire [(2*ISSUE_WIDTH+1)*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] m_cmpl_thread,
    output wire [(2*ISSUE_WIDTH+1)*ROB_BITS-1:0] m_cmpl_rob,

    // Performance events
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_selected,
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_read,
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_write,
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_group,
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_miss,
    output wire perf_guard
);

  `include "pyr_defs.vh"

  // Test a value for a power of two
  function is_power_of_two;
    input integer value;
    begin
      is_power_of_two = (value > 0) && ((value & (value - 1)) == 0);
    end
  endfunction

  // Test every port mask for at least one class
  function masks_nonzero;
    input [MASK_BITS*ISSUE_WIDTH-1:0] classes;
    integer p;
    begin
      masks_nonzero = 1'b1;
      for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
        if (classes[p*MASK_BITS+:MASK_BITS] == {MASK_BITS{1'b0}}) begin
          masks_nonzero = 1'b0;
        end
      end
    end
  endfunction

  // Collect the classes carried by any port
  function [MASK_BITS-1:0] classes_carried;
    input [MASK_BITS*ISSUE_WIDTH-1:0] classes;
    integer p;
    begin
      classes_carried = {MASK_BITS{1'b0}};
      for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
        classes_carried = classes_carried | classes[p*MASK_BITS+:MASK_BITS];
      end
    end
  endfunction

  // Stop elaboration on an illegal parameter. Each failing rule instantiates
  // a module that does not exist, named after the rule, because Verilog-2005
  // has no elaboration-time error that every tool reports.
  generate
    if (THREADS < 1 || THREADS > 8) begin : g_check_threads
      pyr_top_threads_must_be_1_to_8 check ();
    end
    if (PREGS < 128 || PREGS > 512 || !is_power_of_two(PREGS)) begin : g_check_pregs
      pyr_top_pregs_must_be_power_of_two_128_to_512 check ();
    end
    if (BANKS < 2 || BANKS > 32 || !is_power_of_two(BANKS)) begin : g_check_banks
      pyr_top_banks_must_be_power_of_two_2_to_32 check ();
    end
    if (PREGS < 2 * BANKS) begin : g_check_rows
      pyr_top_banks_must_hold_two_registers_each check ();
    end
    if (READ_PORTS < 1 || READ_PORTS > 4) begin : g_check_read_ports
      pyr_top_read_ports_must_be_1_to_4 check ();
    end
    if (WRITE_PORTS < 1 || WRITE_PORTS > 2) begin : g_check_write_ports
      pyr_top_write_ports_must_be_1_or_2 check ();
    end
    if (ISSUE_WIDTH < 2 || ISSUE_WIDTH > 8) begin : g_check_issue_width
      pyr_top_issue_width_must_be_2_to_8 check ();
    end
    if (DATA_BITS != 32 && DATA_BITS != 64) begin : g_check_data_bits
      pyr_top_data_bits_must_be_32_or_64 check ();
    end
    if (IQ_ENTRIES < 8 || IQ_ENTRIES > 64 || !is_power_of_two(
            IQ_ENTRIES
        )) begin : g_check_iq_entries
      pyr_top_iq_entries_must_be_power_of_two_8_to_64 check ();
    end
    if (IQ_THREAD_CAP < ISSUE_WIDTH || IQ_THREAD_CAP > IQ_ENTRIES) begin : g_check_iq_thread_cap
      pyr_top_iq_thread_cap_must_be_issue_width_to_iq_entries check ();
    end
    if (LAT_ALU < 1 || LAT_ALU > 6) begin : g_check_lat_alu
      pyr_top_lat_alu_must_be_1_to_6 check ();
    end
    if (LAT_MUL < 1 || LAT_MUL > 6) begin : g_check_lat_mul
      pyr_top_lat_mul_must_be_1_to_6 check ();
    end
    if (LAT_LOAD < 3 || LAT_LOAD > 6) begin : g_check_lat_load
      pyr_top_lat_load_must_be_3_to_6 check ();
    end
    if (BYPASS_SKIP != 0 && BYPASS_SKIP != 1) begin : g_check_bypass_skip
      pyr_top_bypass_skip_must_be_0_or_1 check ();
    end
    if (READ_SHARE != 0 && READ_SHARE != 1) begin : g_check_read_share
      pyr_top_read_share_must_be_0_or_1 check ();
    end
    if (!masks_nonzero(PORT_CLASSES)) begin : g_check_port_masks
      pyr_top_every_port_mask_must_be_nonzero check ();
    end
    if (classes_carried(PORT_CLASSES) != {MASK_BITS{1'b1}}) begin : g_check_port_classes
      pyr_top_every_class_must_have_a_port check ();
    end
    if (ROB_BITS < 2 || ROB_BITS > 16) begin : g_check_rob_bits
      pyr_top_rob_bits_must_be_2_to_16 check ();
    end
    if (OP_BITS < 1 || OP_BITS > 32) begin : g_check_op_bits
      pyr_top_op_bits_must_be_1_to_32 check ();
    end
    if (GUARD_KILLS < 1 || GUARD_KILLS > 15) begin : g_check_guard_kills
      pyr_top_guard_kills_must_be_1_to_15 check ();
    end
    if (GUARD_WAIT < 16 || GUARD_WAIT > 255) begin : g_check_guard_wait
      pyr_top_guard_wait_must_be_16_to_255 check ();
    end
  endgenerate

endmodule

# Pyracantha-RF timing constraints, 384 MHz

set clk_period 2604

create_clock -name clk -period $clk_period [get_ports clk]

# Clock of the neighbouring registers
# Registers outside the block hang on the same clock tree as those inside, so
# port delays are counted from the clock pin of one register of the block.
# Once the tree is built, that pin follows the tree's insertion delay at each
# corner (about 140 ps at the fast corner and 230 to 260 ps at the slow corner
# in the reduced layout), which a virtual clock of one latency cannot. Counted from
# the clock port instead, every input would carry the whole insertion delay as
# a hold violation and as setup credit. Which register is taken matters only
# by its skew to the others. A unit without registers has no tree, so its
# delays are counted from the clock itself.
set io_reference [lindex [all_registers -clock_pins] 0]
if {$io_reference eq ""} {
  set io_clock [list -clock clk]
} else {
  set io_clock [list -clock clk -reference_pin $io_reference]
}

# Clock uncertainty
# Setup keeps 50 ps for the jitter of the core clock and the skew between this
# tree and the trees of the neighbouring blocks, which the reference pin cannot
# show. Hold keeps 20 ps for that skew alone, because jitter moves both edges
# of a hold check together.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port load and input slew
# Every block port crosses the core on repeated wires. An output drives about
# 50 um of wire at 0.17 fF/um to the first repeater outside the block, and that
# repeater's pin, 10 fF in all. An input arrives with the slew of a BUFx4
# repeater at the end of a segment of about 100 um, 80 ps at the slow corner.
# Both are set with each port's budget, so a unit run gives them to the
# ports it shares with the block and none to its ports between units, whose
# wires lie inside their arrival times.
set port_load 10
set port_slew 80

# Budget a group of ports
# Delays are given as fractions of the period. A port of the group that the
# current design lacks is skipped, so a unit run reads the same file.
array unset ::block_budget
proc port_budget {direction fraction_max fraction_min patterns} {
  set ports [get_ports -quiet $patterns]
  if {[llength $ports] == 0} {
    return
  }
  set period [get_property [get_clocks clk] period]
  set delay_max [expr {$period * $fraction_max}]
  set delay_min [expr {$period * $fraction_min}]
  if {$direction eq "in"} {
    set_input_delay -max $delay_max {*}$::io_clock $ports
    set_input_delay -min $delay_min {*}$::io_clock $ports
    set_input_transition $::port_slew $ports
  } else {
    set_output_delay -max $delay_max {*}$::io_clock $ports
    set_output_delay -min $delay_min {*}$::io_clock $ports
    set_load $::port_load $ports
  }
  foreach port $ports {
    set ::block_budget([get_full_name $port]) $direction
  }
}

# Minimum delays
# Every input comes from a register outside the block and changes no sooner
# than its clock-to-Q at the fast corner, about 0.02 of the period. Every
# output goes to a register whose hold time at the fast corner is about zero.

# Dispatch from rename
# Slots leave the rename pipeline register and cross the core to the block.
port_budget in 0.30 0.02 {s_disp_valid s_disp_thread s_disp_rob s_disp_opcode s_disp_class}
port_budget in 0.30 0.02 {s_disp_src0_valid s_disp_src0_tag s_disp_src0_ready}
port_budget in 0.30 0.02 {s_disp_src1_valid s_disp_src1_tag s_disp_src1_ready}
port_budget in 0.30 0.02 {s_disp_dest_valid s_disp_dest_tag}

# Results from execution
# A result is the output of the execution unit's last stage, about 1.2 ns of
# adder at the slow corner after clock-to-Q.
port_budget in 0.50 0.02 {s_result_valid s_result_data}

# Load resolution and fill from the load unit
# Hit or miss is decided by the data cache tag compare in its own cycle. A
# fill leaves the load unit's fill buffer register.
port_budget in 0.50 0.02 {s_ldres_valid s_ldres_hit}
port_budget in 0.30 0.02 {s_fill_valid s_fill_dest_valid s_fill_thread s_fill_rob s_fill_tag s_fill_data}

# Flush from the ROB
# The flush leaves the ROB's register and crosses the core.
port_budget in 0.30 0.02 {s_flush_valid s_flush_thread s_flush_rob}

# Reset
# Reset leaves the reset synchronizer register. The block's own buffer tree,
# built in layout, follows the port.
port_budget in 0.20 0.02 {rst}

# Issue ports leaving the block
# Issue fields are registered here and are decoded into the execution unit's
# input register. Operands go straight into the operand register, so the
# issue-stage bypass (s_result_* to m_issue_operand*) is the one combinational
# path from an input to an output. It gets what the two port delays leave,
# 0.40 of the period (about 1 ns), and no exception.
port_budget out 0.30 0.00 {m_issue_valid m_issue_thread m_issue_rob m_issue_opcode m_issue_class}
port_budget out 0.30 0.00 {m_issue_dest_valid m_issue_dest_tag}
port_budget out 0.10 0.00 {m_issue_operand0 m_issue_operand1}

# Completions leaving the block
# The ROB decodes the ROB id into an entry write enable before its register.
port_budget out 0.40 0.00 {m_cmpl_valid m_cmpl_thread m_cmpl_rob}

# Event counts
# Each count feeds an adder of the performance counters.
port_budget out 0.50 0.00 {perf_selected perf_kill_read perf_kill_write perf_kill_group perf_kill_miss perf_guard}

# Ready outputs
# Rename stalls on the ready bits in the same cycle, which is a long path on
# its side. The reset gate in front of them is a second path from an input to
# an output, and rst leaves it 0.20 of the period.
port_budget out 0.60 0.00 {s_disp_ready s_fill_ready}

# Check that every block port has a budget
# A port added to the block without a group here stops the run.
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  regsub {\[[0-9]+\]$} $name {} base
  if {[regexp {^(s_|m_|perf_|rst$)} $base] && ![info exists ::block_budget($name)]} {
    error "constraint.sdc: port $name has no budget"
  }
}

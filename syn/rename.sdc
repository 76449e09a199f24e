# Rename engine timing constraints, 384 MHz

set clk_period 2604

create_clock -name clk -period $clk_period [get_ports clk]

# Clock of the neighbouring registers
# Port delays are counted from the clock pin of one register of the engine,
# which follows the clock tree's insertion delay at each corner as the
# registers outside the engine do. A unit without registers has no tree, so
# its delays are counted from the clock itself.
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
# Every input comes from a register outside the engine and changes no sooner
# than its clock-to-Q at the fast corner, about 0.02 of the period. Every
# output goes to a register whose hold time at the fast corner is about zero.

# Rename group from the front end
# The group leaves the front end's decode register and crosses the core, as
# dispatch does on its way into the register file.
port_budget in 0.30 0.02 {s_ren_valid s_ren_thread s_ren_opcode s_ren_class s_ren_ckpt}
port_budget in 0.30 0.02 {s_ren_src0_valid s_ren_src0_areg s_ren_src1_valid s_ren_src1_areg}
port_budget in 0.30 0.02 {s_ren_dest_valid s_ren_dest_areg}

# Commit and flush from the ROB
# Both leave the ROB's registers and cross the core, as the flush into the
# register file does.
port_budget in 0.30 0.02 {s_cmt_valid s_cmt_thread s_cmt_rob}
port_budget in 0.30 0.02 {s_flush_valid s_flush_thread s_flush_rob}

# Written lanes from the ROB
# The ROB drives one lane for each completion lane of the register file, which
# leaves a lane register in pyr_byp. It reads the destination tag and its valid
# bit by thread and ROB id, and the read and the two crossings of the core
# bring both to the engine at 0.60 of the period.
port_budget in 0.60 0.02 {s_wr_valid s_wr_tag}

# Consumer ready
# m_disp_ready is the register file's registered s_disp_ready after its reset
# gate, so it is taken as a registered crossing. The register file's own
# constraints let it arrive as late as 0.40, but m_disp_valid passes it
# straight back to s_disp_valid, which is due at 0.30. This leaves 0.10 of the
# period for the thread select and the gate.
port_budget in 0.20 0.02 {m_disp_ready}

# Reset
# Reset leaves the reset synchronizer register. The engine's own buffer tree,
# built in layout, follows the port.
port_budget in 0.20 0.02 {rst}

# Dispatch to the register file
# The register file takes s_disp_* at 0.30 of the period.
port_budget out 0.70 0.00 {m_disp_valid m_disp_thread m_disp_rob m_disp_opcode m_disp_class}
port_budget out 0.70 0.00 {m_disp_src0_valid m_disp_src0_tag m_disp_src0_ready}
port_budget out 0.70 0.00 {m_disp_src1_valid m_disp_src1_tag m_disp_src1_ready}
port_budget out 0.70 0.00 {m_disp_dest_valid m_disp_dest_tag}

# Ready to the front end
# The front end stalls on s_ren_ready in the same cycle, as rename does on the
# register file's ready bits.
port_budget out 0.60 0.00 {s_ren_ready}

# Event counts
# Each count feeds an adder of the performance counters.
port_budget out 0.50 0.00 {perf_renamed perf_stall_free perf_stall_log perf_stall_recover}
port_budget out 0.50 0.00 {perf_stall_down perf_ckpt_miss perf_walk}

# Check that every block port has a budget
# A port added to the engine without a group here stops the run.
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  regsub {\[[0-9]+\]$} $name {} base
  if {[regexp {^(s_|m_|perf_|rst$)} $base] && ![info exists ::block_budget($name)]} {
    error "rename.sdc: port $name has no budget"
  }
}

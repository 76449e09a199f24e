# Post-synthesis timing at the slow corner

foreach lib $::env(PYR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(PYR_NETLIST)
link_design pyr_top
read_sdc $::env(PYR_SDC)

# Report the worst paths and the wakeup-select loop
puts "worst slack (ps): [sta::format_time [sta::worst_slack -max] 1]"
report_tns
report_checks -path_delay max -group_path_count 10 -format end
report_checks -path_delay max -through [get_pins -hierarchical u_sched/*] -format full

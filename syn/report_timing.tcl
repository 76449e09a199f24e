# Post-synthesis timing at the slow corner

set report [open $::env(PYR_REPORT) w]

# Read the design and its constraints
foreach lib $::env(PYR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(PYR_NETLIST)
link_design $::env(PYR_TOP)
foreach sdc $::env(PYR_SDC) {
  read_sdc $sdc
}

# Leave out reset paths
# Reset is one unbuffered net until placement, so its paths are not timed
# here. The layout flow buffers and times it.
if {[llength [get_ports -quiet rst]] > 0} {
  set_false_path -from [get_ports rst]
}

sta::set_thread_count $::env(NUM_CORES)

# Print the time unit
puts $report "units time [sta::unit_scale_abbrev_suffix time]"

# Print the budgets of a unit run
if {[array exists ::unit_budget_report]} {
  puts $report "budget default $::unit_budget_report(default)"
  foreach key [lsort [array names ::unit_budget_report *,*]] {
    lassign [split $key ,] direction port
    puts $report "budget $direction $port $::unit_budget_report($key)"
  }
}

# Print slack and the worst paths
# worst_slack and total_negative_slack return user units (ps), so they are
# printed as they are and not passed through format_time.
puts $report "wns [format %.1f [sta::worst_slack -max]]"
puts $report "tns [format %.1f [sta::total_negative_slack -max]]"
# Take the ten worst over every path group
set paths [find_timing_paths -path_delay max -group_path_count 10 -sort_by_slack]
foreach path [lrange $paths 0 9] {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $report "path [format %.1f [get_property $path slack]] $start $end"
}
puts $report "end of report"
close $report

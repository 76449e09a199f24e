# Pin groups of the rename engine layout

# Keep reset beside the dispatch handshake
# rst gates m_disp_valid, and both rst and m_disp_ready arrive with only 0.10
# of the period left to reach m_disp_valid. Pins placed by wire length alone
# put rst across the core from the dispatch pins, because its loads are spread
# over every register, so the group is fixed here.
set dispatch_pins {}
foreach port [get_ports {rst m_disp_ready* m_disp_valid*}] {
  lappend dispatch_pins [get_full_name $port]
}
set_io_pin_constraint -group -pin_names $dispatch_pins

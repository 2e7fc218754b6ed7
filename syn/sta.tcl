# =============================================================================
# sta.tcl : slow-corner setup timing of the synthesized netlist
# =============================================================================

# =============================================================================
# Design
# =============================================================================

# The ASAP7 cell libraries come first, so the SDC is read in picoseconds.
foreach lib $::env(KQ_LIBS) {
  read_liberty $lib
}
read_verilog $::env(KQ_NETLIST)
link_design $::env(KQ_DESIGN)
read_sdc $::env(KQ_SDC)

# A reset net has no buffer tree before placement. In the full design the leaf
# nets of the reset tree are left out here, and in a unit built alone its
# rst_n port is. Make pnr times both from the unit's rst_n port, whose budget
# covers the leaf flop in front of it.
set reset_leaves [get_pins -quiet u_reset_tree/leaf_rst_n*]
if {[llength $reset_leaves] > 0} {
  set_false_path -through $reset_leaves
} else {
  set_false_path -from [get_ports rst_n]
}

# =============================================================================
# Reports
# =============================================================================

# The folder is emptied first, because the linked run reuses it and a report
# that this run does not write must be missing rather than stale.
set reports $::env(KQ_REPORTS)
file delete -force $reports
file mkdir $reports

# A flop loaded with a constant after reset has only the reset as its input,
# so it is unconstrained once the reset is excluded. Those endpoints are listed
# apart from the other set-up checks.
check_setup -verbose -no_input_delay -no_output_delay -multiple_clock -no_clock \
  -loops -generated_clocks > $reports/check_setup.rpt
check_setup -verbose -unconstrained_endpoints > $reports/unconstrained.rpt
report_worst_slack -max -digits 1 > $reports/worst_slack.rpt
report_tns -max -digits 1 >> $reports/worst_slack.rpt

# one line per endpoint, worst first
report_checks -path_delay max -format summary -group_path_count 10000000 \
  -endpoint_path_count 1 -digits 1 > $reports/endpoints.rpt

# full paths of the worst endpoints
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $reports/paths.rpt

# =============================================================================
# Channel boundary
# =============================================================================

# Only the linked netlist holds channel instances. Paths leaving a channel and
# paths entering one are reported apart, one line per endpoint.
set channel_out {}
set channel_in  {}
foreach cell [get_cells *] {
  if {[string match "kq_channel*" [get_property $cell ref_name]]} {
    foreach pin [get_pins -of_objects $cell] {
      switch [get_property $pin direction] {
        output { lappend channel_out $pin }
        input  { lappend channel_in $pin }
      }
    }
  }
}

if {[llength $channel_out] > 0} {
  report_checks -path_delay max -format summary -through $channel_out \
    -group_path_count 10000000 -endpoint_path_count 1 -digits 1 > $reports/boundary_out.rpt
  report_checks -path_delay max -format summary -through $channel_in \
    -group_path_count 10000000 -endpoint_path_count 1 -digits 1 > $reports/boundary_in.rpt
}

# =============================================================================
# Reset tree
# =============================================================================

# Paths from the pin and from the tree's own flops, one line per endpoint
if {[llength $reset_leaves] > 0} {
  report_checks -path_delay max -format summary -from [get_ports rst_n] \
    -group_path_count 10000 -endpoint_path_count 1 -digits 1 > $reports/reset_pin.rpt
  report_checks -path_delay max -format summary -from [get_cells u_reset_tree/*] \
    -group_path_count 10000 -endpoint_path_count 1 -digits 1 > $reports/reset_tree.rpt
}

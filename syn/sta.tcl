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

# The reset net has no buffer tree before placement, so its paths are left
# out. The layout of each unit times its own reset net from its rst_n port,
# and the distribution above the units is timed by no run.
set_false_path -from [get_ports rst_n]

# =============================================================================
# Reports
# =============================================================================

set reports $::env(KQ_REPORTS)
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

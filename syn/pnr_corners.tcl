# =============================================================================
# pnr_corners.tcl : routed slack per corner and unrouted nets
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef

set reports $::env(REPORTS_DIR)

# =============================================================================
# Slack per corner
# =============================================================================

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -format slack_only -digits 1 \
    > $reports/kq_setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -format slack_only -digits 1 \
    > $reports/kq_hold_$corner.rpt
  report_checks -path_delay max -scenes $corner -fields {fanout cap slew} -digits 1 \
    > $reports/kq_setup_path_$corner.rpt
  report_checks -path_delay min -scenes $corner -fields {fanout cap slew} -digits 1 \
    > $reports/kq_hold_path_$corner.rpt
}

# =============================================================================
# Unrouted nets
# =============================================================================

# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set stream [open $reports/kq_unrouted.rpt w]
puts $stream "unrouted nets $unrouted"
close $stream

# =============================================================================
# pnr_corners.tcl : routed slack per corner and timing coverage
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

# The worst slack is written to 1e-6 ps, because the report rounds a slack
# between -0.05 and 0 ps at one digit to 0.0 and drops the sign.
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -format slack_only -digits 6 \
    > $reports/kq_setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -format slack_only -digits 6 \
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

# =============================================================================
# Timing coverage
# =============================================================================

# A path that is not timed has no slack to fail, so untimed endpoints,
# unclocked registers, ports without delays and loops are listed here. The
# report is empty when there are none.
check_setup -verbose -no_input_delay -no_output_delay -multiple_clock -no_clock \
  -unconstrained_endpoints -loops -generated_clocks > $reports/kq_check_setup.rpt

# Check_setup lists neither a port with a maximum delay only, which has no
# minimum arrival and so no timed hold path, nor a path cut by an exception or
# a constant. Both are read back from the constraints as loaded. Any command
# other than the clock and the port delays counts as an exception, so that a
# false path, a constant, a clock latency, uncertainty or derate cannot ease a
# path unseen, nor can a port delay taken from another reference.
set sdc $reports/kq_corners.sdc
write_sdc -no_timestamp $sdc
set bounds [dict create]
set exceptions 0
set stream [open $sdc r]
set text [string map [list "\\\n" " "] [read $stream]]
close $stream
foreach line [split $text "\n"] {
  if {[regexp {^\s*(#.*)?$} $line]} {
    continue
  }
  if {[regexp {^(current_design|create_clock|set_propagated_clock)\M} $line]} {
    continue
  }
  if {![regexp {^set_(input|output)_delay .*\[get_ports \{(.+)\}\]$} $line -> direction ports] ||
      [regexp { -(clock_fall|reference_pin|network_latency_included|source_latency_included)\M} $line]} {
    incr exceptions
    puts "timing exception: $line"
    continue
  }
  if {[regexp { -min } $line]} {
    set kinds min
  } elseif {[regexp { -max } $line]} {
    set kinds max
  } else {
    set kinds {min max}
  }
  foreach port $ports {
    foreach kind $kinds {
      dict set bounds $direction $port $kind 1
    }
  }
}

proc port_bounds {bounds direction ports} {
  set missing {min 0 max 0}
  foreach port $ports {
    set name [get_full_name $port]
    foreach kind {min max} {
      if {![dict exists $bounds $direction $name $kind]} {
        dict incr missing $kind
        puts "no $kind $direction delay on $name"
      }
    }
  }
  return "[llength $ports] without minimum [dict get $missing min] without maximum [dict get $missing max]"
}

# Nets left out of the extracted parasitics are timed with no wire. A driver
# without a load, such as a clock-tree dummy load, is not counted.
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set annotation [sta::redirect_string_end]
set unannotated 0
set block [ord::get_db_block]
foreach line [split $annotation "\n"] {
  if {$line eq "" || [regexp {^Found \d+ (partially )?unannotated drivers\.$} $line]} {
    continue
  }
  if {![regexp {^ (\S+)$} $line -> driver]} {
    error "parasitic annotation line not understood: $line"
  }
  set term [$block findITerm $driver]
  if {$term eq "NULL"} {
    set term [$block findBTerm $driver]
  }
  if {$term eq "NULL"} {
    error "unannotated driver $driver not found"
  }
  set net [$term getNet]
  if {$net ne "NULL" && [$net getITermCount] + [$net getBTermCount] >= 2} {
    incr unannotated
    puts "no parasitics on the net of $driver"
  }
}

# =============================================================================
# Coverage report
# =============================================================================

# The last line is written only when every check above has run.
set stream [open $reports/kq_checks.rpt w]
foreach clock [all_clocks] {
  set sources {}
  foreach source [get_property $clock sources] {
    lappend sources [get_full_name $source]
  }
  if {[llength $sources] == 0} {
    set sources virtual
  }
  puts $stream [format "clock %s period %.3f source %s propagated %d" [get_name $clock] \
    [get_property $clock period] [join $sources ,] [get_property $clock is_propagated]]
}
puts $stream "registers [llength [all_registers -cells]]"
puts $stream "inputs [port_bounds $bounds input [all_inputs -no_clocks]]"
puts $stream "outputs [port_bounds $bounds output [all_outputs]]"
puts $stream "timing exceptions $exceptions"
puts $stream "unannotated nets $unannotated"
puts $stream "checks complete"
close $stream

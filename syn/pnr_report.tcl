# ============================================================================
# pnr_report.tcl : routing, DRC and corner slacks of the final layout
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "pnr_report.tcl: $spef is missing, so the routed wires cannot be timed"
}
read_spef $spef

set block [ord::get_db_block]
set out   [open $::env(REPORTS_DIR)/pnr_summary.rpt w]
puts $out [format "%-22s %s" corners $::env(CORNERS)]

# ============================================================================
# Cells
# ============================================================================

# Cells with no signal pin (fill, decap and tap cells) are left out.
set cells  0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
    continue
  }
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {SIGNAL CLOCK}} {
      incr cells
      break
    }
  }
}
puts $out [format "%-22s %d" cells $cells]
puts $out [format "%-22s %d" macros $macros]

# buffers that hold repair inserted, by the name the repair gives them
set hold_buffers 0
foreach inst [$block getInsts] {
  if {[regexp {^hold\d+$} [$inst getName]]} {
    incr hold_buffers
  }
}
puts $out [format "%-22s %d" hold_buffers $hold_buffers]

set die [$block getDieArea]
puts $out [format "%-22s %.1f x %.1f" die_um \
  [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]]

# ============================================================================
# Routing
# ============================================================================

# A signal or clock net with two or more pins and no wire is left unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "unrouted net [$net getName]"
    }
  }
}
puts $out [format "%-22s %d" unrouted_nets $unrouted]

set wiring_faults [check_wiring]
puts $out [format "%-22s %d" wiring_faults $wiring_faults]

# the router's own rule check of the final wires; a line of the report that
# is not part of a violation entry stops the report
set drc_file $::env(REPORTS_DIR)/final_drc.rpt
file delete -force $drc_file
drt::check_drc -output_file $drc_file
if {![file exists $drc_file]} {
  error "pnr_report.tcl: the rule check wrote no report"
}
set drc 0
set channel [open $drc_file r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^violation type:} $line]} {
    incr drc
  } elseif {![regexp {^(\s*|\s+(srcs|bbox|congestion)\M.*)$} $line]} {
    close $channel
    error "pnr_report.tcl: unparsed line of $drc_file: $line"
  }
}
close $channel
puts $out [format "%-22s %d" drc_violations $drc]

# ============================================================================
# Timing
# ============================================================================

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold  [worst_slack -min -corner $corner]
  set tns   [total_negative_slack -max -corner $corner]
  foreach slack [list $setup $hold $tns] {
    if {![string is double -strict $slack] || abs($slack) > 1e6} {
      error "pnr_report.tcl: no timed path at corner $corner ($slack)"
    }
  }
  puts $out [format "%-22s %.1f" "setup_wns_$corner" $setup]
  puts $out [format "%-22s %.1f" "setup_tns_$corner" $tns]
  puts $out [format "%-22s %.1f" "hold_wns_$corner" $hold]
  report_checks -path_delay max -corner $corner -group_path_count 10 \
    > $::env(REPORTS_DIR)/final_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 10 \
    > $::env(REPORTS_DIR)/final_hold_$corner.rpt
  report_checks -path_delay max -corner $corner -format end -slack_max 0 \
    -group_path_count 100000 > $::env(REPORTS_DIR)/final_setup_ends_$corner.rpt
}

close $out

# Sign-off figures of one finished flow run, per corner: setup and hold WNS/TNS, then DRC count, unrouted nets,
# cell count and area. Run by `make pnr_report BLOCK=<block>` inside the flow's environment; it stops with an
# error on a missing result or report, or on a figure it cannot read, so a missing figure never reads as zero.
source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(KM_REPORT_STAGE)] ? $::env(KM_REPORT_STAGE) : "6_final"}]
foreach needed [list $::env(RESULTS_DIR)/$stage.odb $::env(RESULTS_DIR)/$stage.sdc] {
  if {![file exists $needed]} { error "flow_report: missing $needed (run make pnr first)" }
}
load_design $stage.odb $stage.sdc
set spef $::env(RESULTS_DIR)/$stage.spef
if {[file exists $spef]} {
  read_spef $spef
  set parasitics "extracted ($stage.spef)"
} else {
  estimate_parasitics -placement
  set parasitics "placement estimate (no $stage.spef)"
}
set_propagated_clock [all_clocks]

# Endpoint slacks from report_checks in its "end" format: one line an endpoint, ending in "slack (MET)" or
# "slack (VIOLATED)".
proc endpoint_slacks {delay scene only_negative} {
  set rpt [file join $::env(REPORTS_DIR) flow_report_paths.tmp]
  set filter [expr {$only_negative ? [list -slack_max 0] : [list]}]
  report_checks -path_delay $delay -scenes $scene -format end -group_path_count 1000000 {*}$filter > $rpt
  set slacks {}
  set fh [open $rpt]
  while {[gets $fh line] >= 0} {
    if {[regexp {\s(-?[0-9.]+)\s+\((MET|VIOLATED)\)\s*$} $line -> slack]} { lappend slacks $slack }
  }
  close $fh
  if {![info exists ::env(KM_REPORT_KEEP)]} { file delete $rpt }
  return $slacks
}

puts "flow_report: $::env(DESIGN_NAME), stage $stage, parasitics $parasitics"
puts [format "%-6s %12s %12s %12s %12s %10s %10s" corner setup_wns setup_tns hold_wns hold_tns setup_viol hold_viol]
foreach corner $::env(CORNERS) {
  set row [list $corner]
  set counts {}
  foreach delay {max min} {
    set all [endpoint_slacks $delay $corner 0]
    if {[llength $all] == 0} { error "flow_report: no $delay path reported at corner $corner" }
    set worst [tcl::mathfunc::min {*}$all]
    set negative [endpoint_slacks $delay $corner 1]
    set tns 0.0
    set violators 0
    foreach slack $negative {
      if {$slack < 0} {
        set tns [expr {$tns + $slack}]
        incr violators
      }
    }
    lappend row [format %.1f $worst] [format %.1f $tns]
    lappend counts $violators
  }
  puts [format "%-6s %12s %12s %12s %12s %10s %10s" {*}$row {*}$counts]
}

# Router DRC and unrouted nets exist only from detailed routing on (stages 5_* and 6_*); for an earlier stage
# (KM_REPORT_STAGE 2_floorplan, 3_place, 4_cts) both lines say so instead of a number.
set block [ord::get_db_block]
set routed [regexp {^[56]_} $stage]
if {$routed} {
  # The detailed router's final violation report (empty when clean).
  set drc_rpt [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
  if {![file exists $drc_rpt]} { error "flow_report: missing $drc_rpt" }
  set fh [open $drc_rpt]
  set drc_count [regexp -all -line {^\s*violation type:} [read $fh]]
  close $fh
  # A signal net with two or more pins and no wire is unrouted.
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] ne "SIGNAL"} { continue }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins >= 2 && [$net getWire] eq "NULL"} { incr unrouted }
  }
} else {
  set drc_count "not reported (stage $stage precedes detailed routing)"
  set unrouted "not reported (stage $stage precedes detailed routing)"
}

# Cells: every instance, and the logic cells without fill, tap and decap cells; area in square micrometres.
set dbu [$block getDefUnits]
set cells 0
set logic_cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {![regexp {^(FILLER|TAPCELL|DECAP)} [$master getName]]} { incr logic_cells }
}
puts "router DRC violations: $drc_count"
puts "unrouted nets: $unrouted"
puts "cells: $cells in all, $logic_cells without fill, tap and decap; cell area [format %.1f $area] um2"
puts "die area: [format %.1f [expr {double([[$block getDieArea] dx]) * [[$block getDieArea] dy] / ($dbu * $dbu)}]] um2"

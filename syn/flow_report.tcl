# Sign-off figures of one finished flow run, per corner: setup and hold WNS/TNS, the same split by path
# class, the asynchronous inputs' bound and delay spread per group, then DRC count, unrouted nets, cell count
# and area. Run by `make pnr_report BLOCK=<block>` inside the flow's environment; it stops with an error on a
# missing result or report, or on a figure it cannot read, so a missing figure never reads as zero.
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

# Asynchronous input groups from KM_ASYNC_GROUPS (the block's config.mk): "name:pattern,pattern ..." with no
# space inside a group, so the list passes through make's export unchanged. Every pattern must match a port.
if {![info exists ::env(KM_ASYNC_GROUPS)] || [llength $::env(KM_ASYNC_GROUPS)] == 0} {
  error "flow_report: KM_ASYNC_GROUPS is not set in the block's config.mk"
}
set async_groups {}
set async_of [dict create]
foreach entry $::env(KM_ASYNC_GROUPS) {
  if {![regexp {^([^:]+):(.+)$} $entry -> name patterns]} {
    error "flow_report: KM_ASYNC_GROUPS entry '$entry' is not name:pattern,pattern"
  }
  set ports {}
  foreach pattern [split $patterns ,] {
    set found [get_ports -quiet $pattern]
    if {[llength $found] == 0} { error "flow_report: asynchronous group $name: '$pattern' matches no port" }
    foreach port $found {
      set port_name [get_full_name $port]
      if {[dict exists $async_of $port_name]} { error "flow_report: port $port_name is in two groups" }
      if {[get_property $port direction] ne "input"} { error "flow_report: $port_name is not an input" }
      dict set async_of $port_name $name
      lappend ports $port
    }
  }
  lappend async_groups $name $ports
}
# The synchronous inputs: every input but the clock and the asynchronous ones.
set clock_ports [lmap clock [all_clocks] { get_full_name [get_property $clock sources] }]
set sync_inputs [lmap port [all_inputs] {
  set port_name [get_full_name $port]
  if {$port_name in $clock_ports || [dict exists $async_of $port_name]} { continue }
  set port
}]
set flop_d [dict create]
foreach pin [all_registers -edge_triggered -data_pins] { dict set flop_d [get_full_name $pin] 1 }

# Class of one path end by its start and end points; a synchronous input may reach an output through logic
# alone (the monitor's reset gates TVALID). Only the asynchronous inputs carry a max-delay bound and they have
# no hold check, so a path that fits no class (a synchronous port under a max-delay bound, an asynchronous
# input with a clocked check or to an output) means the groups and the .sdc disagree.
proc path_class {path_end} {
  set from [get_property $path_end startpoint]
  set to [get_property $path_end endpoint]
  set bound [$path_end is_path_delay]
  set async [dict exists $::async_of [get_full_name $from]]
  switch [get_property $from is_port][get_property $to is_port]$async$bound {
    1011 { return async }
    1000 { return input }
    0100 { if {[$path_end is_output_delay]} { return output } }
    1100 { if {[$path_end is_output_delay]} { return through } }
    0000 { return internal }
  }
  error "flow_report: path [get_full_name $from] -> [get_full_name $to] fits no class\
    (max-delay bound $bound, start port in KM_ASYNC_GROUPS $async)"
}

# Endpoint slacks from report_checks in its "end" format: one line an endpoint, ending in "slack (MET)" or
# "slack (VIOLATED)".
proc endpoint_slacks {delay scene only_negative} {
  # A temporary file outside the run's folders, so that the report leaves the run's results as it found them.
  close [file tempfile rpt flow_report_paths.tmp]
  set filter [expr {$only_negative ? [list -slack_max 0] : [list]}]
  report_checks -path_delay $delay -scenes $scene -format end -group_path_count 1000000 {*}$filter > $rpt
  set slacks {}
  set fh [open $rpt]
  while {[gets $fh line] >= 0} {
    if {[regexp {\s(-?[0-9.]+)\s+\((MET|VIOLATED)\)\s*$} $line -> slack]} { lappend slacks $slack }
  }
  close $fh
  if {[info exists ::env(KM_REPORT_KEEP)]} { puts "flow_report: kept $rpt" } else { file delete $rpt }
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
    set table($corner,$delay) [list [llength $all] $violators]
  }
  puts [format "%-6s %12s %12s %12s %12s %10s %10s" {*}$row {*}$counts]
}

# Worst slack and violators per class over the table's paths (each endpoint's worst path per path group, as
# report_checks lists them), each path in one class: a port path at an endpoint with a worse internal path is
# not listed. A violator as the table counts one (slack below zero at 0.01 ps); the classes must hold every
# path and violator of the table.
set classes {input "input port -> reg/macro" output "reg/macro -> output port"
  through "input port -> output port" internal "reg/macro -> reg/macro" async "async input (max-delay bound)"}
set class_fmt "  %-32s %8s %10s %6s %8s %10s %6s"
foreach corner $::env(CORNERS) {
  puts "corner $corner, the table's paths by class (worst per endpoint; slack in ps; setup, then hold)"
  puts [format $class_fmt class paths wns viol paths wns viol]
  set by_class [dict create]
  foreach delay {max min} {
    foreach {class label} $classes { dict set by_class $class $delay [list 0 {} 0] }
    set ends [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1000000]
    set total_violators 0
    foreach path_end $ends {
      set class [path_class $path_end]
      set slack [get_property $path_end slack]
      lassign [dict get $by_class $class $delay] count worst violators
      if {$worst eq "" || $slack < $worst} { set worst $slack }
      if {round($slack * 100) < 0} { incr violators; incr total_violators }
      dict set by_class $class $delay [list [incr count] $worst $violators]
    }
    if {[list [llength $ends] $total_violators] ne $table($corner,$delay)} {
      error "flow_report: $corner $delay: classes hold [llength $ends] paths, $total_violators violating;\
        the table [join $table($corner,$delay) {, }]"
    }
  }
  foreach {class label} $classes {
    set row [list $label]
    foreach delay {max min} {
      lassign [dict get $by_class $class $delay] count worst violators
      lappend row $count [expr {$count ? [format %.1f $worst] : "none"}] $violators
    }
    puts [format $class_fmt {*}$row]
  }

  # The classes take each endpoint's worst path only, so a port path at an endpoint with a worse internal path
  # is not among them; the worst path of all from a synchronous input, and of all to an output, whatever else
  # reaches their endpoints.
  set row [list "worst of all port paths"]
  foreach delay {max min} {
    # read each answer before the next query: a query frees the path ends of the one before
    foreach side {-from -to} points [list $sync_inputs [all_outputs]] {
      set ends [find_timing_paths -path_delay $delay -scenes $corner $side $points]
      if {[llength $ends] == 0} { error "flow_report: $corner $delay: no path $side the ports" }
      lappend row [format %.1f [tcl::mathfunc::min {*}[lmap path_end $ends { get_property $path_end slack }]]]
    }
  }
  puts [format "  %-32s  setup: from inputs %s, to outputs %s; hold: from inputs %s, to outputs %s" {*}$row]

  # Each asynchronous input's rising and falling edge to every first flop it reaches (each must be an edge-
  # triggered flop's data pin under the bound, and the port must have no hold check): the bound's worst slack,
  # and the least and greatest data arrival at D over the group (from the port's input edge, driving cell
  # included). Hold analysis reports nothing from these ports (hold is a false path on them, and
  # -unconstrained does not list them either), so both delays are late (max) arrivals.
  puts "corner $corner, asynchronous inputs (ps; arrival at the first flop's D)"
  set async_fmt "  %-12s %6s %10s %10s %10s %8s"
  puts [format $async_fmt group ports bound_wns delay_min delay_max spread]
  foreach {name ports} $async_groups {
    set slacks {}
    set arrivals {}
    foreach port $ports {
      set port_name [get_full_name $port]
      if {[llength [find_timing_paths -path_delay min -scenes $corner -from $port]] > 0} {
        error "flow_report: $port_name has a hold check: the .sdc does not treat it as asynchronous"
      }
      foreach edge {-rise_from -fall_from} {
        set ends [find_timing_paths -path_delay max -scenes $corner $edge $port -group_path_count 1000000]
        if {[llength $ends] == 0} { error "flow_report: no path from $port_name ($edge)" }
        foreach path_end $ends {
          set to [get_full_name [get_property $path_end endpoint]]
          if {![dict exists $flop_d $to]} { error "flow_report: $port_name reaches $to (no flop)" }
          if {![$path_end is_path_delay]} { error "flow_report: $port_name to $to has no max-delay bound" }
          lappend slacks [get_property $path_end slack]
          lappend arrivals [get_property [lindex [get_property $path_end points] end] arrival]
        }
      }
    }
    set least [tcl::mathfunc::min {*}$arrivals]
    set most [tcl::mathfunc::max {*}$arrivals]
    puts [format $async_fmt $name [llength $ports] [format %.1f [tcl::mathfunc::min {*}$slacks]] \
      [format %.1f $least] [format %.1f $most] [format %.1f [expr {$most - $least}]]]
  }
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

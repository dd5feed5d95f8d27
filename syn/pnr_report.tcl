# Per-corner sign-off figures of one laid-out unit. Run by syn/pnr.sh inside
# openroad; any missing input is an error. BJ_STAGE picks the database: final
# (routed, with the extracted SPEF, the router's DRC report and a count of
# unrouted nets), or cts or place for a run that has not finished routing,
# with wires estimated from the placement and neither count.

foreach var {BJ_UNIT BJ_RESULTS BJ_REPORTS BJ_PLATFORM WC_LIBS BC_LIBS} {
  if {![info exists ::env($var)] || $::env($var) eq ""} {
    error "pnr report: $var is not set"
  }
}
set unit $::env(BJ_UNIT)
set results $::env(BJ_RESULTS)
set stage final
if {[info exists ::env(BJ_STAGE)] && $::env(BJ_STAGE) ne ""} { set stage $::env(BJ_STAGE) }
switch $stage {
  final { set files {6_final.odb 6_final.sdc 6_final.spef} }
  cts { set files {4_cts.odb 4_cts.sdc} }
  place { set files {3_place.odb 3_place.sdc} }
  default { error "pnr report: unknown stage $stage" }
}
foreach file $files {
  if {![file exists $results/$file]} { error "pnr report: $results/$file is missing" }
}
lassign $files odb_file sdc_file spef_file

# Router DRC: the report lists one violation per 'violation type' line
set drc -
if {$stage eq "final"} {
  set drc_file $::env(BJ_REPORTS)/5_route_drc.rpt
  if {![file exists $drc_file]} { error "pnr report: $drc_file is missing" }
  set drc 0
  set handle [open $drc_file]
  foreach line [split [read $handle] "\n"] {
    if {[string match -nocase "*violation type*" $line]} { incr drc }
  }
  close $handle
}

# Reset must be timed at this stage: an exception on rst_ni, or an input
# without both delays, fails the report
set handle [open $results/$sdc_file]
set sdc [read $handle]
close $handle
foreach line [split $sdc "\n"] {
  if {[regexp {^set_(false_path|multicycle_path|disable_timing)} $line] && [string match "*rst_ni*" $line]} {
    error "pnr report: $sdc_file has an exception on rst_ni: $line"
  }
}
foreach bound {max min} {
  if {![regexp "set_input_delay \[^\n\]*-$bound\[^\n\]*rst_ni" $sdc]} {
    error "pnr report: $sdc_file gives rst_ni no -$bound input delay"
  }
}

define_corners WC BC
foreach lib $::env(WC_LIBS) { read_liberty -corner WC $lib }
foreach lib $::env(BC_LIBS) { read_liberty -corner BC $lib }
read_db $results/$odb_file
read_sdc $results/$sdc_file
set ::sta_recovery_removal_checks_enabled 1
if {$stage eq "final"} {
  read_spef $results/$spef_file
} else {
  source $::env(BJ_PLATFORM)/setRC.tcl
  estimate_parasitics -placement
}
set_propagated_clock [all_clocks]

set block [ord::get_db_block]

# Unrouted nets: a signal net with two or more pins must carry a routed wire
set unrouted -
if {$stage eq "final"} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
    if {[$net getWire] eq "NULL"} { incr unrouted }
  }
}

set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
set cells 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "CORE_SPACER"} { continue }
  incr cells
  set cell_area [expr {$cell_area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}

# Worst recovery (max) or removal (min) slack of one corner. A unit without
# any such check prints none, which the caller takes as a failure.
proc async_slack {corner delay} {
  set path_ends [find_timing_paths -path_group asynchronous -path_delay $delay \
    -scenes [sta::find_scene $corner] -group_path_count 1 -sort_by_slack]
  if {[llength $path_ends] == 0} { return none }
  return [format %.1f [sta::time_sta_ui [[lindex $path_ends 0] slack]]]
}

puts "stage $stage"
puts "unit corner cells area_um2 util setup_wns setup_tns hold_wns hold_tns recovery_wns removal_wns drc unrouted skew"
foreach corner {WC BC} {
  sta::set_cmd_scene [sta::find_scene $corner]
  puts [format "%s %s %d %.1f %.3f %.1f %.1f %.1f %.1f %s %s %s %s %.1f" $unit $corner $cells $cell_area \
    [expr {$cell_area / $core_area}] \
    [sta::worst_slack -corner $corner -max] [sta::total_negative_slack -corner $corner -max] \
    [sta::worst_slack -corner $corner -min] [sta::total_negative_slack -corner $corner -min] \
    [async_slack $corner max] [async_slack $corner min] \
    $drc $unrouted [sta::worst_clock_skew -setup]]
}

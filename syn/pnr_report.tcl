# Per-corner sign-off figures of one routed unit, read from the flow's final
# database. Run by syn/pnr.sh inside openroad; any missing input is an error.

foreach var {BJ_UNIT BJ_RESULTS BJ_REPORTS WC_LIBS BC_LIBS} {
  if {![info exists ::env($var)] || $::env($var) eq ""} {
    error "pnr report: $var is not set"
  }
}
set unit $::env(BJ_UNIT)
set results $::env(BJ_RESULTS)
foreach file {6_final.odb 6_final.sdc 6_final.spef} {
  if {![file exists $results/$file]} { error "pnr report: $results/$file is missing" }
}
set drc_file $::env(BJ_REPORTS)/5_route_drc.rpt
if {![file exists $drc_file]} { error "pnr report: $drc_file is missing" }

# Router DRC: the report lists one violation per 'violation type' line
set drc 0
set handle [open $drc_file]
foreach line [split [read $handle] "\n"] {
  if {[string match -nocase "*violation type*" $line]} { incr drc }
}
close $handle

define_corners WC BC
foreach lib $::env(WC_LIBS) { read_liberty -corner WC $lib }
foreach lib $::env(BC_LIBS) { read_liberty -corner BC $lib }
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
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

puts "unit corner cells area_um2 util setup_wns setup_tns hold_wns hold_tns drc skew"
foreach corner {WC BC} {
  sta::set_cmd_scene [sta::find_scene $corner]
  puts [format "%s %s %d %.1f %.3f %.1f %.1f %.1f %.1f %d %.1f" $unit $corner $cells $cell_area \
    [expr {$cell_area / $core_area}] \
    [sta::worst_slack -corner $corner -max] [sta::total_negative_slack -corner $corner -max] \
    [sta::worst_slack -corner $corner -min] [sta::total_negative_slack -corner $corner -min] \
    $drc [sta::worst_clock_skew -setup]]
}

#!/usr/bin/env bash
# Synthesis and timing of one unit on ASAP7, after synthesis or after
# placement. Usage: [REDUCED=1] [STAGE=place] syn/timing.sh [UNIT]
# STEP=link with NETLISTS times netlists that are already synthesized.
set -euo pipefail

unit=${1:-bj_tsn_switch}
reduced=${REDUCED:-0}
stage=${STAGE:-synth}
paths=${PATHS:-10}
root=$(cd "$(dirname "$0")/.." && pwd)
work=${SYN_WORK:-$root/build/syn}
export TMPDIR=/tmp

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  UNIT="$unit" REDUCED="$reduced" STEP="${STEP:-unit}" NETLISTS="${NETLISTS:-}"
  WORK_HOME="$work" NUM_CORES="${NUM_CORES:-4}")

cd "$root"
"${flow[@]}" "$stage"

flow_var() { "${flow[@]}" --no-print-directory "print-$1" | sed -n "s/^$1: //p"; }
results=$(flow_var RESULTS_DIR)
reports=$(flow_var REPORTS_DIR)
libs=$(flow_var WC_LIB_FILES)
dont_use=$(flow_var DONT_USE_CELLS)
platform=$(flow_var PLATFORM_DIR)

# After synthesis, net delays are zero and nothing is buffered, so a net
# with a few hundred sinks shows nanoseconds on one gate. We report the raw
# netlist and then the netlist after repair_design has buffered it, still
# without wires. Recovery and removal wait for placement, where the reset
# tree is buffered and wires are estimated from the placed pins.
if [ "$stage" = place ]; then
  db=$results/3_place.odb
  steps="source $platform/setRC.tcl
estimate_parasitics -placement
summary place"
else
  db=$results/1_synth.odb
  steps="set sta_recovery_removal_checks_enabled 0
summary synth
set_dont_use {$dont_use}
repair_design -pre_placement
summary buffered"
fi

cat > "$reports/timing_$stage.tcl" <<TCL
proc summary {label} {
  puts "\$label cells [llength [get_cells -hierarchical *]]"
  puts "\$label wns [format %.0f [sta::time_sta_ui [sta::worst_slack_cmd max]]]"
  puts "\$label tns [format %.0f [sta::time_sta_ui [sta::total_negative_slack_cmd max]]]"
  puts "\$label hold_wns [format %.0f [sta::time_sta_ui [sta::worst_slack_cmd min]]]"

  # Worst path for each pair of start and end registers (bit indices
  # dropped): slack, cells on the path, start, end
  set seen {}
  foreach path_end [find_timing_paths -path_delay max -group_path_count 2000 -endpoint_path_count 1 -sort_by_slack] {
    set start [get_full_name [get_property \$path_end startpoint]]
    set end [get_full_name [get_property \$path_end endpoint]]
    set key [regsub -all {\[[0-9]+\]|\\\$_[A-Z0-9_]+/[A-Z]+$} "\$start \$end" {}]
    if {[dict exists \$seen \$key]} { continue }
    dict set seen \$key 1
    set depth 0
    foreach point [get_property \$path_end points] {
      set pin [get_property \$point pin]
      if {![get_property \$pin is_port] && [get_property \$pin direction] eq "output"} { incr depth }
    }
    if {![get_property [get_property \$path_end startpoint] is_port]} { incr depth -1 }
    puts [format "\$label path %6.0f %3d %s -> %s" [get_property \$path_end slack] \$depth \$start \$end]
    if {[dict size \$seen] >= $paths} { break }
  }
  report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 0
}

foreach lib {$libs} { read_liberty \$lib }
read_db $db
read_sdc $root/syn/constraint.sdc
$steps
TCL

log=$reports/timing_$stage.txt
openroad -no_splash -no_init -exit "$reports/timing_$stage.tcl" > "$log" 2>&1 || { tail -20 "$log"; exit 1; }
echo "== $unit ($([ "$reduced" = 1 ] && echo reduced || echo full size)), times in ps"
grep -E '^(synth|buffered|place) (cells|wns|tns|hold_wns|path) ' "$log"
echo "report: $log"

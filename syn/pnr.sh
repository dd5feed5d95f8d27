#!/usr/bin/env bash
# Layout of one unit on ASAP7 with the OpenROAD flow, then its per-corner
# figures. Usage: [REDUCED=1] [PORT=n] [PNR_STAGE=place|cts] syn/pnr.sh UNIT
set -euo pipefail

unit=${1:?usage: syn/pnr.sh UNIT}
reduced=${REDUCED:-0}
stage=${PNR_STAGE:-final}
root=$(cd "$(dirname "$0")/.." && pwd)
work=${PNR_WORK:-$root/build/pnr}
export TMPDIR=/tmp

case $stage in
  final) target=finish ;;
  place | cts) target=$stage ;;
  *) echo "pnr: unknown stage $stage"; exit 1 ;;
esac

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  UNIT="$unit" PORT="${PORT:-0}" REDUCED="$reduced" STEP=pnr WORK_HOME="$work" NUM_CORES="${NUM_CORES:-$(nproc)}")

cd "$root"
"${flow[@]}" "$target"

flow_var() { "${flow[@]}" --no-print-directory "print-$1" | sed -n "s/^$1: //p"; }
log=$(flow_var REPORTS_DIR)/bj_corners_$stage.txt
BJ_UNIT=$unit BJ_STAGE=$stage BJ_RESULTS=$(flow_var RESULTS_DIR) BJ_REPORTS=$(flow_var REPORTS_DIR) \
  BJ_PLATFORM=$(flow_var PLATFORM_DIR) WC_LIBS=$(flow_var WC_LIB_FILES) BC_LIBS=$(flow_var BC_LIB_FILES) \
  openroad -no_splash -no_init -exit "$root/syn/pnr_report.tcl" > "$log" 2>&1 || { tail -5 "$log"; exit 1; }

# The table must have a header and one line per corner with every column
# numeric. Setup, hold, recovery and removal slack must not be negative, and
# the router must leave no DRC error and no unrouted net.
table=$(sed -n '/^unit corner /,$p' "$log")
echo "stage $stage"
echo "$table"
lines=$(echo "$table" | awk -v u="$unit" '$1 == u && NF == 14' | wc -l)
[ "$lines" = 2 ] || { echo "pnr: $unit report has $lines corner lines, expected 2 ($log)"; exit 1; }
echo "$table" | awk -v u="$unit" '$1 == u {
    for (i = 3; i <= 14; i++) if (i != 12 && i != 13 && $i !~ /^-?[0-9]+(\.[0-9]+)?$/) { print "pnr: column " i " of " $2 " is " $i; bad = 1 }
    if ($6 < 0 || $8 < 0 || $10 < 0 || $11 < 0) bad = 1
  } END { exit bad }' \
  || { echo "pnr: $unit misses setup, hold, recovery or removal"; exit 1; }
[ "$stage" = final ] || { echo "pnr: $unit stops at $stage, so it has no routed wires and no DRC count"; exit 1; }
echo "$table" | awk -v u="$unit" '$1 == u && $12 != "0" { bad = 1 } END { exit bad }' \
  || { echo "pnr: $unit has router DRC errors"; exit 1; }
echo "$table" | awk -v u="$unit" '$1 == u && $13 != "0" { bad = 1 } END { exit bad }' \
  || { echo "pnr: $unit has unrouted nets"; exit 1; }

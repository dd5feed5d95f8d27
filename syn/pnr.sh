#!/usr/bin/env bash
# Layout of one unit on ASAP7 with the OpenROAD flow, then its per-corner
# figures. Usage: [REDUCED=1] syn/pnr.sh UNIT
set -euo pipefail

unit=${1:?usage: syn/pnr.sh UNIT}
reduced=${REDUCED:-0}
root=$(cd "$(dirname "$0")/.." && pwd)
work=${PNR_WORK:-$root/build/pnr}
export TMPDIR=/tmp

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  UNIT="$unit" REDUCED="$reduced" STEP=pnr WORK_HOME="$work" NUM_CORES="${NUM_CORES:-$(nproc)}")

cd "$root"
"${flow[@]}" finish

flow_var() { "${flow[@]}" --no-print-directory "print-$1" | sed -n "s/^$1: //p"; }
log=$(flow_var REPORTS_DIR)/bj_corners.txt
BJ_UNIT=$unit BJ_RESULTS=$(flow_var RESULTS_DIR) BJ_REPORTS=$(flow_var REPORTS_DIR) \
  WC_LIBS=$(flow_var WC_LIB_FILES) BC_LIBS=$(flow_var BC_LIB_FILES) \
  openroad -no_splash -no_init -exit "$root/syn/pnr_report.tcl" > "$log" 2>&1 || { tail -5 "$log"; exit 1; }

# The table must have a header and one line per corner, each fully numeric
table=$(sed -n '/^unit corner /,$p' "$log")
echo "$table"
lines=$(echo "$table" | awk -v u="$unit" '$1 == u && NF == 11' | wc -l)
[ "$lines" = 2 ] || { echo "pnr: $unit report has $lines corner lines, expected 2 ($log)"; exit 1; }
echo "$table" | awk 'NR > 1 && ($6 < 0 || $8 < 0 || $10 > 0) { bad = 1 } END { exit bad }' \
  || { echo "pnr: $unit misses setup, hold or DRC"; exit 1; }

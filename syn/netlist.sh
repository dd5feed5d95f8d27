#!/usr/bin/env bash
# Gate netlist of one unit, or of the switch top with the units as black
# boxes. Usage: [REDUCED=1] syn/netlist.sh UNIT [PORT] | syn/netlist.sh top
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=${SYN_WORK:-$root/build/syn}
reduced=${REDUCED:-0}
export TMPDIR=/tmp

if [ "$1" = top ]; then
  unit=bj_tsn_switch port=0 step=top
else
  unit=$1 port=${2:-0} step=unit
fi

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  UNIT="$unit" PORT="$port" STEP="$step" REDUCED="$reduced" WORK_HOME="$work"
  NUM_CORES="${NUM_CORES:-1}")
results=$("${flow[@]}" --no-print-directory print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')

cd "$root"
start=$(date +%s)
"${flow[@]}" "$results/1_2_yosys.v"

# The management port's copies get their own module names so that they can
# sit next to the network port copies in one netlist
mkdir -p "$work/netlists"
case $step in
  top)
    name=bj_tsn_switch
    syn/netlist.py "$results/1_2_yosys.v" "$work/netlists/$name.v" \
      --retype 'g_rx[8].u_rx_adapter=bj_rx_adapter_p8' \
      --retype 'g_tx[8].u_tx_port=bj_tx_port_p8' ;;
  *)
    if [ "$port" = 0 ]; then
      name=$unit
      cp "$results/1_2_yosys.v" "$work/netlists/$name.v"
    else
      name=${unit}_p$port
      syn/netlist.py "$results/1_2_yosys.v" "$work/netlists/$name.v" --suffix "_p$port"
    fi ;;
esac

cells=$(sed -n "s/^ *\([0-9][0-9]*\) .*cells$/\1/p" "${results/results/reports}/synth_stat.txt" | tail -1)
echo "$name cells ${cells:-?} minutes $(( ($(date +%s) - start + 59) / 60 ))" | tee "$work/netlists/$name.txt"

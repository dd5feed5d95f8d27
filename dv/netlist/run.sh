#!/usr/bin/env bash
# Netlist test of one laid-out unit. Usage: dv/netlist/run.sh UNIT
set -euo pipefail

unit=${1:?usage: dv/netlist/run.sh UNIT}
reduced=${REDUCED:-0}
root=$(cd "$(dirname "$0")/../.." && pwd)
work=${NETLIST_WORK:-$root/build/netlist}/$unit
export TMPDIR=/tmp
cd "$root"

fail() { echo "netlist: $unit: $*"; exit 1; }

# The top-level testbench is built at full size only
[ "$reduced" = 0 ] || fail "there is no netlist test of a reduced build"

test=$(awk -v u="$unit" '$1 == u { print $2 }' dv/netlist/units.txt)
[ -n "$test" ] || fail "no netlist test (dv/netlist/units.txt)"
harness=dv/netlist/tb_net_${unit#bj_}.sv
[ -f "$harness" ] || fail "$harness is missing"
read -r seed cycles < <(awk -v t="$test" '$1 == t { print $2, $3 }' dv/tests/tests.txt)
[ -n "${cycles:-}" ] || fail "$test is not in dv/tests/tests.txt"
unit_rtl=$(grep -l "^module $unit\b" rtl/*/*.sv) || fail "no RTL file holds module $unit"

# Netlist and libraries of the layout run
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  UNIT="$unit" REDUCED="$reduced" STEP=pnr WORK_HOME="${PNR_WORK:-$root/build/pnr}")
flow_var() { "${flow[@]}" --no-print-directory "print-$1" | sed -n "s/^$1: //p"; }
netlist=$(flow_var RESULTS_DIR)/1_2_yosys.v
[ -f "$netlist" ] || fail "$netlist is missing (run make pnr UNIT=$unit first)"
platform=$(flow_var PLATFORM_DIR)
libs=$(flow_var WC_NLDM_LIB_FILES)
[ -n "$libs" ] || fail "the flow gives no standard cell libraries"
if grep -qE '^ *(fakeram|fakeregfile)' "$netlist"; then
  fail "the netlist holds memory macros, which have no model under dv/netlist"
fi
mkdir -p "$work"
rm -f "$work"/reset* "$work/$test.log"

# Keep a file's date when its text is unchanged, so that the top-level
# testbench is only rebuilt when the netlist or a source changed
install_new() { cmp -s "$1" "$2" && rm "$1" || mv "$1" "$2"; }

# Reset from X in Icarus with the RVT cell models. The harness takes the
# port widths from the netlist as W_<port>.
defines=$(awk -v u="$unit" '
  $1 == "module" && index($2, u "(") == 1 { inside = 1; next }
  inside && $1 == "endmodule" { exit }
  inside && ($1 == "input" || $1 == "output") {
    width = 1; name = $2
    if ($2 ~ /^\[/) { split(substr($2, 2), bounds, ":"); width = bounds[1] + 1; name = $3 }
    sub(/;$/, "", name)
    printf " -DW_%s=%d", name, width
  }' "$netlist")
[ -n "$defines" ] || fail "no ports of $unit found in $netlist"
stdcell=$platform/verilog/stdcell
iverilog -g2012 -o "$work/reset.vvp" -s "tb_net_${unit#bj_}" $defines "$harness" "$netlist" \
  "$stdcell"/*RVT*.v "$stdcell/empty.v" > "$work/reset_build.log" 2>&1 \
  || { tail -20 "$work/reset_build.log"; fail "Icarus build failed"; }
timeout 600 vvp -n "$work/reset.vvp" > "$work/reset.log" 2>&1 || true
grep -v '^VCD\|\$finish' "$work/reset.log" | tail -20
grep -qx "PASS reset_$unit" "$work/reset.log" || fail "reset check failed ($work/reset.log)"

# Gates as plain Verilog for Verilator: Yosys reads the cells' Liberty
# functions and flattens them into the unit
{
  for lib in $libs; do echo "read_liberty -ignore_miss_func $lib"; done
  echo "read_verilog $netlist"
  echo "hierarchy -check -top $unit"
  echo "flatten"
  echo "opt_clean"
  echo "write_verilog -noattr $work/gates.v.new"
} > "$work/gates.ys"
yosys -q -l "$work/gates.log" -s "$work/gates.ys" > /dev/null 2>&1 \
  || { tail -20 "$work/gates.log"; fail "Yosys could not flatten the netlist"; }
install_new "$work/gates.v.new" "$work/gates.v"
[ "$(grep -c '^module' "$work/gates.v")" = 1 ] || fail "the flattened netlist has more than one module"

# Top-level testbench with the gates in place of the unit's RTL
expand() {
  while read -r word rest; do
    case $word in
      -f) expand < "$rest" ;;
      "$unit_rtl") echo "$work/gates.v" ;;
      "") ;;
      *) echo "$word" ;;
    esac
  done
}
expand < dv/tb/tb_top.f > "$work/tb_top.f.new"
install_new "$work/tb_top.f.new" "$work/tb_top.f"
grep -qx "$work/gates.v" "$work/tb_top.f" || fail "$unit_rtl is not in the top-level file list"
eval "sim_flags=(${NETLIST_SIM_FLAGS:?set by make})"
binary=$work/top/Vtb_top
echo "${sim_flags[*]}" > "$work/sim_flags.new"
install_new "$work/sim_flags.new" "$work/sim_flags"
if [ ! -x "$binary" ] || [ -n "$(find rtl dv/tb dv/tests "$work/gates.v" "$work/tb_top.f" "$work/sim_flags" \
  -newer "$binary" \( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt' -o -name '*.v' -o -name sim_flags \) | head -1)" ]; then
  rm -f "$binary"
  verilator "${sim_flags[@]}" -Mdir "$work/top" -o Vtb_top -f "$work/tb_top.f" --top-module tb_top \
    > "$work/top_build.log" 2>&1 || { tail -30 "$work/top_build.log"; fail "Verilator build failed"; }
fi

log=$work/$test.log
timeout 1500 "$binary" +verilator+rand+reset+2 +verilator+seed+"$seed" +TEST="$test" \
  +SEED="$seed" +CYCLES="$cycles" > "$log" 2>&1 || true
tail -3 "$log"
grep -q "^PASS $test\b" "$log" || fail "$test failed on the netlist ($log)"
echo "netlist: $unit passes reset_$unit and $test (seed $seed) on its synthesized netlist"

#!/usr/bin/env bash
# Netlist test of one laid-out unit. Usage: [REDUCED=1] [PORT=n] dv/netlist/run.sh UNIT
set -euo pipefail

unit=${1:?usage: dv/netlist/run.sh UNIT}
reduced=${REDUCED:-0}
port=${PORT:-0}
root=$(cd "$(dirname "$0")/../.." && pwd)
export TMPDIR=/tmp
cd "$root"

fail() { echo "netlist: $unit: $*"; exit 1; }

# Test and control outputs of the unit
entry=$(awk -v u="$unit" '$1 == u { $1 = ""; print; exit }' dv/netlist/units.txt)
read -r test outputs <<< "$entry" || true
[ -n "${test:-}" ] || fail "no netlist test (dv/netlist/units.txt)"
[ -n "${outputs:-}" ] || fail "dv/netlist/units.txt lists no control output"
if [ "$reduced" = 0 ]; then
  tests=dv/tests/tests.txt
else
  tests=dv/tests/tests_reduced.txt
fi
read -r seed cycles < <(awk -v t="$test" '$1 == t { print $2, $3; exit }' "$tests") || true
[ -n "${cycles:-}" ] || fail "$test is not in $tests"

unit_rtl=$(grep -l "^module $unit\b" rtl/*/*.sv) || fail "no RTL file holds module $unit"
[ "$(echo "$unit_rtl" | wc -l)" = 1 ] || fail "more than one RTL file holds module $unit"
[ "$(grep -c '^ *module\b' "$unit_rtl")" = 1 ] || fail "$unit_rtl holds more than one module"
header=$(sed -n "/^module $unit\b/,/^);/p" "$unit_rtl")
if grep -q '\bparameter int PORT\b' <<< "$header"; then
  port_unit=1
  [[ "$port" =~ ^[0-9]+$ ]] || fail "PORT is $port"
else
  port_unit=0
fi

# Netlist and libraries of the layout run
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  UNIT="$unit" REDUCED="$reduced" PORT="$port" STEP=pnr WORK_HOME="${PNR_WORK:-$root/build/pnr}")
flow_var() { "${flow[@]}" --no-print-directory "print-$1" | sed -n "s/^$1: //p"; }
netlist=$(flow_var RESULTS_DIR)/1_2_yosys.v
[ -f "$netlist" ] || fail "$netlist is missing (run make pnr UNIT=$unit first)"
platform=$(flow_var PLATFORM_DIR)
libs=$(flow_var WC_NLDM_LIB_FILES)
macro_libs=$(flow_var ADDITIONAL_LIBS)
variant=$(flow_var FLOW_VARIANT)
[ -n "$libs" ] || fail "the flow gives no standard cell libraries"
[ -n "$variant" ] || fail "the flow gives no variant name"
macros=$(for lib in $macro_libs; do basename "$lib" .lib; done)
for macro in $macros; do
  grep -q "^module $macro\b" dv/netlist/bj_net_macros.sv || fail "$macro has no model in dv/netlist/bj_net_macros.sv"
done
work=${NETLIST_WORK:-$root/build/netlist}/$unit/$variant
mkdir -p "$work"
rm -f "$work"/reset* "$work/$test.log"
[ "$port_unit" = 0 ] || echo "netlist: $unit with PORT $port"

# Keep a file's date when its text is unchanged, so that the top-level
# testbench is only rebuilt when the netlist or a source changed
install_new() { cmp -s "$1" "$2" && rm "$1" || mv "$1" "$2"; }

# Ports of the unit in the netlist, one "direction width name" a line
ports=$(awk -v u="$unit" '
  $1 == "module" && index($2, u "(") == 1 { inside = 1; next }
  inside && $1 == "endmodule" { exit }
  inside && ($1 == "input" || $1 == "output") {
    width = 1; name = $2
    if ($2 ~ /^\[/) { split(substr($2, 2), bounds, ":"); width = bounds[1] + 1; name = $3 }
    sub(/;$/, "", name)
    print $1, width, name
  }' "$netlist")
[ -n "$ports" ] || fail "no ports of $unit found in $netlist"
grep -qx 'input 1 clk_i' <<< "$ports" || fail "$unit has no clk_i in $netlist"
grep -qx 'input 1 rst_ni' <<< "$ports" || fail "$unit has no rst_ni in $netlist"
for output in $outputs; do
  grep -q "^output [0-9]* $output\$" <<< "$ports" || fail "$output is not an output of $unit in $netlist"
done

# Reset harness written from the port list, for units without one of their own
write_harness() {
  local name=$1
  local controls
  controls=$(echo "$outputs" | sed 's/ \+/, /g')
  echo "// Reset of the $unit netlist from X, written by dv/netlist/run.sh"
  echo
  echo '`timescale 1ns / 1ps'
  echo
  echo "module $name;"
  echo
  echo "  localparam int ResetCycles = 4;"
  echo "  localparam int CheckCycles = 64;"
  echo
  echo "  logic clk_i = 1'b0;"
  echo "  logic rst_ni;"
  while read -r direction width port_name; do
    case $port_name in clk_i | rst_ni) continue ;; esac
    echo "  logic [$((width - 1)):0] $port_name;"
  done <<< "$ports"
  echo
  echo "  $unit u_dut ("
  while read -r direction width port_name; do echo "      .$port_name($port_name),"; done <<< "$ports" \
    | sed '$ s/,$//'
  echo "  );"
  echo
  echo "  logic clock_on = 1'b0;"
  echo "  always #1 if (clock_on) clk_i = !clk_i;"
  echo
  echo "  wire control_unknown = \$isunknown({$controls});"
  echo "  int errors = 0;"
  echo
  echo "  task automatic check_known(input string phase, input int cycle);"
  echo "    if (control_unknown) begin"
  for output in $outputs; do
    echo "      if (\$isunknown($output)) \$display(\"netlist: %s cycle %0d: $output %b\", phase, cycle, $output);"
  done
  echo "      errors++;"
  echo "    end"
  echo "  endtask"
  echo
  echo "  initial begin"
  echo "    rst_ni = 1'bx;"
  while read -r direction width port_name; do
    [ "$direction" = input ] || continue
    case $port_name in clk_i | rst_ni) continue ;; esac
    echo "    $port_name = '0;"
  done <<< "$ports"
  echo
  echo "    // The clock is held for the first two cycles, because flops that"
  echo "    // load known values from these inputs would otherwise be known before"
  echo "    // reset. A control output must then be unknown, or the check proves"
  echo "    // nothing."
  echo "    #4;"
  echo "    if (!control_unknown) begin"
  echo "      \$display(\"netlist: every control output is known before reset, expected X\");"
  echo "      errors++;"
  echo "    end"
  echo
  echo "    // Reset clears the flops before any clock edge"
  echo "    rst_ni = 1'b0;"
  echo "    #0.5;"
  echo "    check_known(\"at reset assertion\", 0);"
  echo "    clock_on = 1'b1;"
  echo "    for (int cycle = 0; cycle < ResetCycles; cycle++) begin"
  echo "      @(negedge clk_i);"
  echo "      check_known(\"in reset\", cycle);"
  echo "    end"
  echo "    rst_ni = 1'b1;"
  echo "    for (int cycle = 0; cycle < CheckCycles; cycle++) begin"
  echo "      @(negedge clk_i);"
  echo "      check_known(\"after reset\", cycle);"
  echo "    end"
  echo
  echo "    if (errors == 0) \$display(\"PASS reset_$unit\");"
  echo "    else \$display(\"FAIL reset_$unit (%0d errors)\", errors);"
  echo "    \$finish;"
  echo "  end"
  echo
  echo "endmodule"
}

# Reset from X in Icarus with the RVT cell models and our macro models. A
# harness of our own takes the port widths from the netlist as W_<port>.
harness_name=tb_net_${unit#bj_}
harness=dv/netlist/$harness_name.sv
defines=()
if [ -f "$harness" ]; then
  while read -r direction width port_name; do defines+=("-DW_$port_name=$width"); done <<< "$ports"
else
  harness=$work/$harness_name.sv
  write_harness "$harness_name" > "$harness"
fi
stdcell=$platform/verilog/stdcell
iverilog -g2012 -o "$work/reset.vvp" -s "$harness_name" "${defines[@]}" "$harness" "$netlist" \
  dv/netlist/bj_net_macros.sv "$stdcell"/*RVT*.v "$stdcell/empty.v" > "$work/reset_build.log" 2>&1 \
  || { tail -20 "$work/reset_build.log"; fail "Icarus build failed"; }
timeout 600 vvp -n "$work/reset.vvp" > "$work/reset.log" 2>&1 || true
grep -v '^VCD\|\$finish' "$work/reset.log" | tail -20
grep -qx "PASS reset_$unit" "$work/reset.log" || fail "reset check failed ($work/reset.log)"

# Gates as plain Verilog for Verilator: Yosys reads the cells' Liberty
# functions and flattens them into the unit, across the hierarchy kept in
# synthesis. The memory macros stay black boxes, to be replaced by our
# models.
gates_module=$unit
[ "$port_unit" = 0 ] || gates_module=${unit}_net
{
  for lib in $macro_libs; do echo "read_liberty -lib $lib"; done
  for lib in $libs; do echo "read_liberty -ignore_miss_func $lib"; done
  echo "read_verilog $netlist"
  echo "hierarchy -check -top $unit"
  echo "setattr -mod -unset keep_hierarchy"
  echo "flatten"
  echo "opt_clean"
  echo "select -assert-none t:* t:\$* %d$(for macro in $macros; do printf ' t:%s %%d' "$macro"; done)"
  [ "$gates_module" = "$unit" ] || echo "rename $unit $gates_module"
  echo "write_verilog -noattr $work/gates.v.new"
} > "$work/gates.ys"
yosys -q -l "$work/gates.log" -s "$work/gates.ys" > /dev/null 2>&1 \
  || { tail -20 "$work/gates.log"; fail "Yosys could not flatten the netlist into cells and memory macros"; }
install_new "$work/gates.v.new" "$work/gates.v"
[ "$(grep -c '^module' "$work/gates.v")" = 1 ] || fail "the flattened netlist has more than one module"
grep -q "^module $gates_module\b" "$work/gates.v" || fail "the flattened netlist does not hold $gates_module"

# Files that bind an assertion module into the unit
expand_list() {
  while read -r word rest; do
    case $word in
      -f) expand_list < "$rest" ;;
      "") ;;
      *) echo "$word" ;;
    esac
  done
}
sources=$(expand_list < dv/tb/tb_top.f)
binders=$(grep -v '^+' <<< "$sources" | xargs grep -l "^ *bind $unit\b" || true)

# A unit with PORT keeps its RTL, renamed, for every other port, and a
# wrapper of the RTL's header picks the gates at the laid-out port
if [ "$port_unit" = 1 ]; then
  sed "s/^module $unit\b/module ${unit}_rtl/" "$unit_rtl" > "$work/${unit}_rtl.sv.new"
  install_new "$work/${unit}_rtl.sv.new" "$work/${unit}_rtl.sv"
  for file in $binders; do
    sed "s/^\( *bind \)$unit\b/\1${unit}_rtl/" "$file" > "$work/$(basename "$file").new"
    install_new "$work/$(basename "$file").new" "$work/$(basename "$file")"
  done
  {
    echo "// Port $port of $unit as gates, every other port as RTL, written by dv/netlist/run.sh"
    echo
    echo "$header"
    echo
    echo "  if (PORT == $port) begin : g_net"
    echo "    // The netlist's ports are plain vectors of the widths below"
    echo "    initial begin"
    while read -r direction width port_name; do
      echo "      if (\$bits($port_name) != $width) \$fatal(1, \"%m: $port_name is %0d bits wide, the netlist's $width\", \$bits($port_name));"
    done <<< "$ports"
    echo "    end"
    echo
    echo "    ${unit}_net u_net (.*);"
    echo "  end else begin : g_rtl"
    echo "    ${unit}_rtl #("
    echo "        .PORT(PORT)"
    echo "    ) u_rtl (.*);"
    echo "  end"
    echo
    echo "endmodule"
  } > "$work/$unit.sv.new"
  install_new "$work/$unit.sv.new" "$work/$unit.sv"
elif [ -n "$binders" ]; then
  echo "netlist: left out of the top-level build, as it binds into the gates of $unit:" $binders
fi

# Top-level testbench with the gates in place of the unit's RTL
{
  echo dv/netlist/bj_net_macros.sv
  while read -r file; do
    if [ "$file" = "$unit_rtl" ]; then
      echo "$work/gates.v"
      [ "$port_unit" = 0 ] || printf '%s\n' "$work/${unit}_rtl.sv" "$work/$unit.sv"
    elif grep -qx -- "$file" <<< "$binders"; then
      [ "$port_unit" = 0 ] || echo "$work/$(basename "$file")"
    else
      echo "$file"
    fi
  done <<< "$sources"
} > "$work/tb_top.f.new"
install_new "$work/tb_top.f.new" "$work/tb_top.f"
grep -qx "$work/gates.v" "$work/tb_top.f" || fail "$unit_rtl is not in the top-level file list"
eval "sim_flags=(${NETLIST_SIM_FLAGS:?set by make})"
[ "$reduced" = 0 ] || sim_flags+=(-DBJ_REDUCED)
binary=$work/top/Vtb_top
echo "${sim_flags[*]}" > "$work/sim_flags.new"
install_new "$work/sim_flags.new" "$work/sim_flags"
inputs=$(grep -v '^+' "$work/tb_top.f")
if [ ! -x "$binary" ] || [ -n "$(find rtl dv/tb dv/tests dv/netlist $inputs "$work/tb_top.f" "$work/sim_flags" \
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

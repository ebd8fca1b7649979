#!/usr/bin/env bash
# Gate-level tests of the synthesized top level
set -u
cd "$(dirname "$0")/.."
root=$(pwd)

out=$(realpath -m "${1:?usage: syn/netlist.sh OUT}")
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow directory}"
export TMPDIR=/tmp
cores=${NUM_CORES:-$(nproc)}
jobs=${BUILD_JOBS:-2}
params="PORTS_PER_LEAF 2 NUM_PLANES 2"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$out"

fail() {
  echo "netlist: FAILED, $1"
  exit 1
}

# Synthesize the top level at two ports per leaf and two planes
# The hierarchy is kept, as make synth keeps the leaf's, so that technology
# mapping takes one module at a time.
netlist=$out/synth/results/asap7/bpsw_top/base/1_2_yosys.v
echo "netlist: synthesis of bpsw_top ($params) started $(date +%T)"
rm -rf "$out/synth"
mkdir -p "$out/synth"
timeout "${RUN_LIMIT:-7200}" make -C "$FLOW_HOME" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/synth.mk" WORK_HOME="$out/synth" \
  BPSW_UNIT=bpsw_top BPSW_PARAMS="$params" SYNTH_HIERARCHICAL=1 \
  NUM_CORES="$cores" synth >"$out/synth.log" 2>&1 ||
  fail "synthesis stopped, see $out/synth.log"
[ -f "$netlist" ] || fail "synthesis left no netlist at $netlist"
echo "netlist: synthesis done $(date +%T)"

# Rename the netlist's top so that the testbench's shell takes its place
sed -E 's/^module bpsw_top\(/module bpsw_top_gates(/' "$netlist" >"$out/bpsw_top_gates.v"
grep -q "^module bpsw_top_gates(" "$out/bpsw_top_gates.v" || fail "no bpsw_top module in $netlist"
cell_models=("$cells"/*RVT*.v "$cells/empty.v")
[ -f "${cell_models[0]}" ] || fail "no cell models in $cells"
macro_models=(dv/gate/fakeram7_64x256.v dv/gate/fakeregfile_64x64.v dv/gate/fakeregfile_32x46.v)

# Build the top-level testbench around the netlist
echo "netlist: testbench build started $(date +%T)"
rm -rf "$out/top_gates"
verilator --cc --exe --main --assert --timing -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --timescale 1ns/1ps -Irtl -Idv/top \
  --top-module tb_bpsw_top -GPORTS_PER_LEAF=2 -GNUM_PLANES=2 \
  -o sim -j "$jobs" --Mdir "$out/top_gates" \
  rtl/bpsw_pkg.sv dv/gate/bpsw_top_gates_shell.sv "$out/bpsw_top_gates.v" \
  "${macro_models[@]}" "${cell_models[@]}" \
  dv/top/bpsw_dll_if.sv dv/top/bpsw_tb_pkg.sv dv/top/bpsw_tb_cover.sv dv/top/tb_bpsw_top.sv \
  >"$out/top_gates.log" 2>&1 || fail "Verilator stopped, see $out/top_gates.log"
make -C "$out/top_gates" -f Vtb_bpsw_top.mk -j "$jobs" OPT_FAST=-O1 >>"$out/top_gates.log" 2>&1 ||
  fail "testbench build stopped, see $out/top_gates.log"

# Run top_smoke on the netlist from random flop and RAM state
echo "netlist: top_smoke started $(date +%T)"
"$out/top_gates/sim" +test=top_smoke +seed=1 +cycles=100000 +verilator+rand+reset+2 \
  +verilator+quiet >"$out/top_smoke.log" 2>&1
status=$?
summary=$(grep -v '^\s*$' "$out/top_smoke.log" | tail -1)
echo "netlist: top_smoke exit status $status, $summary"
smoke_pass=0
if [ "$status" -eq 0 ] && [[ "$summary" =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed ]] &&
  [ "${BASH_REMATCH[1]}" -gt 0 ] && [ "${BASH_REMATCH[2]}" -eq 0 ]; then
  smoke_pass=1
fi

# Check in Icarus that the netlist leaves reset from unknown state with known control outputs
echo "netlist: reset from unknown state started $(date +%T)"
xreset_pass=0
if iverilog -g2012 -o "$out/xreset.vvp" -s tb_bpsw_xreset dv/gate/tb_bpsw_xreset.sv \
  "$out/bpsw_top_gates.v" "${macro_models[@]}" "${cell_models[@]}" >"$out/xreset.log" 2>&1; then
  vvp -n "$out/xreset.vvp" >>"$out/xreset.log" 2>&1
  grep "^xreset: " "$out/xreset.log" | tail -1
  grep -q "^xreset: pass" "$out/xreset.log" && xreset_pass=1
else
  echo "netlist: Icarus build stopped, see $out/xreset.log"
fi

echo "netlist: top_smoke $([ $smoke_pass -eq 1 ] && echo pass || echo FAIL)," \
  "reset from unknown state $([ $xreset_pass -eq 1 ] && echo pass || echo FAIL)"
[ $smoke_pass -eq 1 ] && [ $xreset_pass -eq 1 ]

#!/usr/bin/env bash
# Synthesizes the pnr build flat in the work folder of make pnr and runs tb_gate on its netlist in Icarus.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}
work=$build/pnr-ddb_hub-pnr
sim=$build/gatesim
mkdir -p "$work" "$sim"

make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DDB_SIZE=pnr WORK_HOME="$work" \
  NUM_CORES="${NUM_CORES:-$(nproc)}" synth
netlist=$work/results/asap7/ddb_hub/base/1_2_yosys.v
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

# the cell models' timing checks are not run, so their edge-sensitive ifnone paths are reported and ignored
iverilog -g2012 -s tb_gate -o "$sim/tb_gate" "$root/dv/gate/tb_gate.sv" "$netlist" "$cells"/*RVT*.v "$cells/empty.v" \
  "$root"/dv/models/*.sv >"$sim/compile.log" 2>&1 || { cat "$sim/compile.log"; echo "gatesim: compile failed"; exit 1; }
(cd "$sim" && vvp -n tb_gate) | tee "$sim/run.log"
grep -q '^gate: passed$' "$sim/run.log"

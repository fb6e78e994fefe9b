#!/bin/sh
# usage: gate.sh <unit> <netlist> <build-dir>
set -e
unit=${1:?usage: gate.sh <unit> <netlist> <build-dir>}
netlist=${2:?usage: gate.sh <unit> <netlist> <build-dir>}
out=${3:?usage: gate.sh <unit> <netlist> <build-dir>}/gate-$unit
root=$(cd "$(dirname "$0")/.." && pwd)
bench=$root/dv/unit/$unit/gate
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
mkdir -p "$out"

# the models of the RAM macros serve every unit
iverilog -g2012 -o "$out/sim" -s tb_gate "$bench"/*.v "$root/dv/common/gate_reset_check.v" \
  "$root"/dv/common/macros/*.v \
  "$netlist" "$cells"/*RVT*.v "$cells/empty.v" \
  >"$out/build.log" 2>&1 || {
  tail -20 "$out/build.log"
  echo "FAIL gate $unit: build"
  exit 1
}

vvp -n "$out/sim" | tee "$out/sim.log"
grep -q "^PASS gate $unit" "$out/sim.log"

#!/bin/sh
# usage: run.sh <netlist> <build-dir>
set -e
here=$(cd "$(dirname "$0")" && pwd)
netlist=${1:?usage: run.sh <netlist> <build-dir>}
out=${2:?usage: run.sh <netlist> <build-dir>}/gate-dma
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
mkdir -p "$out"

iverilog -g2012 -o "$out/sim" -s tb_gate "$here/tb_gate.v" "$here/fakeregfile_64x64.v" "$netlist" \
  "$cells"/*RVT*.v "$cells/empty.v" >"$out/build.log" 2>&1 || {
  tail -20 "$out/build.log"
  echo "FAIL gate dma: build"
  exit 1
}

vvp -n "$out/sim" | tee "$out/sim.log"
grep -q "^PASS gate dma" "$out/sim.log"

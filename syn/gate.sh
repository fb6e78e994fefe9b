#!/bin/sh
# usage: gate.sh <unit> <netlist> <build-dir>
set -e
unit=${1:?usage: gate.sh <unit> <netlist> <build-dir>}
netlist=${2:?usage: gate.sh <unit> <netlist> <build-dir>}
build=${3:?usage: gate.sh <unit> <netlist> <build-dir>}
out=$build/gate-$unit
root=$(cd "$(dirname "$0")/.." && pwd)
bench=$root/dv/unit/$unit/gate
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
mkdir -p "$out"

# the models of the RAM macros serve every unit
models="$root/dv/common/macros/*.v $netlist $cells/*RVT*.v $cells/empty.v"

# idle inputs from X through reset
iverilog -g2012 -o "$out/sim" -s tb_gate "$bench/tb_gate.v" "$root/dv/common/gate_reset_check.v" \
  $models >"$out/build.log" 2>&1 || {
  tail -20 "$out/build.log"
  echo "FAIL gate $unit: build"
  exit 1
}
vvp -n "$out/sim" | tee "$out/sim.log"
grep -q "^PASS gate $unit" "$out/sim.log"

# the ports of one instance in a top-level test, replayed from X and compared every cycle
[ -f "$bench/tb_replay.v" ] || exit 0
record=$build/gate-record/$unit.rec
# a record older than any source is made again
sources="$root/rtl $root/dv/harness $root/dv/model $root/dv/tests $root/dv/coverage $root/dv/common/wdw_spill_watch.sv
  $root/dv/common/wdw_gate_record.sv $(ls "$root"/dv/unit/*/gate/record.sv)"
if [ ! -f "$record" ] || [ -n "$(find $sources -newer "$record" -type f | head -n 1)" ]; then
  bash "$root/dv/common/gate_record.sh" "$build" || exit 1
fi
iverilog -g2012 -o "$out/replay" -s tb_replay "$bench/tb_replay.v" "$root/dv/common/gate_replay.v" \
  $models >"$out/replay-build.log" 2>&1 || {
  tail -20 "$out/replay-build.log"
  echo "FAIL replay $unit: build"
  exit 1
}
vvp -n "$out/replay" "+record=$record" ${GATE_CYCLES:+"+cycles=$GATE_CYCLES"} | tee "$out/replay.log"
grep -q "^PASS replay $unit" "$out/replay.log"

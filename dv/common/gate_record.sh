#!/usr/bin/env bash
# usage: gate_record.sh <build-dir> [test] [seed]
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "${1:?usage: gate_record.sh <build-dir> [test] [seed]}/gate-record"
out=$(cd "$1/gate-record" && pwd)
test=${2:-${WDW_GATE_TEST:-modexp_basic}}
seed=${3:-1}
model=$out/model

# the top-level testbench with a recorder bound to one instance of each laid-out unit
cd "$root"
sources="rtl dv/harness dv/model dv/tests dv/coverage dv/common/wdw_spill_watch.sv dv/common/wdw_gate_record.sv $(ls dv/unit/*/gate/record.sv)"
if [ ! -x "$model/wdw_sim" ] || [ -n "$(find $sources -newer "$model/wdw_sim" -type f | head -n 1)" ]; then
  verilator --cc --exe --top-module wdw_top rtl/lint/waivers.vlt -f rtl/wdw.f \
    dv/coverage/wdw_cover_watch.sv dv/coverage/wdw_spill_check.sv dv/common/wdw_spill_watch.sv \
    dv/common/wdw_gate_record.sv dv/unit/*/gate/record.sv \
    --assert --x-assign unique --x-initial unique -O3 --savable \
    -GWDW_HAS_4096=1 -GWDW_HAS_X25519=1 \
    -CFLAGS "-std=c++17 -I$root/dv/harness -I$root/dv/model -DVL_USER_STOP -DVL_USER_FATAL \
      -DWDW_HAS_4096=1 -DWDW_HAS_X25519=1" \
    -LDFLAGS -lcrypto --Mdir "$model" -o wdw_sim \
    dv/harness/*.cpp dv/model/*.cpp dv/tests/*.cpp >"$out/build.log" 2>&1 &&
    make -s -j "${JOBS:-2}" -C "$model" -f Vwdw_top.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
      >>"$out/build.log" 2>&1 ||
    { tail -n 30 "$out/build.log"; echo "FAIL gate record: build"; exit 1; }
fi

# from reset, without a boot snapshot, so that every unit starts where the netlist does
rm -f "$out"/*.rec
"$model/wdw_sim" --test "$test" --seed "$seed" "+wdw_gate_record=$out" >"$out/$test.log" 2>&1 || true
grep -q "^PASS $test" "$out/$test.log" ||
  { tail -n 5 "$out/$test.log"; echo "FAIL gate record: $test seed $seed"; exit 1; }
echo "$test $seed" >"$out/test.txt"

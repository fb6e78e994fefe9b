#!/bin/sh
# usage: run.sh <build-dir>
set -e
here=$(cd "$(dirname "$0")" && pwd)
rtl=$here/../../../rtl
out=${1:?usage: run.sh <build-dir>}/spill
mkdir -p "$out"

verilator --cc --exe --build -j 2 --threads 1 -Wall -Wno-DECLFILENAME --assert \
  --x-assign unique --x-initial unique \
  --top-module wdw_spill -Mdir "$out" -o tb_spill \
  "$rtl/lint/waivers.vlt" "$rtl/wdw_primes_pkg.sv" "$rtl/wdw_pkg.sv" -F "$rtl/f/spill.f" \
  "$here/spill_monitor.sv" "$here/tb_spill.cpp" -CFLAGS "-I$here/../../common" -LDFLAGS -lcrypto \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" >"$out/build.log" 2>&1 || {
  tail -30 "$out/build.log"
  echo "FAIL unit/spill: build"
  exit 1
}

# the restore rate has its own verdict in dv/unit/spill_rate
"$out/tb_spill" +verilator+seed+7 +verilator+rand+reset+2 ${2:++case=$2}

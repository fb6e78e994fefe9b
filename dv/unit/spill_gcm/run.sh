#!/bin/sh
# usage: run.sh <build-dir>
set -e
here=$(cd "$(dirname "$0")" && pwd)
rtl=$here/../../../rtl
out=${1:?usage: run.sh <build-dir>}/spill_gcm
mkdir -p "$out"

# the engine alone, without the control modules that the unit's list also holds
engine=""
for name in pkg keyexp aes_rounds aes ghash gcm_mode gcm; do
  engine="$engine $rtl/wdw_spill_$name.sv"
done

verilator --cc --exe --build -j 2 --threads 1 -Wall --assert \
  --x-assign unique --x-initial unique \
  --top-module wdw_spill_gcm -Mdir "$out" -o tb_spill_gcm \
  "$rtl/lint/waivers.vlt" $engine \
  "$here/tb_spill_gcm.cpp" -CFLAGS "-I$here -I$here/../../common" -LDFLAGS -lcrypto \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" >"$out/build.log" 2>&1 || {
  tail -30 "$out/build.log"
  echo "FAIL unit/spill_gcm: build"
  exit 1
}

"$out/tb_spill_gcm" +verilator+seed+7 +verilator+rand+reset+2

#!/bin/sh
# usage: run.sh <build-dir> [quick]
set -e
here=$(cd "$(dirname "$0")" && pwd)
rtl=$here/../../../rtl
out=${1:?usage: run.sh <build-dir> [quick]}/rev
mkdir -p "$out"

waivers=""
[ -f "$rtl/lint/waivers.vlt" ] && waivers="$rtl/lint/waivers.vlt"

verilator --cc --exe --build -j 2 --threads 1 -Wall -Wno-SYMRSVDWORD --assert \
  --x-assign unique --x-initial unique \
  --top-module wdw_rev -Mdir "$out" -o tb_rev \
  $waivers \
  "$rtl/wdw_primes_pkg.sv" "$rtl/wdw_pkg.sv" "$rtl/mem/wdw_ram_1r1w.sv" -F "$rtl/f/rev.f" \
  "$here/tb_rev.cpp" -CFLAGS "-I$here/../../common" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -LDFLAGS "-lcrypto" >"$out/build.log" 2>&1 || {
  tail -30 "$out/build.log"
  echo "FAIL rev: build"
  exit 1
}

"$out/tb_rev" +verilator+seed+11 +verilator+rand+reset+2 ${2:-}

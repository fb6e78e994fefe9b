#!/bin/sh
# usage: run.sh <build-dir>
set -e
here=$(cd "$(dirname "$0")" && pwd)
rtl=$here/../../../rtl
out=${1:?usage: run.sh <build-dir>}/dma
mkdir -p "$out"

verilator --cc --exe --build -j 2 --threads 1 -Wall --assert \
  --x-assign unique --x-initial unique \
  --top-module wdw_dma -Mdir "$out" -o tb_dma \
  "$rtl/lint/waivers.vlt" \
  "$rtl/wdw_primes_pkg.sv" "$rtl/wdw_pkg.sv" "$rtl/mem/wdw_ram_1r1w.sv" -F "$rtl/f/dma.f" \
  "$here/tb_dma.cpp" -CFLAGS "-I$here -I$here/../../common" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" >"$out/build.log" 2>&1 || {
  tail -30 "$out/build.log"
  echo "FAIL dma: build"
  exit 1
}

"$out/tb_dma" +verilator+seed+7 +verilator+rand+reset+2

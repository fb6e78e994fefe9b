#!/bin/sh
# usage: run.sh <build-dir>
set -e
here=$(cd "$(dirname "$0")" && pwd)
rtl=$here/../../../rtl
out=${1:?usage: run.sh <build-dir>}/csr
mkdir -p "$out"

verilator --cc --exe --build -j 2 --threads 1 -Wall --assert \
  --x-assign unique --x-initial unique \
  --top-module wdw_csr -Mdir "$out" -o tb_csr \
  "$rtl/lint/waivers.vlt" "$here/tb_csr.vlt" \
  "$rtl/wdw_primes_pkg.sv" "$rtl/wdw_pkg.sv" "$rtl/mem/wdw_ram_1r1w.sv" -F "$rtl/f/csr.f" \
  "$here/tb_csr.cpp" -CFLAGS "-I$here -I$here/../../common" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" >"$out/build.log" 2>&1 || {
  tail -30 "$out/build.log"
  echo "FAIL csr: build"
  exit 1
}

"$out/tb_csr" +verilator+seed+5 +verilator+rand+reset+2

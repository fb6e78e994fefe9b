#!/bin/sh
set -e
build=${1:?usage: run.sh <build-dir>}
shift
here=$(cd "$(dirname "$0")" && pwd)
rtl=$here/../../../rtl
mkdir -p "$build"
build=$(cd "$build" && pwd)

verilator --cc --exe --build -j 2 --threads 1 -Wall --assert \
  --x-assign unique --x-initial unique \
  --top-module wdw_seq --Mdir "$build/obj" -o seq_tb \
  -CFLAGS "-std=c++17" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -LDFLAGS -lcrypto \
  "$rtl/lint/waivers.vlt" "$here/waivers.vlt" \
  "$rtl/wdw_primes_pkg.sv" "$rtl/wdw_pkg.sv" "$rtl/wdw_dp_pkg.sv" \
  "$rtl/mem/wdw_ram_sp.sv" "$rtl/mem/wdw_ram_1r1w.sv" \
  -F "$rtl/f/seq.f" "$here/wdw_mme.sv" "$here/seq_tb.cpp" >"$build/build.log" 2>&1 ||
  { cat "$build/build.log"; exit 1; }

"$build/obj/seq_tb" +verilator+seed+1 +verilator+rand+reset+2 "$@"

#!/bin/sh
# usage: run.sh <build-dir> [--long]
# WDW_CHAN_OPT sets the testbench's compiler optimization (default -O1)
set -e
here=$(cd "$(dirname "$0")" && pwd)
rtl=$(cd "$here/../../../rtl" && pwd)
out=${1:?usage: run.sh <build-dir> [--long]}/chan
mode=
[ "$2" = "--long" ] && mode=+long
opt=${WDW_CHAN_OPT:--O1}

build() {
  name=$1
  shift
  mkdir -p "$out/$name"
  verilator --cc --exe --build -j 2 --threads 1 -Wall -Wno-SYMRSVDWORD --assert \
    --x-assign unique --x-initial unique "$@" \
    --top-module tb_chan -Mdir "$out/$name" -o tb_chan \
    "$rtl/lint/waivers.vlt" "$here/tb_chan.vlt" \
    "$rtl/wdw_primes_pkg.sv" "$rtl/wdw_pkg.sv" "$rtl/wdw_dp_pkg.sv" \
    "$rtl/mem/wdw_ram_sp.sv" "$rtl/mem/wdw_ram_1r1w.sv" \
    -F "$rtl/f/lane.f" -F "$rtl/f/ring.f" "$here/tb_chan.sv" \
    "$here/tb_chan.cpp" -CFLAGS "-DRTL_DIR=\\\"$rtl\\\"" -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=-O0 OPT_GLOBAL=-O1" -LDFLAGS -lcrypto \
    >"$out/$name/build.log" 2>&1 || {
    tail -30 "$out/$name/build.log"
    echo "FAIL chan: build $name"
    exit 1
  }
}

# the two builds differ only in the elaboration check of the constant slice, so the quick
# mode runs the reduced build's classes on the full build
build full
"$out/full/tb_chan" +verilator+seed+7 +verilator+rand+reset+2 $mode
if [ -n "$mode" ]; then
  build no4096 -GWDW_HAS_4096=0
  "$out/no4096/tb_chan" +verilator+seed+9 +verilator+rand+reset+2 +no4096 $mode
else
  "$out/full/tb_chan" +verilator+seed+9 +verilator+rand+reset+2 +no4096
fi

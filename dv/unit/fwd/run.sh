#!/bin/sh
# usage: run.sh <build-dir>
set -e
here=$(cd "$(dirname "$0")" && pwd)
rtl=$here/../../../rtl
out=${1:?usage: run.sh <build-dir>}/fwd

build() {
  name=$1
  shift
  mkdir -p "$out/$name"
  verilator --cc --exe --build -j 2 --threads 1 -Wall --assert \
    --x-assign unique --x-initial unique "$@" \
    --top-module wdw_fwd -Mdir "$out/$name" -o tb_fwd \
    "$rtl/lint/waivers.vlt" \
    "$rtl/wdw_primes_pkg.sv" "$rtl/wdw_pkg.sv" -F "$rtl/f/fwd.f" \
    "$here/tb_fwd.cpp" -CFLAGS "-I$here -I$here/../../common" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -LDFLAGS -lcrypto >"$out/$name/build.log" 2>&1 || {
    tail -30 "$out/$name/build.log"
    echo "FAIL $name: build"
    exit 1
  }
}

build full
build no4096 -GWDW_HAS_4096=0

"$out/full/tb_fwd" +verilator+seed+11 +verilator+rand+reset+2
"$out/no4096/tb_fwd" +verilator+seed+11 +verilator+rand+reset+2 +no4096

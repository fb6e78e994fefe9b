#!/bin/sh
set -e
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=$(mkdir -p "${1:-build/unit/fetch}" && cd "${1:-build/unit/fetch}" && pwd)

# full build, then the build without C4096 and X25519
for config in "full 1 1" "reduced 0 0"; do
  set -- $config
  verilator --cc --exe --build -j 2 -Wall --assert --x-assign unique --x-initial unique \
    --top-module tb_fetch -Mdir "$build/$1" -o fetch_tb \
    -GWDW_HAS_4096=$2 -GWDW_HAS_X25519=$3 -CFLAGS "-DHAS_4096=$2 -DHAS_X25519=$3" -MAKEFLAGS "OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    "$root/rtl/lint/waivers.vlt" \
    "$root/rtl/wdw_primes_pkg.sv" "$root/rtl/wdw_pkg.sv" "$root/rtl/mem/wdw_ram_sp.sv" \
    -F "$root/rtl/f/fetch.f" "$here/tb_fetch.sv" "$here/fetch_tb.cpp" >"$build/$1.log" 2>&1 ||
    { tail -40 "$build/$1.log"; echo "FAIL fetch: $1 build"; exit 1; }

  # fixed seeds, with zero, one and random initial state in turn
  for seed in 1 2 3 4 5 6 7 8; do
    echo "fetch, $1 build, seed $seed"
    "$build/$1/fetch_tb" --seed $seed +verilator+seed+$seed +verilator+rand+reset+$((seed % 3))
  done
done

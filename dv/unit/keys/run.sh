#!/bin/sh
set -e
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=$(mkdir -p "${1:-build/unit/keys}" && cd "${1:-build/unit/keys}" && pwd)
[ $# -gt 0 ] && shift

# the shared package names struct fields "queue", which Verilator flags only when it emits C++
verilator --cc --exe --build -j 2 -Wall --assert --x-assign unique --x-initial unique -Wno-SYMRSVDWORD \
  --top-module wdw_keys -Mdir "$build/obj" -o keys_tb \
  "$root/rtl/lint/waivers.vlt" "$root/rtl/wdw_primes_pkg.sv" "$root/rtl/wdw_pkg.sv" \
  "$root/rtl/mem/wdw_ram_sp.sv" -F "$root/rtl/f/keys.f" "$here/tb_keys.cpp" \
  -CFLAGS "-I$here -I$here/../../common" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -LDFLAGS -lcrypto >"$build/build.log" 2>&1 ||
  { tail -40 "$build/build.log"; echo "FAIL keys: build"; exit 1; }

# One process per case, because the coverage build writes one data file per process and a
# later model of the same process would overwrite the counts of an earlier one.
cases=${1:-startup setup checks vectors errors}
status=0
for name in $cases; do
  "$build/obj/keys_tb" +verilator+seed+1 +verilator+rand+reset+2 "$name" ||
    { echo "FAIL keys: simulation of $name stopped"; status=1; }
done
exit $status

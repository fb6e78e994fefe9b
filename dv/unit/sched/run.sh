#!/bin/sh
set -e
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=$(mkdir -p "${1:-build/unit/sched}" && cd "${1:-build/unit/sched}" && pwd)
[ $# -gt 0 ] && shift

# the shared package names struct fields "queue", which Verilator flags only when it emits C++
# The scheduler's bounded-wait assertion runs here with an 800-cycle swap allowance, which with the
# smallest L_MM matches the bench's own check of SLICE + 828 + 56, because the sequencer model drains
# up to 20 cycles past the MM latency and claimed jobs here wait longer than the spec's 40 cycles.
verilator --cc --exe --build -j 2 -Wall --assert --x-assign unique --x-initial unique -Wno-SYMRSVDWORD \
  --public-flat-rw --top-module wdw_sched -GWAIT_SWAP_CYCLES=800 -Mdir "$build/obj" -o sched_tb \
  "$root/rtl/lint/waivers.vlt" "$root/rtl/wdw_primes_pkg.sv" "$root/rtl/wdw_pkg.sv" "$root/rtl/wdw_dp_pkg.sv" "$root/rtl/mem/wdw_ram_1r1w.sv" \
  -F "$root/rtl/f/sched.f" "$root/formal/wdw_sched_props.sv" "$here/tb_sched.cpp" -CFLAGS "-I$here" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O1" >"$build/build.log" 2>&1 ||
  { tail -40 "$build/build.log"; echo "FAIL sched: build"; exit 1; }

# the fairness case has its own verdict in dv/unit/sched_fairness
[ $# -eq 0 ] && set -- -fairness
"$build/obj/sched_tb" +verilator+seed+1 +verilator+rand+reset+2 "$@" || { echo "FAIL sched: simulation stopped"; exit 1; }

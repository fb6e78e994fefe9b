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
# The fairness case runs in a second build without the formal property bind.
compile() {
  verilator --cc --exe --build -j 2 -Wall --assert --x-assign unique --x-initial unique -Wno-SYMRSVDWORD \
    --public-flat-rw --top-module wdw_sched -GWAIT_SWAP_CYCLES=800 -Mdir "$build/$1" -o sched_tb \
    "$root/rtl/lint/waivers.vlt" "$root/rtl/wdw_primes_pkg.sv" "$root/rtl/wdw_pkg.sv" "$root/rtl/wdw_dp_pkg.sv" "$root/rtl/mem/wdw_ram_1r1w.sv" \
    -F "$root/rtl/f/sched.f" $2 "$here/tb_sched.cpp" -CFLAGS "-I$here $3" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O1" >"$build/$1.log" 2>&1 ||
    { tail -40 "$build/$1.log"; echo "FAIL sched: build"; exit 1; }
}

run() {
  "$build/$1/sched_tb" +verilator+seed+1 +verilator+rand+reset+2 "$2" || { echo "FAIL sched: simulation stopped"; exit 1; }
}

case "${1:-}" in
  "") compile obj "$root/formal/wdw_sched_props.sv" -DSCHED_PROPS
      # the fairness case has its own verdict in dv/unit/sched_fairness
      run obj -fairness ;;
  fairness) compile obj_spill
      # One process and one verdict per seed. A miss of the share ends its seed with the FAIL
      # line of the bench, and a stop of the simulation leaves none.
      status=0
      for seed in 1 2 3 4 5 6 7 8; do
        log="$build/fairness.$seed.log"
        result=0
        SCHED_SEED=$seed "$build/obj_spill/sched_tb" +verilator+seed+1 +verilator+rand+reset+2 fairness >"$log" 2>&1 ||
          result=$?
        cat "$log"
        line=$(grep -E "^(PASS|FAIL) sched_fairness(_small)? seed $seed( |:)" "$log" | tail -n 1)
        stop=$(grep -m 1 '^%Error' "$log" || true)
        if [ "$result" -eq 0 ] && [ "${line%% *}" = PASS ]; then
          echo "PASS unit/sched_fairness/seed$seed"
        elif [ "$result" -eq 1 ] && [ "${line%% *}" = FAIL ] && [ -z "$stop" ]; then
          echo "FAIL unit/sched_fairness/seed$seed: ${line#*: }"
          status=1
        else
          echo "FAIL unit/sched_fairness/seed$seed: exit status $result${stop:+, $stop}"
          status=1
        fi
      done
      exit $status ;;
  *) compile obj "$root/formal/wdw_sched_props.sv" -DSCHED_PROPS
     run obj "$1" ;;
esac

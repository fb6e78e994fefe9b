#!/usr/bin/env bash
# usage: dv/coverage/build_top.sh BUILD_DIR JOBS
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$1"
out=$(cd "$1" && pwd)
jobs=${2:-2}
dir=$out/full
mkdir -p "$dir"

cd "$root"
# Toggle coverage is left out of the top level because it makes the model 2.5 times larger
# (186 MB of C++ against 74 MB) and slows its compile as much. The unit testbenches count toggles.
# With coverage counters Verilator flags a loop through the MM engine's start check that the
# normal build does not report. The warning is about simulation speed only.
PATH=$root/dv/coverage/bin:$PATH WDW_COVERAGE_OPTIONS=--coverage-user \
  verilator --cc --exe --top-module wdw_top rtl/lint/waivers.vlt -f rtl/wdw.f \
  dv/coverage/wdw_cover.sv dv/coverage/wdw_cover_preempt.sv dv/coverage/wdw_cover_bind.sv \
  dv/coverage/wdw_cover_watch.sv \
  -Wno-UNOPTFLAT --assert --x-assign unique --x-initial unique -O3 \
  -GWDW_HAS_4096=1 -GWDW_HAS_X25519=1 \
  -CFLAGS "-std=c++17 -include $root/dv/coverage/save_off.h -I$root/dv/harness -I$root/dv/model -DVL_USER_STOP -DVL_USER_FATAL \
    -DWDW_HAS_4096=1 -DWDW_HAS_X25519=1" \
  -LDFLAGS -lcrypto --Mdir "$dir" -o wdw_sim \
  dv/harness/*.cpp dv/coverage/save_off.cpp \
  dv/model/*.cpp dv/tests/*.cpp >"$out/full.log" 2>&1 ||
  { tail -n 30 "$out/full.log"; echo "FAIL coverage build full: verilator"; exit 1; }
# The header forced in above would make the precompiled headers unusable, so they are not used.
# The save library is linked by hand because the testbench saves models and this build cannot.
OBJCACHE=${OBJCACHE:-ccache} CCACHE_DIR=${CCACHE_DIR:-$out/ccache} \
  make -s -j "$jobs" -C "$dir" -f Vwdw_top.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 VK_PCH_I_FAST= VK_PCH_I_SLOW= \
  VM_GLOBAL_SLOW=verilated_save >>"$out/full.log" 2>&1 ||
  { tail -n 30 "$out/full.log"; echo "FAIL coverage build full: compile"; exit 1; }

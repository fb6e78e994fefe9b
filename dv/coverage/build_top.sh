#!/usr/bin/env bash
# usage: dv/coverage/build_top.sh BUILD_DIR JOBS [full|reduced]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$1"
out=$(cd "$1" && pwd)
jobs=${2:-2}
name=${3:-full}
dir=$out/$name
if [ "$name" = full ]; then options=1; else options=0; fi
rm -rf "$dir"
mkdir -p "$dir"

cd "$root"
# Toggle coverage is left out of the top level because it makes the model 2.5 times larger
# (186 MB of C++ against 74 MB) and slows its compile as much. The unit testbenches count toggles.
# With coverage counters Verilator flags a loop through the MM engine's start check that the
# normal build does not report. The warning is about simulation speed only.
PATH=$root/dv/coverage/bin:$PATH WDW_COVERAGE_OPTIONS=--coverage-user \
  verilator --cc --exe --top-module wdw_top rtl/lint/waivers.vlt -f rtl/wdw.f \
  dv/coverage/wdw_cover.sv dv/coverage/wdw_cover_preempt.sv dv/coverage/wdw_cover_spill.sv \
  dv/coverage/wdw_cover_bind.sv \
  dv/coverage/wdw_cover_watch.sv dv/coverage/wdw_spill_check.sv \
  dv/common/wdw_spill_watch.sv \
  +incdir+dv/coverage -Wno-UNOPTFLAT --assert --x-assign unique --x-initial unique -O3 \
  -GWDW_HAS_4096=$options -GWDW_HAS_X25519=$options \
  -CFLAGS "-std=c++17 -include $root/dv/coverage/save_off.h -I$root/dv/harness -I$root/dv/model -DVL_USER_STOP -DVL_USER_FATAL \
    -DWDW_HAS_4096=$options -DWDW_HAS_X25519=$options" \
  -LDFLAGS -lcrypto --Mdir "$dir" -o wdw_sim \
  dv/harness/*.cpp dv/coverage/save_off.cpp \
  dv/model/*.cpp dv/tests/*.cpp >"$out/$name.log" 2>&1 ||
  { tail -n 30 "$out/$name.log"; echo "FAIL coverage build $name: verilator"; exit 1; }

# The header forced in above would make the precompiled headers unusable, so they are not used.
# The save library is linked by hand because the testbench saves models and this build cannot.
export OBJCACHE=${OBJCACHE:-ccache} CCACHE_DIR=${CCACHE_DIR:-$out/ccache}
build() {
  make -s -j "$jobs" -C "$dir" -f Vwdw_top.mk OPT_SLOW=-O0 OPT_GLOBAL=-O1 VK_PCH_I_FAST= VK_PCH_I_SLOW= \
    VM_GLOBAL_SLOW=verilated_save "$@" >>"$out/$name.log" 2>&1
}

# The full model's OPT_FAST files are compiled twice, as in the test build. The instrumented
# binary runs one P-256 sign without coverage output, and the second compile uses its profile.
# This takes the runs from about 3,300 to about 5,800 cycles per CPU second.
fast=-O1
if [ "$name" = full ]; then
  testbench=$(printf 'objects:\n\t@echo $(VK_USER_OBJS)\n' | make -s -C "$dir" -f Vwdw_top.mk -f - objects)
  [ -n "$testbench" ] || { echo "FAIL coverage build $name: no object list in Vwdw_top.mk"; exit 1; }
  build OPT_FAST=-O1 $testbench ||
    { tail -n 30 "$out/$name.log"; echo "FAIL coverage build $name: testbench compile"; exit 1; }
  build OPT_FAST="-O1 -fprofile-generate -fprofile-update=single" USER_LDFLAGS=-fprofile-generate ||
    { tail -n 30 "$out/$name.log"; echo "FAIL coverage build $name: instrumented compile"; exit 1; }
  env -u WDW_COVERAGE_DIR "$dir/wdw_sim" --test top_p256_sign_cycles --seed 1 >"$out/$name.profile.log" 2>&1
  ls "$dir"/*.gcda >/dev/null 2>&1 ||
    { tail -n 30 "$out/$name.profile.log"; echo "FAIL coverage build $name: the training run left no profile"; exit 1; }
  objects=$(printf 'objects:\n\t@echo $(VK_OBJS_FAST)\n' | make -s -C "$dir" -f Vwdw_top.mk -f - objects)
  (cd "$dir" && rm -f $objects ./*.a wdw_sim)
  fast="-O1 -fprofile-use -fprofile-partial-training -Wno-missing-profile"
fi
build OPT_FAST="$fast" ||
  { tail -n 30 "$out/$name.log"; echo "FAIL coverage build $name: compile"; exit 1; }

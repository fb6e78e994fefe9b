#!/usr/bin/env bash
# usage: dv/run_tests.sh BUILD_DIR [JOBS]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$1"
out=$(cd "$1" && pwd)
jobs=${2:-$(nproc)}
seeds=${WDW_SEEDS:-1}
list=${WDW_LIST:-$root/dv/tests/list.txt}
units=${WDW_UNITS:-}
profile=${WDW_PROFILE:-1}
profile_cycles=${WDW_PROFILE_CYCLES:-10000000}

# one line per run: cycles build test seed snapshot
parse_list() {
  awk -v seeds="$seeds" '
    { sub(/#.*/, "") }
    NF == 0 { next }
    {
      builds = ""; run_seeds = seeds; cycles = 0; snapshot = 1
      for (i = 2; i <= NF; i++) {
        if ($i == "full" || $i == "reduced") builds = builds " " $i
        else if ($i == "boot") snapshot = 0
        else if ($i ~ /^seeds=[0-9]+(,[0-9]+)*$/) { run_seeds = substr($i, 7); gsub(/,/, " ", run_seeds) }
        else if ($i ~ /^cycles=[0-9]+$/) cycles = substr($i, 8)
        else { printf "list.txt line %d: unknown field %s\n", NR, $i > "/dev/stderr"; bad = 1 }
      }
      if (builds == "") builds = " full"
      n = split(builds, build_names, " ")
      m = split(run_seeds, seed_list, " ")
      for (b = 1; b <= n; b++)
        for (s = 1; s <= m; s++) print cycles, build_names[b], $1, seed_list[s], snapshot
    }
    END { exit bad }' "$list"
}
parse_list >"$out/runs.txt" || { echo "FAIL $list does not parse"; exit 1; }

# verilate
cat >"$out/verilate.sh" <<'EOF'
#!/usr/bin/env bash
root=$1 out=$2 name=$3
if [ "$name" = full ]; then options=1; else options=0; fi
cd "$root" && verilator --cc --exe --top-module wdw_top rtl/lint/waivers.vlt -f rtl/wdw.f \
  dv/coverage/wdw_cover_watch.sv dv/coverage/wdw_spill_check.sv dv/common/wdw_spill_watch.sv --assert --x-assign unique --x-initial unique -O3 --savable \
  -GWDW_HAS_4096=$options -GWDW_HAS_X25519=$options \
  -CFLAGS "-std=c++17 -I$root/dv/harness -I$root/dv/model -DVL_USER_STOP -DVL_USER_FATAL \
    -DWDW_HAS_4096=$options -DWDW_HAS_X25519=$options" \
  -LDFLAGS -lcrypto \
  --Mdir "$out/$name" -o wdw_sim \
  dv/harness/*.cpp dv/model/*.cpp dv/tests/*.cpp >"$out/$name.log" 2>&1 ||
  { tail -n 30 "$out/$name.log"; echo "FAIL build $name: verilator"; exit 1; }
EOF

# The model's OPT_FAST files are compiled twice. The first, instrumented, binary runs one P-256
# sign, and its branch and call counts then steer the second compile. The runs take 40 to 50
# percent less CPU time for about eight more CPU minutes per build, so only a build whose runs
# add up to profile_cycles is compiled this way. A training run that fails still leaves a
# profile, and one that leaves none fails the build.
cat >"$out/profile.sh" <<'EOF'
#!/usr/bin/env bash
out=$1 name=$2
dir="$out/$name"
objects() { printf 'objects:\n\t@echo $(%s)\n' "$1" | make -s -C "$dir" -f Vwdw_top.mk -f - objects; }
model=$(objects VK_OBJS_FAST) testbench=$(objects VK_USER_OBJS)
[ -n "$model" ] && [ -n "$testbench" ] || { echo "FAIL build $name: no object list in Vwdw_top.mk"; exit 1; }
rm -f "$dir"/*.o "$dir"/*.gch "$dir"/*.a "$dir"/*.gcda "$dir/wdw_sim"

# the testbench, the -O0 files and the runtime are compiled once, without the profile
make -s -C "$dir" -f Vwdw_top.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 $testbench >>"$out/$name.log" 2>&1 ||
  { tail -n 30 "$out/$name.log"; echo "FAIL build $name: testbench compile"; exit 1; }
make -s -C "$dir" -f Vwdw_top.mk OPT_FAST="-O1 -fprofile-generate -fprofile-update=single" OPT_SLOW=-O0 \
  OPT_GLOBAL=-O1 USER_LDFLAGS=-fprofile-generate >>"$out/$name.log" 2>&1 ||
  { tail -n 30 "$out/$name.log"; echo "FAIL build $name: instrumented compile"; exit 1; }
"$dir/wdw_sim" --test top_p256_sign_cycles --seed 1 >"$out/$name.profile.log" 2>&1
ls "$dir"/*.gcda >/dev/null 2>&1 ||
  { tail -n 30 "$out/$name.profile.log"; echo "FAIL build $name: the training run left no profile"; exit 1; }
(cd "$dir" && rm -f $model ./*.fast.gch ./*.a wdw_sim)
touch "$dir/profile.done"
EOF

# one boot per build and seed, restored by every test that starts the engine the same way
cat >"$out/boot.sh" <<'EOF'
#!/usr/bin/env bash
out=$1 name=$2 seed=$3
dir="$out/$name/snapshots"
mkdir -p "$dir"
"$out/$name/wdw_sim" --test boot_snapshot --seed "$seed" --make-snapshots "$dir" \
  >"$out/$name.boot_snapshot.$seed.log" 2>&1 ||
  { tail -n 5 "$out/$name.boot_snapshot.$seed.log"; echo "FAIL snapshot of $name seed $seed"; exit 1; }
EOF

# one run; the verdict line is written whatever happens
cat >"$out/run.sh" <<'EOF'
#!/usr/bin/env bash
out=$1 name=$2 test=$3 seed=$4 snapshot=$5
log="$out/$name.$test.$seed.log"
restore=""
[ "$snapshot" = 1 ] && restore="--snapshots $out/$name/snapshots"
TIMEFORMAT="cpu %U"
status=0
{ time timeout 7200 "$out/$name/wdw_sim" --test "$test" --seed "$seed" $restore >"$log" 2>&1; } 2>"$log.time" || status=$?
line=$(grep -E "^(PASS|FAIL) " "$log" | tail -n 1)
# A crash, a time-out or a stop after the verdict line is a failure of its own. Its text is not
# the test's, so a known-issues entry for the test's FAIL line does not excuse it.
case "$status ${line%% *}" in
  "0 PASS" | "1 FAIL") ;;
  *) line="FAIL $test seed=$seed: exit status $status${line:+ after its ${line%% *} line}${line:-, no result line}" ;;
esac
# a stop names the file and line of its assertion only, so the assertions that failed are added
if [ "${line%% *}" = FAIL ] && grep -q '%Error: ' "$log"; then
  line="$line; $(grep -o '%Error: .*' "$log" | sort -u | paste -s -d '|' | sed 's/|/; /g')"
fi
echo "$name $test $seed $(grep -E "^cycles " "$log" | tail -n 1); $(tail -n 1 "$log.time")" >"$out/results/$name.$test.$seed.time"
echo "$name ${line:-FAIL $test seed=$seed: no result line}" >"$out/results/$name.$test.$seed"
EOF

# one unit testbench
cat >"$out/unit.sh" <<'EOF'
#!/usr/bin/env bash
out=$1 dir=$2
name=$(basename "$dir")
log="$out/unit/$name.log"
TIMEFORMAT="cpu %U"
# units that share a build, and Verilator's runtime, compile once
if [ -z "${OBJCACHE:-}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR="$out/unit/ccache"
fi
status=0
{ time timeout 7200 bash "$dir/run.sh" "$out/unit/$name" >"$log" 2>&1; } 2>"$log.time" || status=$?

# A unit may give a verdict per case, as lines "PASS unit/NAME/CASE" or "FAIL unit/NAME/CASE: WHY".
# It then exits 1 only for a failing case, so any other exit is a failure of the unit as well.
cases=$(grep -E "^(PASS|FAIL) unit/$name/" "$log")
first=$(grep -m 1 -E '^(FAIL|%Error)' "$log")
{
  if [ -n "$cases" ]; then
    echo "$cases"
    if [ "$status" -ne 0 ] && { [ "$status" -ne 1 ] || ! grep -q '^FAIL' <<<"$cases"; }; then
      echo "FAIL unit/$name: exit status $status (see $log)"
    fi
  elif [ "$status" -eq 0 ]; then
    echo "PASS unit/$name"
  else
    echo "FAIL unit/$name: exit status $status${first:+, $first} (see $log)"
  fi
} >"$out/unit/$name.result"
EOF

# the schedule: builds first, then the unit testbenches and the longest runs
rm -rf "$out/results"
rm -f "$out"/unit/*.result
mkdir -p "$out/results" "$out/unit"
needed=$(awk '{ print $2 }' "$out/runs.txt" | sort -u)
profiled=""
{
  echo "all:"
  for name in $needed; do
    rm -rf "$out/$name/snapshots"
    echo ".PHONY: $out/$name/Vwdw_top.mk"
    echo "all: $out/$name/wdw_sim"
    echo "$out/$name/Vwdw_top.mk:"
    echo "	bash $out/verilate.sh $root $out $name"
    fast=-O1
    cycles=$(awk -v name="$name" '$2 == name { sum += $1 } END { print sum + 0 }' "$out/runs.txt")
    if [ "$profile" = 1 ] && [ "$cycles" -ge "$profile_cycles" ]; then
      profiled="$profiled $name"
      fast="'-O1 -fprofile-use -fprofile-partial-training -Wno-missing-profile'"
      echo "$out/$name/profile.done: $out/$name/Vwdw_top.mk"
      echo "	+bash $out/profile.sh $out $name"
      echo "$out/$name/wdw_sim: $out/$name/profile.done"
    else
      echo "$out/$name/wdw_sim: $out/$name/Vwdw_top.mk"
    fi
    echo "	+\$(MAKE) -s -C $out/$name -f Vwdw_top.mk OPT_FAST=$fast OPT_SLOW=-O0 OPT_GLOBAL=-O1 >>$out/$name.log 2>&1 || { tail -n 30 $out/$name.log; echo 'FAIL build $name: compile'; exit 1; }"
  done
  awk '$5 == 1 { print $2, $4 }' "$out/runs.txt" | sort -u | while read -r name seed; do
    echo "$out/$name/snapshots/$seed.done: $out/$name/wdw_sim"
    echo "	bash $out/boot.sh $out $name $seed && touch \$@"
  done
  # make starts the ready goals in the listed order, so the unit testbenches come before the
  # top-level runs and none is left for the end. They wait for the builds, which would
  # otherwise start behind them. A unit that runs another unit's script (sched_fairness runs
  # the sched one) is listed first and does not wait for that unit, because make queues a goal
  # whose prerequisite is still running behind every goal that is ready. The other unit then
  # takes the objects of their common build from ccache.
  if [ -n "$units" ]; then
    shared=$(grep -l '\.\./[a-z_0-9]*/run\.sh' "$units"/*/run.sh 2>/dev/null | xargs -r -n 1 dirname)
    for dir in $shared $(ls -d "$units"/*/ | sed 's:/$::' | grep -vxF -e "${shared:-/}"); do
      [ -f "$dir/run.sh" ] || continue
      name=$(basename "$dir")
      echo "$out/unit/$name.result: | $(for build in $needed; do printf '%s ' "$out/$build/wdw_sim"; done)"
      echo "	bash $out/unit.sh $out $dir"
      echo "all: $out/unit/$name.result"
    done
  fi
  # A run's CPU time is taken as its cycles, doubled in a build without the profile, and the
  # boot-table load for a run that boots.
  awk -v profiled="$profiled " '{
      cost = $1 * (index(profiled, " " $2 " ") ? 1 : 2) + ($1 > 0 && $5 == 0 ? 136000 : 0)
      print cost, $0
    }' "$out/runs.txt" | sort -k1,1nr -s | cut -d ' ' -f 2- |
  while read -r cycles name test seed snapshot; do
    target="$out/results/$name.$test.$seed"
    if [ "$snapshot" = 1 ]; then echo "$target: $out/$name/snapshots/$seed.done"
    else echo "$target: $out/$name/wdw_sim"; fi
    echo "	bash $out/run.sh $out $name $test $seed $snapshot"
    echo "all: $target"
  done
} >"$out/schedule.mk"
make -s -k -j "$jobs" -f "$out/schedule.mk" all || true

# a run that never got its verdict, because its build or boot failed, fails
while read -r cycles name test seed snapshot; do
  [ -f "$out/results/$name.$test.$seed" ] ||
    echo "$name FAIL $test seed=$seed: not run, the build or the boot snapshot failed" >"$out/results/$name.$test.$seed"
done <"$out/runs.txt"
cat "$out"/results/*.time >"$out/times.txt" 2>/dev/null || true
find "$out/results" -type f ! -name '*.time' -exec cat {} + >"$out/results.txt"

# a known issue excuses only a FAIL line that contains the text its entry quotes
[ -f "$root/dv/tests/known_issues.txt" ] || { echo "FAIL dv/tests/known_issues.txt is missing"; exit 1; }
sort -k3 "$out/results.txt" | sed -E 's/^(\S+) (\S+) (\S+)/\2 \1\/\3/' |
  awk -v check=1 -f "$root/dv/known_issues.awk" "$root/dv/tests/known_issues.txt" - >"$out/verdicts.txt"
cat "$out/verdicts.txt"
passed=$(grep -c '^PASS ' "$out/verdicts.txt" || true)
failed=$(grep -c '^FAIL ' "$out/verdicts.txt" || true)
echo "known: $(grep -c '^KNOWN ' "$out/verdicts.txt" || true)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

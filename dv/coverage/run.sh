#!/usr/bin/env bash
# usage: dv/coverage/run.sh BUILD_DIR [JOBS]
# WDW_LIST names the top-level list (dv/tests/list.txt by default)
# WDW_UNITS names the unit testbenches to run, separated by spaces (all of dv/unit by default)
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$1"
out=$(cd "$1" && pwd)
jobs=${2:-2}
list=${WDW_LIST:-$root/dv/tests/list.txt}
units=${WDW_UNITS:-$(cd "$root/dv/unit" && ls -d */run.sh | cut -d/ -f1)}
failed=0

# WDW_COVERAGE_REUSE=1 keeps the models, the data and the results of a schedule that was cut short,
# so that only the runs and unit testbenches without a result are made
if [ "${WDW_COVERAGE_REUSE:-0}" != 1 ]; then
  rm -rf "$out/data" "$out/runs" "$out/unit" "$out/top/reduced"
fi
mkdir -p "$out/data/top" "$out/runs" "$out/unit"

# one line per run: cycles build test seed
awk '
  { sub(/#.*/, "") }
  NF == 0 { next }
  {
    seeds = "1"; builds = ""; cycles = 0
    for (i = 2; i <= NF; i++) {
      if ($i == "full" || $i == "reduced") builds = builds " " $i
      if ($i ~ /^seeds=/) { seeds = substr($i, 7); gsub(/,/, " ", seeds) }
      if ($i ~ /^cycles=/) cycles = substr($i, 8)
    }
    if (builds == "") builds = " full"
    n = split(builds, build_list, " ")
    m = split(seeds, seed_list, " ")
    for (b = 1; b <= n; b++)
      for (s = 1; s <= m; s++) print cycles, build_list[b], $1, seed_list[s]
  }' "$list" | sort -k1,1n -s >"$out/runs.txt" || { echo "FAIL $list does not parse"; exit 1; }

# Every coverage run boots from reset, because Verilator refuses --savable together with
# coverage counters, so the boot snapshots of the test build cannot be used here.
cat >"$out/run_one.sh" <<'SCRIPT'
#!/usr/bin/env bash
out=$1 build=$2 test=$3 seed=$4
log=$out/runs/$build.$test.$seed.log
dir=$out/data/top/$build.$test.$seed
mkdir -p "$dir"
TIMEFORMAT="cpu %U"
status=0
{ time WDW_COVERAGE_DIR=$dir timeout 7200 "$out/top/$build/wdw_sim" --test "$test" --seed "$seed" \
  >"$log" 2>&1; } 2>"$log.time" || status=$?
line=$(grep -E "^(PASS|FAIL) " "$log" | tail -n 1)
[ "$status" -ne 0 ] && [ "${line%% *}" = PASS ] && line="FAIL $test seed=$seed: exit status $status after its PASS line"
ls "$dir"/*.dat >/dev/null 2>&1 || line="NODATA $test seed=$seed: ${line:-no result line}"
echo "${line:-FAIL $test seed=$seed: no result line}; $build build; $(grep -E '^cycles ' "$log" | tail -n 1 | cut -d, -f1); $(cat "$log.time")" \
  >"$out/runs/$build.$test.$seed.result"
SCRIPT

# unit testbenches, through the coverage wrapper of verilator
cat >"$out/unit_one.sh" <<'SCRIPT'
#!/usr/bin/env bash
root=$1 out=$2 name=$3
mkdir -p "$out/data/unit/$name"
TIMEFORMAT="cpu %U"
if { time PATH=$root/dv/coverage/bin:$PATH WDW_COVERAGE_DIR=$out/data/unit/$name \
  bash "$root/dv/unit/$name/run.sh" "$out/unit/$name" >"$out/unit/$name.log" 2>&1; } 2>"$out/unit/$name.time"; then
  verdict=PASS
else
  verdict=FAIL
fi
ls "$out/data/unit/$name"/*.dat >/dev/null 2>&1 || verdict=NODATA
echo "$verdict unit/$name; $(cat "$out/unit/$name.time")" >"$out/unit/$name.result"
SCRIPT

# The full model is built first, on every job. The reduced model then builds on one job
# beside the unit testbenches and the full runs. The runs start shortest first, so that a run
# cut short has covered the most tests.
if [ "${WDW_COVERAGE_REUSE:-0}" = 1 ] && [ -x "$out/top/full/wdw_sim" ]; then
  echo "reusing $out/top/full/wdw_sim"
else
  bash "$root/dv/coverage/build_top.sh" "$out/top" "$jobs" full || exit 1
fi
builds=$(awk '{ print $2 }' "$out/runs.txt" | sort -u)
{
  echo "all:"
  for build in $builds; do
    [ "$build" = full ] && continue
    echo "$out/top/$build/wdw_sim:"
    echo "	bash $root/dv/coverage/build_top.sh $out/top 1 $build"
  done
  for name in $units; do
    [ -f "$root/dv/unit/$name/run.sh" ] || { echo "FAIL no unit testbench dv/unit/$name" >&2; exit 1; }
    echo "$out/unit/$name.result:"
    echo "	bash $out/unit_one.sh $root $out $name"
    echo "all: $out/unit/$name.result"
  done
  while read -r cycles build test seed; do
    target=$out/runs/$build.$test.$seed.result
    [ "$build" = full ] && echo "$target:" || echo "$target: $out/top/$build/wdw_sim"
    echo "	bash $out/run_one.sh $out $build $test $seed"
    echo "all: $target"
  done <"$out/runs.txt"
} >"$out/schedule.mk"
make -s -k -j "$jobs" -f "$out/schedule.mk" all

# a run whose build failed is reported as not run
while read -r cycles build test seed; do
  [ -f "$out/runs/$build.$test.$seed.result" ] ||
    echo "NODATA $test seed=$seed: not run, its build failed; $build build" >"$out/runs/$build.$test.$seed.result"
done <"$out/runs.txt"
cat "$out"/runs/*.result "$out"/unit/*.result >"$out/results.txt"

if grep -q '^NODATA' "$out/results.txt"; then
  grep '^NODATA' "$out/results.txt"
  failed=1
fi

find "$out/data" -name '*.dat' >"$out/data.txt"
xargs verilator_coverage --write "$out/coverage.dat" <"$out/data.txt" >"$out/merge.log" 2>&1 ||
  { tail -n 20 "$out/merge.log"; echo "FAIL coverage merge"; exit 1; }

python3 "$root/dv/coverage/report.py" --root "$root" --data "$out/coverage.dat" \
  --results "$out/results.txt" >"$out/report.txt"
report_rc=$?
cat "$out/report.txt"
[ "$report_rc" -eq 0 ] && [ "$failed" -eq 0 ]

#!/usr/bin/env bash
# usage: dv/coverage/run.sh BUILD_DIR [JOBS]
# WDW_LIST names the top-level list (dv/tests/list.txt by default)
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$1"
out=$(cd "$1" && pwd)
jobs=${2:-2}
list=${WDW_LIST:-$root/dv/tests/list.txt}
failed=0

rm -rf "$out/data" "$out/runs" "$out/unit"
mkdir -p "$out/data/top" "$out/runs" "$out/unit"

# top-level runs of the full build, each booted from reset
bash "$root/dv/coverage/build_top.sh" "$out/top" "$jobs" || exit 1
awk '
  { sub(/#.*/, "") }
  NF == 0 { next }
  {
    seeds = "1"; full = 0; builds = 0
    for (i = 2; i <= NF; i++) {
      if ($i == "full") full = 1
      if ($i == "full" || $i == "reduced") builds = 1
      if ($i ~ /^seeds=/) { seeds = substr($i, 7); gsub(/,/, " ", seeds) }
    }
    if (!full && builds) { print "reduced " $1 > "/dev/stderr"; next }
    n = split(seeds, seed_list, " ")
    for (s = 1; s <= n; s++) print $1, seed_list[s]
  }' "$list" >"$out/runs.txt" 2>"$out/not_run.txt" || { echo "FAIL $list does not parse"; exit 1; }

run_one() {
  local out=$1 test=$2 seed=$3
  local log=$out/runs/$test.$seed.log
  local dir=$out/data/top/$test.$seed
  mkdir -p "$dir"
  TIMEFORMAT="cpu %U"
  { time WDW_COVERAGE_DIR=$dir timeout 7200 "$out/top/full/wdw_sim" --test "$test" --seed "$seed" \
    >"$log" 2>&1; } 2>"$log.time"
  local line
  line=$(grep -E "^(PASS|FAIL) " "$log" | tail -n 1)
  ls "$dir"/*.dat >/dev/null 2>&1 || line="NODATA $test seed=$seed: ${line:-no result line}"
  echo "${line:-FAIL $test seed=$seed: no result line}; $(grep -E '^cycles ' "$log" | tail -n 1 | cut -d, -f1); $(cat "$log.time")"
}
export -f run_one
xargs -P "$jobs" -n 2 bash -c 'run_one "$0" "$1" "$2"' "$out" <"$out/runs.txt" >"$out/results.txt"

# unit testbenches, through the coverage wrapper of verilator
for dir in "$root"/dv/unit/*/; do
  [ -f "$dir/run.sh" ] || continue
  name=$(basename "$dir")
  mkdir -p "$out/data/unit/$name"
  if PATH=$root/dv/coverage/bin:$PATH WDW_COVERAGE_DIR=$out/data/unit/$name \
    bash "$dir/run.sh" "$out/unit/$name" >"$out/unit/$name.log" 2>&1; then
    verdict=PASS
  else
    verdict=FAIL
  fi
  ls "$out/data/unit/$name"/*.dat >/dev/null 2>&1 || verdict=NODATA
  echo "$verdict unit/$name"
done >>"$out/results.txt"

if grep -q '^NODATA' "$out/results.txt"; then
  grep '^NODATA' "$out/results.txt"
  failed=1
fi

find "$out/data" -name '*.dat' >"$out/data.txt"
xargs verilator_coverage --write "$out/coverage.dat" <"$out/data.txt" >"$out/merge.log" 2>&1 ||
  { tail -n 20 "$out/merge.log"; echo "FAIL coverage merge"; exit 1; }

python3 "$root/dv/coverage/report.py" --root "$root" --data "$out/coverage.dat" \
  --results "$out/results.txt" --not-run "$out/not_run.txt" >"$out/report.txt"
report_rc=$?
cat "$out/report.txt"
[ "$report_rc" -eq 0 ] && [ "$failed" -eq 0 ]

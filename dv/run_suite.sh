#!/usr/bin/env bash
# usage: dv/run_suite.sh BUILD_DIR [JOBS]
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$1"
out=$(cd "$1" && pwd)
jobs=${2:-$(nproc)}
known_list="$root/dv/tests/known_issues.txt"

# the commit and a clean tree, so that make mutants can take these verdicts as its baselines
tree_id() {
  git -C "$root" diff --quiet HEAD 2>/dev/null && [ -z "$(git -C "$root" status --porcelain 2>/dev/null)" ] &&
    git -C "$root" rev-parse HEAD 2>/dev/null
}

# unit testbenches and top-level runs share one schedule
echo "tree $(tree_id || echo unknown)" >"$out/unit.tree"
WDW_UNITS="$root/dv/unit" bash "$root/dv/run_tests.sh" "$out/top" "$jobs" >"$out/top.txt" 2>&1
top_rc=$?
for dir in "$root"/dv/unit/*/; do
  [ -f "$dir/run.sh" ] || continue
  name=$(basename "$dir")
  cat "$out/top/unit/$name.result" 2>/dev/null || echo "FAIL unit/$name: no result"
done >"$out/unit.txt"

# the top-level verdicts are final, and a known issue excuses a unit's FAIL line only where its
# entry quotes a part of it
{
  awk -f "$root/dv/known_issues.awk" "$known_list" "$out/unit.txt" || echo "FAIL $known_list does not read"
  grep -E '^(PASS|FAIL|KNOWN) ' "$out/top.txt"
} >"$out/verdicts.txt"
cat "$out/verdicts.txt"
passed=$(grep -c '^PASS ' "$out/verdicts.txt")
failed=$(grep -c '^FAIL ' "$out/verdicts.txt")
known=$(grep -c '^KNOWN ' "$out/verdicts.txt")

# a top-level runner that failed without reporting tests is a failure
if [ "$top_rc" -ne 0 ] && ! grep -qE '^(PASS|FAIL|KNOWN) ' "$out/top.txt"; then
  tail -n 20 "$out/top.txt"
  echo "FAIL top-level build"
  failed=$((failed + 1))
fi

# every unit testbench reports, or the run fails
for dir in "$root"/dv/unit/*/; do
  [ -f "$dir/run.sh" ] || continue
  name=$(basename "$dir")
  if ! grep -qE "^(PASS|FAIL) unit/$name(/|:| |$)" "$out/unit.txt"; then
    echo "FAIL unit/$name: no verdict"
    failed=$((failed + 1))
  fi
done

echo "known: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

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
  cat "$out/top/unit/$name.result" 2>/dev/null || echo "FAIL unit/$name (no result)"
done >"$out/unit.txt"

passed=0 failed=0 known=0
while read -r verdict name rest; do
  case "$verdict" in
    PASS) passed=$((passed + 1)) ;;
    KNOWN) known=$((known + 1)) ;;
    FAIL)
      if grep -qE "^${name}( |$)" "$known_list" 2>/dev/null; then
        verdict=KNOWN
        known=$((known + 1))
      else
        failed=$((failed + 1))
      fi ;;
    *) continue ;;
  esac
  echo "$verdict $name $rest"
done < <(cat "$out/unit.txt"; grep -E '^(PASS|FAIL|KNOWN) ' "$out/top.txt")

# a top-level runner that failed without reporting tests is a failure
if [ "$top_rc" -ne 0 ] && ! grep -qE '^(PASS|FAIL|KNOWN) ' "$out/top.txt"; then
  tail -n 20 "$out/top.txt"
  echo "FAIL top-level build"
  failed=$((failed + 1))
fi

# every unit testbench reports, or the run fails
units=$(ls "$root"/dv/unit/*/run.sh 2>/dev/null | wc -l)
if [ "$(grep -c '^\(PASS\|FAIL\) unit/' "$out/unit.txt")" -ne "$units" ]; then
  echo "FAIL unit testbenches: $units expected, $(grep -c '^\(PASS\|FAIL\) unit/' "$out/unit.txt") reported"
  failed=$((failed + 1))
fi

echo "known: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

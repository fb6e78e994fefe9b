#!/usr/bin/env bash
# usage: dv/run_tests.sh BUILD_DIR
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$1"
out=$(cd "$1" && pwd)
seeds=${WDW_SEEDS:-1}

build() {
  local name=$1 has_4096=$2 has_x25519=$3
  (cd "$root" && verilator --cc --exe --build -j "$(( $(nproc) / 2 + 1 ))" --top-module wdw_top rtl/lint/waivers.vlt -f rtl/wdw.f \
    --assert --x-assign unique --x-initial unique -O3 \
    -GWDW_HAS_4096=$has_4096 -GWDW_HAS_X25519=$has_x25519 \
    -CFLAGS "-std=c++17 -O1 -I$root/dv/harness -I$root/dv/model -DVL_USER_STOP -DVL_USER_FATAL \
      -DWDW_HAS_4096=$has_4096 -DWDW_HAS_X25519=$has_x25519" \
    -LDFLAGS -lcrypto \
    --Mdir "$out/$name" -o wdw_sim \
    dv/harness/*.cpp dv/model/*.cpp dv/tests/*.cpp >"$out/$name.log" 2>&1) ||
    { tail -n 30 "$out/$name.log"; echo "build $name failed"; return 1; }
}

build full 1 1 &
full_pid=$!
build reduced 0 0 || exit 1
wait "$full_pid" || exit 1

# one line per run: build test seed
mapfile -t tests < <(grep -v '^\s*\(#\|$\)' "$root/dv/tests/list.txt")
for name in full reduced; do
  for test in "${tests[@]}"; do
    for seed in $seeds; do echo "$name $test $seed"; done
  done
done | xargs -P "$(nproc)" -L 1 sh -c \
  'log="$0/$1.$2.$3.log"; "$0/$1/wdw_sim" --test "$2" --seed "$3" >"$log" 2>&1
   line=$(grep -E "^(PASS|FAIL) " "$log" | tail -n 1)
   echo "$1 ${line:-FAIL $2 seed=$3: no result line}"' "$out" >"$out/results.txt"

known=$(grep -v '^\s*\(#\|$\)' "$root/dv/tests/known_issues.txt" 2>/dev/null | awk '{print $1}' || true)
passed=0 failed=0 known_count=0
while read -r build_name verdict test rest; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif grep -qx -e "$test" -e "$build_name/$test" <<<"$known"; then
    verdict=KNOWN
    known_count=$((known_count + 1))
  else
    failed=$((failed + 1))
  fi
  echo "$verdict $build_name/$test $rest"
done < <(sort -k3 "$out/results.txt")
echo "known: $known_count"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

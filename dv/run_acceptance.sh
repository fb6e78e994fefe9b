#!/usr/bin/env bash
# usage: dv/run_acceptance.sh BUILD_DIR [JOBS] [BUILD_JOBS]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$1"
out=$(cd "$1" && pwd)
jobs=${2:-$(nproc)}
build_jobs=${3:-$jobs}

(cd "$root" && verilator --cc --exe --build -j "$build_jobs" --top-module wdw_top rtl/lint/waivers.vlt -f rtl/wdw.f \
  --assert --x-assign unique --x-initial unique -O3 --savable \
  -GWDW_HAS_4096=1 -GWDW_HAS_X25519=1 \
  -MAKEFLAGS OPT_FAST=-O2 \
  -CFLAGS "-std=c++17 -O1 -I$root/dv/harness -I$root/dv/model -DVL_USER_STOP -DVL_USER_FATAL \
    -DWDW_HAS_4096=1 -DWDW_HAS_X25519=1" \
  -LDFLAGS -lcrypto \
  --Mdir "$out/full" -o wdw_sim \
  dv/harness/*.cpp dv/model/*.cpp dv/tests/*.cpp >"$out/build.log" 2>&1) ||
  { tail -n 30 "$out/build.log"; echo "build failed"; exit 1; }

# one run per key, shortest kinds first so that a stopped run leaves whole kinds
# each line also goes to progress.txt as its key ends, so a stopped run shows how far it got
: >"$out/progress.txt"
"$out/full/wdw_sim" --list | grep '^accept_' | sort -t_ -k2,2 |
  xargs -P "$jobs" -I{} sh -c \
    'begin=$(date +%s); "$0/full/wdw_sim" --test {} --seed 1 >"$0/{}.log" 2>&1
     seconds=$(( $(date +%s) - begin ))
     line=$(grep -E "^(PASS|FAIL) " "$0/{}.log" | tail -n 1)
     cycles=$(sed -n "s/^ACCEPT [^ ]* [0-9]* \([0-9]*\) cycles$/\1/p" "$0/{}.log")
     echo "{} ${line%% *} ${cycles:-none} ${seconds}s" | tee -a "$0/progress.txt"' "$out" | sort >"$out/results.txt"
cat "$out/results.txt"

# every key passes, and every key of a kind takes the same number of cycles
failed=0
for kind in rsa2048 rsa3072 rsa4096 p256 p384; do
  lines=$(grep "^accept_${kind}_" "$out/results.txt" || true)
  keys=$(grep -c . <<<"$lines" || true)
  passed=$(grep -c ' PASS ' <<<"$lines" || true)
  counts=$(awk '$2 == "PASS" {print $3}' <<<"$lines" | sort -u | tr '\n' ' ')
  seconds=$(awk '{sub("s", "", $4); total += $4} END {if (NR) printf "%.0f", total / NR}' <<<"$lines")
  echo "$kind: $passed of $keys keys pass, cycles ${counts:-none}, ${seconds:-0} s per key"
  if [ "$keys" -ne 24 ] || [ "$passed" -ne "$keys" ] || [ "$(wc -w <<<"$counts")" -ne 1 ]; then failed=1; fi
done
[ "$failed" -eq 0 ] && echo "acceptance passed" || { echo "acceptance failed"; exit 1; }

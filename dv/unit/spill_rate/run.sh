#!/bin/sh
set -e
here=$(cd "$(dirname "$0")" && pwd)
sh "$here/../spill/run.sh" "${1:-build/unit/spill_rate}" rate

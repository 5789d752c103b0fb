#!/usr/bin/env bash
# ============================================================================
# run.sh : prove per-ID send and return order of the read port
# ============================================================================
set -euo pipefail

HERE=$(cd "$(dirname "$0")" && pwd)
ROOT=$(cd "$HERE/../.." && pwd)
BUILD=${BUILD:-$ROOT/build}/port/formal
DEPTH=6
LIMIT=${GK_FORMAL_LIMIT:-900}

command -v sby > /dev/null || { echo "FAIL port: sby not found"; exit 1; }
command -v timeout > /dev/null || { echo "FAIL port: timeout not found"; exit 1; }
mkdir -p "$BUILD"

cd "$HERE"
status=0
for task in return_order send_order; do
    log="$BUILD/$task.log"
    rc=0
    timeout "$LIMIT" sby -f -d "$BUILD/$task" port.sby "$task" > "$log" 2>&1 || rc=$?
    if [ "$rc" -eq 0 ] && grep -q 'DONE (PASS' "$log"; then
        echo "PASS port $task: unbounded, k-induction at depth $DEPTH"
    elif [ "$rc" -eq 124 ]; then
        echo "FAIL port $task: timed out after ${LIMIT}s, see $log"
        status=1
    else
        echo "FAIL port $task (rc $rc), see $log"
        grep -E 'Assert failed|DONE|ERROR' "$log" | tail -n 4 || true
        status=1
    fi
done
exit $status

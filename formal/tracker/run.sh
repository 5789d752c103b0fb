#!/usr/bin/env bash
# ============================================================================
# run.sh : prove the tracker's exclusivity, chains and token bounds
# ============================================================================
set -euo pipefail

HERE=$(cd "$(dirname "$0")" && pwd)
ROOT=$(cd "$HERE/../.." && pwd)
BUILD=${BUILD:-$ROOT/build}/tracker/formal

command -v sby >/dev/null || { echo "FAIL tracker formal: sby not found"; exit 1; }
mkdir -p "$BUILD"

# ----------------------------------------------------------------------------
# Properties per task: the exclusive task proves exclusivity and the chain
# shape together, because each needs the other as its induction invariant
# ----------------------------------------------------------------------------
declare -A PROPERTIES=(
    [exclusive]="exclusivity (one owner per sector)|chains (nothing lost or duplicated)"
    [bound]="reserved-tracker bound with reserve changes|shared-token progress"
)

cd "$HERE"
LIMIT=$(sed -n 's/^timeout \([0-9]*\)$/\1/p' tracker.sby)
status=0
for task in exclusive bound; do
    log="$BUILD/$task.log"
    depth=$(sed -n "s/^$task: depth \([0-9]*\)$/\1/p" tracker.sby)
    rc=0
    start=$(date +%s)
    timeout $((LIMIT + 60)) sby -f -d "$BUILD/$task" tracker.sby "$task" >"$log" 2>&1 || rc=$?
    seconds=$(($(date +%s) - start))
    kind="unbounded, k-induction at depth $depth"
    IFS='|' read -r -a names <<<"${PROPERTIES[$task]}"
    if [ "$rc" -eq 0 ] && grep -q 'DONE (PASS' "$log" &&
        grep -q 'successful proof by k-induction' "$log"; then
        for name in "${names[@]}"; do
            echo "PASS tracker $name: $kind, ${seconds} s"
        done
    else
        result=$(grep -oE 'DONE \([A-Z]+' "$log" | tail -n 1 | cut -c7-)
        for name in "${names[@]}"; do
            echo "FAIL tracker $name: ${result:-no result} (rc $rc, limit $LIMIT s), see $log"
        done
        grep -E 'Assert failed|failed assertion|DONE' "$log" | tail -n 4 || true
        status=1
    fi
done
exit $status

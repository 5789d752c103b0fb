#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the tracker unit tests
# ============================================================================
set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${BUILD:-$ROOT/build}/tracker
mkdir -p "$BUILD"
cd "$ROOT"

command -v verilator >/dev/null || { echo "verilator not found" >&2; exit 1; }

SOURCES=(
    rtl/lib/gk_prio_enc.v
    rtl/lib/gk_rr_arb.v
    rtl/lib/gk_ram_1r1w.v
    rtl/tracker/gk_tracker_entry.v
    rtl/tracker/gk_tracker_pool.v
    rtl/tracker/gk_tracker.v
    rtl/checkers/gk_lib_prio_enc_chk.sv
    rtl/checkers/gk_lib_rr_arb_chk.sv
    rtl/checkers/gk_tracker_chk.sv
    dv/unit/tracker/tb_gk_tracker.sv
)

# ----------------------------------------------------------------------------
# Configurations: name, defines, ports, partitions, entries, entry width, sets
# ----------------------------------------------------------------------------
CONFIGS=(
    "tiny   -UGK_BUILD_SMALL 4 4  16  4 13"
    "small  -DGK_BUILD_SMALL 2 8  32  5 11"
    "large  -UGK_BUILD_SMALL 4 16 128 7 13"
)
SEEDS=${SEEDS:-"1 2"}

status=0
for config in "${CONFIGS[@]}"; do
    read -r name define ports parts entries entry_w set_w <<<"$config"
    dir="$BUILD/$name"
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        -j 2 --build-jobs 2 -O2 \
        +incdir+rtl/include "$define" \
        -GNUM_SP="$ports" -GNUM_PART="$parts" -GENTRIES="$entries" \
        -GENTRY_W="$entry_w" -GSET_W="$set_w" \
        --top-module tb_gk_tracker --Mdir "$dir" -o tb \
        "${SOURCES[@]}" >"$dir.build.log" 2>&1 ||
        { echo "FAIL $name: build, see $dir.build.log"; status=1; continue; }
    for seed in $SEEDS; do
        log="$dir.seed$seed.log"
        if "$dir/tb" +seed="$seed" >"$log" 2>&1 && grep -q '^PASS' "$log"; then
            echo "PASS $name seed $seed: $(grep '^tracker' "$log")"
        else
            echo "FAIL $name seed $seed, see $log"
            grep -m 5 -E 'ERROR|Assertion|%Error' "$log" || tail -n 5 "$log"
            status=1
        fi
    done

    # Stop at the first failing configuration, because a broken tracker
    # can take the larger builds far past any useful run time
    if [ "$status" -ne 0 ]; then
        echo "FAIL remaining configurations not run after a failure"
        break
    fi
done
exit $status

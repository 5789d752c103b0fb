#!/bin/sh
# ============================================================================
# run.sh : build and run the slave port unit testbench
# ============================================================================
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out="$root/build/port_tb"
mkdir -p "$out"
cd "$root" || exit 1

# ----------------------------------------------------------------------------
# Test list: build test seed
# ----------------------------------------------------------------------------
TESTS="
large random  1
large random  2
large stress  3
large reset   4
large review9 5
large o2      6
large wrr     7
large errmap  8
large rob_full 9
large bound  10
small random  11
small random  12
small stress  13
small reset   14
small review9 15
small o2      16
small wrr     17
small badpart 18
small errmap  19
small rob_full 20
small bound  21
"

# Checkers of the library and of the port itself, when present
checkers=$(ls rtl/checkers/gk_lib_*.sv rtl/checkers/gk_port*.sv rtl/checkers/gk_slave_port*.sv 2>/dev/null)

build() {
    name=$1
    shift
    verilator --binary --timing --assert -j 2 --build-jobs 2 --timescale 1ns/1ps \
        --x-assign unique --x-initial unique \
        -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
        +incdir+rtl/include "$@" --top-module tb_port -Mdir "$out/$name" -o Vtb_port \
        rtl/port/*.v rtl/lib/*.v $checkers dv/unit/port/tb_port.sv \
        > "$out/$name.build.log" 2>&1
}

status=0
rm -f "$out/failures"
built=""
for b in large small; do
    if [ "$b" = small ]; then
        build "$b" +define+GK_BUILD_SMALL
    else
        build "$b"
    fi
    if [ $? -eq 0 ] && [ -x "$out/$b/Vtb_port" ]; then
        built="$built $b"
    else
        echo "FAIL build $b (see $out/$b.build.log)"
        tail -30 "$out/$b.build.log"
        status=1
    fi
done

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
echo "$TESTS" | while read -r b test seed; do
    [ -z "$b" ] && continue
    log="$out/$b.$test.$seed.log"
    case " $built " in
        *" $b "*) ;;
        *) echo "FAIL $b $test seed $seed: not built"; echo fail >> "$out/failures"; continue ;;
    esac
    timeout 900 "$out/$b/Vtb_port" +test="$test" +seed="$seed" \
        +verilator+seed+"$seed" +verilator+rand+reset+2 > "$log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && grep -q "^PASS tb_port" "$log"; then
        echo "pass $b $test seed $seed: $(grep '^PASS' "$log")"
    else
        echo "FAIL $b $test seed $seed (exit $rc, see $log)"
        grep -m 10 -E "^(ERROR|FAIL|%Error)" "$log"
        echo fail >> "$out/failures"
    fi
done

if [ -s "$out/failures" ]; then
    status=1
fi
rm -f "$out/failures"
exit $status

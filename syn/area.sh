#!/usr/bin/env bash
# ============================================================================
# area.sh : cells and flop bits per unit, generic Yosys synthesis
# ============================================================================
# Usage: area.sh [unit ...]
# Each unit instantiated by gk_slc is synthesized alone with Yosys's generic
# cell library, both builds, with the RAM wrappers on macros as in the flow.
# Macros count as one cell each and hold no flop bits.
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "${root}"
out="build/area"
jobs="${AREA_JOBS:-3}"
mkdir -p "${out}"

fail() {
    echo "area: FAIL: $*"
    exit 1
}

command -v yosys > /dev/null || fail "yosys not found"

# ----------------------------------------------------------------------------
# Units and macro stubs
# ----------------------------------------------------------------------------
if [ "$#" -gt 0 ]; then
    units=("$@")
else
    mapfile -t units < <(sed -n 's/^ *\(gk_[a-z0-9_]*\) #($/\1/p' rtl/top/gk_slc.v | sort -u)
fi
[ "${#units[@]}" -gt 0 ] || fail "no units found in rtl/top/gk_slc.v"

stubs="${out}/macro_stubs.v"
: > "${stubs}"
for macro in fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
             fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39; do
    size="${macro#fakeram7_}"
    depth="${size%x*}"
    width="${size#*x}"
    abits=$(awk -v d="${depth}" 'BEGIN { n = 0; while (2 ^ n < d) n++; print n }')
    cat >> "${stubs}" <<EOT
(* blackbox *)
module ${macro} (output [${width}-1:0] rd_out, input [${abits}-1:0] addr_in, input we_in,
                 input [${width}-1:0] wd_in, input clk, input ce_in);
endmodule
EOT
done
for macro in fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64; do
    size="${macro#fakeregfile_}"
    depth="${size%x*}"
    width="${size#*x}"
    abits=$(awk -v d="${depth}" 'BEGIN { n = 0; while (2 ^ n < d) n++; print n }')
    cat >> "${stubs}" <<EOT
(* blackbox *)
module ${macro} (output [${width}-1:0] rdata_out, input [${abits}-1:0] raddr_in, input ren_in,
                 input [${width}-1:0] wdata_in, input [${abits}-1:0] waddr_in, input wen_in,
                 input [${width}-1:0] wmask_in, input rclk, input wclk);
endmodule
EOT
done

# ----------------------------------------------------------------------------
# Synthesis, three units at a time
# ----------------------------------------------------------------------------
run_unit() {
    local build=$1 unit=$2
    local dir="${out}/${build}"
    yosys -l "${dir}/${unit}.log" -q -p "
        read_slang -D SYNTHESIS --top ${unit} -f rtl/gk_slc_${build}.f ${stubs}
        hierarchy -top ${unit}
        synth -flatten -top ${unit}
        tee -q -o ${dir}/${unit}.stat stat
    " > /dev/null 2>&1 || echo "FAIL" > "${dir}/${unit}.stat"
}

pids=()
for build in large small; do
    mkdir -p "${out}/${build}"
    for unit in "${units[@]}"; do
        rm -f "${out}/${build}/${unit}.stat"
        run_unit "${build}" "${unit}" &
        pids+=($!)
        while [ "$(jobs -rp | wc -l)" -ge "${jobs}" ]; do
            sleep 1
        done
    done
done
for pid in "${pids[@]}"; do
    wait "${pid}" || true
done

# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
# Flop bits are the generic single-bit flip-flop and latch cells.
status=0
printf "%-16s %12s %12s %12s %12s %8s\n" "unit" "large cells" "large flops" \
    "small cells" "small flops" "macros"
for unit in "${units[@]}"; do
    line=$(printf "%-16s" "${unit}")
    macros=""
    for build in large small; do
        stat="${out}/${build}/${unit}.stat"
        if [ ! -s "${stat}" ] || grep -q "^FAIL" "${stat}"; then
            line+=$(printf " %12s %12s" "FAIL" "FAIL")
            status=1
            continue
        fi
        read -r cells flops rams < <(awk '
            $2 ~ /^\$_/ && $2 ~ /(DFF|DLATCH|SR_)/ { flops += $1 }
            $2 ~ /^fake(ram|regfile)/ { rams += $1 }
            $2 == "cells" && !seen { cells = $1; seen = 1 }
            END { print cells + 0, flops + 0, rams + 0 }' "${stat}")
        if [ "${cells}" -eq 0 ]; then
            line+=$(printf " %12s %12s" "FAIL" "FAIL")
            status=1
            continue
        fi
        line+=$(printf " %12d %12d" "${cells}" "${flops}")
        [ "${build}" = large ] && macros="${rams}"
    done
    echo "${line} $(printf "%8s" "${macros}")"
done
[ "${status}" -eq 0 ] || fail "a unit did not synthesize or its report was not read, logs in ${out}"

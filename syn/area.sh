#!/usr/bin/env bash
# ============================================================================
# area.sh : cells and flop bits per unit, generic Yosys synthesis
# ============================================================================
# Usage: area.sh [unit ...]
# Each unit instantiated by gk_slc is synthesized alone with Yosys's generic
# cell library, in the builds of AREA_BUILDS (both by default), with the
# RAM wrappers on macros as in the flow and the hierarchy kept. Macros
# count as one cell each and hold no flop bits.
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "${root}"
out="build/area"
jobs="${AREA_JOBS:-2}"
read -ra builds <<< "${AREA_BUILDS:-large small}"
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

# The stubs are written under a temporary name and moved into place, so
# that two runs at once never read a half-written file
stubs="${out}/macro_stubs.v"
: > "${stubs}.$$"
for macro in fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
             fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39; do
    size="${macro#fakeram7_}"
    depth="${size%x*}"
    width="${size#*x}"
    abits=$(awk -v d="${depth}" 'BEGIN { n = 0; while (2 ^ n < d) n++; print n }')
    cat >> "${stubs}.$$" <<EOT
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
    cat >> "${stubs}.$$" <<EOT
(* blackbox *)
module ${macro} (output [${width}-1:0] rdata_out, input [${abits}-1:0] raddr_in, input ren_in,
                 input [${width}-1:0] wdata_in, input [${abits}-1:0] waddr_in, input wen_in,
                 input [${width}-1:0] wmask_in, input rclk, input wclk);
endmodule
EOT
done
mv "${stubs}.$$" "${stubs}"

# ----------------------------------------------------------------------------
# Synthesis, AREA_JOBS units at a time
# ----------------------------------------------------------------------------
# read_slang keeps the hierarchy only when asked, and identical instances
# share one module, so the report counts each module once per instance.
run_unit() {
    local build=$1 unit=$2
    local dir="${out}/${build}"
    yosys -l "${dir}/${unit}.log" -q -p "
        read_slang --keep-hierarchy -D SYNTHESIS --top ${unit} -f rtl/gk_slc_${build}.f ${stubs}
        hierarchy -top ${unit}
        synth -top ${unit}
        tee -q -o ${dir}/${unit}.json stat -json -top ${unit}
    " > /dev/null 2>&1 || rm -f "${dir}/${unit}.json"
}

pids=()
for build in "${builds[@]}"; do
    mkdir -p "${out}/${build}"
    for unit in "${units[@]}"; do
        rm -f "${out}/${build}/${unit}.json"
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
# Tables
# ----------------------------------------------------------------------------
# Flop bits are the generic single-bit flip-flop and latch cells. Below the
# unit table, every unit's child modules are listed two levels deep with
# their cells per instance and in total.
status=0
python3 - "${out}" "${builds[*]}" "${units[@]}" << 'EOT' || status=$?
import json
import os
import re
import sys

out, builds, units = sys.argv[1], sys.argv[2].split(), sys.argv[3:]
FLOP = re.compile(r"^\$_.*(DFF|DLATCH|SR_)")
MACRO = re.compile(r"^fake(ram|regfile)")
DEPTH = 2


def load(build, unit):
    path = os.path.join(out, build, f"{unit}.json")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        modules = json.load(handle)["modules"]
    return {name.lstrip("\\"): info["num_cells_by_type"] for name, info in modules.items()}


def totals(modules, name, memo):
    # Cells, flop bits and macros of one instance, children included
    if name in memo:
        return memo[name]
    cells = flops = macros = 0
    for kind, count in modules[name].items():
        if kind in modules:
            child = totals(modules, kind, memo)
            cells += count * child[0]
            flops += count * child[1]
            macros += count * child[2]
        else:
            cells += count
            flops += count if FLOP.match(kind) else 0
            macros += count if MACRO.match(kind) else 0
    memo[name] = (cells, flops, macros)
    return memo[name]


def short(name):
    return name.split("$")[0]


status = 0
results = {}
for build in builds:
    for unit in units:
        modules = load(build, unit)
        if modules is None or unit not in modules:
            results[build, unit] = None
            status = 1
            continue
        memo = {}
        results[build, unit] = (modules, memo, totals(modules, unit, memo))

header = f"{'unit':16}"
for build in builds:
    header += f" {build + ' cells':>12} {build + ' flops':>12} {build + ' macros':>13}"
print(header)
for unit in units:
    line = f"{unit:16}"
    for build in builds:
        result = results[build, unit]
        if result is None:
            line += f" {'FAIL':>12} {'FAIL':>12} {'FAIL':>13}"
        else:
            cells, flops, macros = result[2]
            line += f" {cells:>12,} {flops:>12,} {macros:>13,}"
    print(line)

for build in builds:
    for unit in units:
        result = results[build, unit]
        if result is None:
            continue
        modules, memo, _ = result
        print(f"\n{unit}, {build} build: instances in one parent, cells per instance, cells in total")

        def walk(name, depth):
            # Instances of one module with the same cells share a row
            rows = {}
            for kind, count in modules[name].items():
                if kind not in modules:
                    continue
                instance = kind.split("$", 1)[1].split(".")[-1] if "$" in kind else kind
                key = (short(kind), instance, totals(modules, kind, memo)[0])
                rows.setdefault(key, [0, kind])[0] += count
            for (module, instance, cells), (count, kind) in sorted(
                    rows.items(), key=lambda row: -row[0][2] * row[1][0]):
                label = "  " * depth + f"{instance} ({module})"
                print(f"  {label:48} {count:>5} {cells:>12,} {count * cells:>12,}")
                if depth < DEPTH:
                    walk(kind, depth + 1)

        own = sum(count for kind, count in modules[unit].items() if kind not in modules)
        print(f"  {unit + ' own logic':48} {1:>5} {own:>12,} {own:>12,}")
        walk(unit, 1)

sys.exit(status)
EOT
[ "${status}" -eq 0 ] || fail "a unit did not synthesize or its report was not read, logs in ${out}"

#!/usr/bin/env bash
# ============================================================================
# pnr_check.sh : every module of the small build in a layout unit
# ============================================================================
# Usage: pnr_check.sh [unit list]
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "${root}"
list="${1:-syn/pnr_units.txt}"
out="build/syn/pnr_check"
mkdir -p "${out}"

fail() {
    echo "pnr check: FAIL: $*"
    exit 1
}

for tool in yosys python3; do
    command -v "${tool}" > /dev/null || fail "${tool} not found"
done
[ -f "${list}" ] || fail "no unit list ${list}"

# ----------------------------------------------------------------------------
# Hierarchy of the small build at 256 sets
# ----------------------------------------------------------------------------
# Yosys names a module after the parameters of its instance, and keeps the
# values in the module, so the defaults are saved before the hierarchy is
# built. The macro models are read as black boxes.
mapfile -t sources < <(grep -v '^[+-]' rtl/gk_slc_units.f)
mapfile -t macros < <(grep /fake dv/unit/lib/asap7/asap7_models.f)
rm -rf "${out}/defaults.json" "${out}/tree.json" "${out}/cells.json" "${out}/design.json" \
    "${out}/instances.txt" "${out}/budgets"
yosys -q -l "${out}/yosys.log" -p "
    read_verilog -sv -D GK_BUILD_SMALL -D GK_PNR_SETS -I rtl/include ${sources[*]}
    read_verilog -sv -lib ${macros[*]}
    design -save modules
    delete p:* t:\$*
    write_json ${out}/defaults.json
    design -load modules
    hierarchy -top gk_slc
    proc
    tee -q -o ${out}/cells.json stat -json
    design -save elaborated
    opt_clean
    opt_dff
    opt_clean
    write_json ${out}/design.json
    design -load elaborated
    delete t:\$* t:\$paramod* %d
    write_json ${out}/tree.json
" > /dev/null 2>&1 || fail "Yosys could not read the small build, see ${out}/yosys.log"

# ----------------------------------------------------------------------------
# Units against the hierarchy
# ----------------------------------------------------------------------------
# A module instance is covered when its module is listed whole, or when it
# sits in a module listed by its children and is itself covered. The
# parameters of every covered instance that differ from the module's
# defaults must be those of its line, and every line must match an
# instance. Logic that a module listed by its children holds itself is
# laid out in no unit, and its cells before mapping are reported. An
# instance of a parameterized child is named $paramod too, and is not
# counted as such logic.
python3 - "${list}" "${out}" << 'EOT'
import json
import sys

units_path, out = sys.argv[1], sys.argv[2]


def load(name):
    with open(f"{out}/{name}.json") as handle:
        return json.load(handle)["modules"]


def number(text):
    if isinstance(text, int):
        return text
    if text and set(text) <= {"0", "1"}:
        value = int(text, 2)
        return value - (1 << 32) if len(text) == 32 and value >> 31 else value
    return text


def values(module):
    return {key: number(value) for key, value in module.get("parameter_default_values", {}).items()}


def base(name):
    return name.split("\\")[1] if name.startswith("$paramod") else name


defaults = {name: values(module) for name, module in load("defaults").items()}
tree = load("tree")
cells = {name.lstrip("\\"): module["num_cells_by_type"] for name, module in load("cells").items()}

units = {}
for line in open(units_path):
    words = line.split()
    if not words or words[0].startswith("#"):
        continue
    if len(words) < 4 or words[3] not in ("whole", "children"):
        print(f"pnr check: FAIL: {units_path}: no layout of whole or children: {line.strip()}")
        sys.exit(1)
    allowed = {}
    if words[1] != "-":
        for pair in words[1].split(","):
            key, _, text = pair.partition("=")
            allowed[key] = {int(value) for value in text.split("/")}
    units[words[0]] = (allowed, words[3])

failures = []
used = set()


instances = []


def walk(name, path, chain):
    for cell, info in tree[name]["cells"].items():
        kind = info["type"]
        if kind not in tree or tree[kind].get("attributes", {}).get("blackbox"):
            continue
        module, where = base(kind), f"{path}.{cell.lstrip(chr(92))}"
        given = values(tree[kind])
        shown = ",".join(f"{key}={value}" for key, value in sorted(given.items())
                         if defaults[module].get(key) != value) or "-"
        if module not in units:
            failures.append(f"{module} ({where}, parameters {shown}) lies in no listed unit")
            continue
        used.add(module)
        allowed, layout = units[module]
        if any(given.get(key) not in allowed.get(key, {defaults[module].get(key)}) for key in set(given) | set(allowed)):
            failures.append(f"{module} ({where}) has the parameters {shown}")
        if layout == "children":
            own = sum(count for kind_name, count in cells[kind].items()
                      if kind_name.startswith("$") and not kind_name.startswith("$paramod"))
            if own:
                print(f"pnr check: {module} ({where}) keeps {own} cells of its own outside its children")
            walk(kind, where, f"{chain}/{cell}")
        else:
            print(f"pnr check: {where} in {module}, whole")
            listed = [key for key, choices in allowed.items() if len(choices) > 1]
            run = module + "".join(f"_{key}{given.get(key)}" for key in sorted(listed))
            instances.append(f"{run} {chain}/{cell}")


walk("gk_slc", "gk_slc", "gk_slc")
with open(f"{out}/instances.txt", "w") as handle:
    handle.write("\n".join(instances) + "\n")
failures += [f"{module} is listed but not in the small build" for module in units if module not in used]
for failure in failures:
    print(f"pnr check: FAIL: {failure}")
if failures:
    sys.exit(1)
EOT

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# The ports of each unit that connect straight to a register elsewhere in
# the block take the registered port delays of syn/constraints.sdc.
mkdir -p "${out}/budgets"
python3 syn/port_budget.py "${out}/design.json" "${out}/instances.txt" "${out}/budgets" ||
    fail "port budgets could not be computed"
for run in $(python3 syn/pnr_summary.py --units "${list}" --runs | awk '{ print $1 }'); do
    [ -s "${out}/budgets/${run}.tcl" ] || fail "no port budget for ${run}"
done
echo "pnr check: PASS: every module of the small build lies in a unit of ${list}"

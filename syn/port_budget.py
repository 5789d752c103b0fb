#!/usr/bin/env python3
# ============================================================================
# port_budget.py : registered port bits of each layout unit
# ============================================================================
"""Usage: port_budget.py <design json> <instance list> <budget folder>

The design is the small build after proc and opt_dff, with the hierarchy
kept. Each line of the instance list names a layout run and one instance
of it, as the cell names from the top joined by slashes
(gk_slc/g_bank[0].u_bank/u_front). An input bit of an instance
is registered when, in the block, a flop, a clocked RAM read port or
another module's registered output drives it with no logic between. An
output bit is registered when every load in the block is the data,
enable or reset pin of a flop, a RAM write or clocked read port, or a
macro input, with no logic between. A bit is written to the run's budget
file only when it is registered in every instance of the run.
"""
import json
import sys
from functools import lru_cache

FLOPS = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe", "$aldff", "$aldffe",
         "$dffsr", "$dffsre"}
FLOP_ENDS = {"D", "EN", "SRST", "ARST", "AD", "ALOAD", "CLR", "SET"}

design_path, instance_path, budget_dir = sys.argv[1:4]
with open(design_path) as handle:
    modules = json.load(handle)["modules"]


def blackbox(kind):
    return kind in modules and modules[kind].get("attributes", {}).get("blackbox")


def port_direction(kind, port):
    return modules[kind]["ports"][port]["direction"]


# ----------------------------------------------------------------------------
# Drivers and loads of every bit, per module
# ----------------------------------------------------------------------------
@lru_cache(maxsize=None)
def netlist(name):
    module = modules[name]
    drivers, loads = {}, {}

    def drive(bit, what):
        if isinstance(bit, int):
            drivers[bit] = what

    def load(bit, what):
        if isinstance(bit, int):
            loads.setdefault(bit, []).append(what)

    for port, info in module["ports"].items():
        for index, bit in enumerate(info["bits"]):
            if info["direction"] == "input":
                drive(bit, ("port", port, index))
            else:
                load(bit, ("port", port, index))
    for cell, info in module["cells"].items():
        kind = info["type"]
        for pin, bits in info["connections"].items():
            if kind in modules and not blackbox(kind):
                out = port_direction(kind, pin) == "output"
                for index, bit in enumerate(bits):
                    (drive if out else load)(bit, ("child", cell, pin, index))
            elif blackbox(kind):
                out = port_direction(kind, pin) == "output"
                for bit in bits:
                    (drive if out else load)(bit, ("logic",) if out else ("end",))
            elif kind in FLOPS:
                for bit in bits:
                    if pin == "Q":
                        drive(bit, ("reg",))
                    elif pin != "CLK":
                        load(bit, ("end",) if pin in FLOP_ENDS else ("logic",))
            elif kind.startswith("$memwr"):
                for bit in bits:
                    if pin != "CLK":
                        load(bit, ("end",))
            elif kind.startswith("$memrd"):
                clocked = int(str(info["parameters"].get("CLK_ENABLE", "0")), 2) != 0
                for bit in bits:
                    if pin == "DATA":
                        drive(bit, ("reg",) if clocked else ("logic",))
                    elif pin != "CLK":
                        load(bit, ("end",) if clocked else ("logic",))
            else:
                out = info.get("port_directions", {}).get(pin) == "output"
                for bit in bits:
                    (drive if out else load)(bit, ("logic",))
    return drivers, loads


def cell_type(module, cell):
    return modules[module]["cells"][cell]["type"]


# ----------------------------------------------------------------------------
# Registered bits inside one module
# ----------------------------------------------------------------------------
@lru_cache(maxsize=None)
def output_from_register(module, port, index):
    bit = modules[module]["ports"][port]["bits"][index]
    if not isinstance(bit, int):
        return False
    what = netlist(module)[0].get(bit, ("logic",))
    if what[0] == "reg":
        return True
    if what[0] == "child":
        return output_from_register(cell_type(module, what[1]), what[2], what[3])
    return False


@lru_cache(maxsize=None)
def input_to_register(module, port, index):
    bit = modules[module]["ports"][port]["bits"][index]
    if not isinstance(bit, int):
        return False
    found = netlist(module)[1].get(bit, [])
    return bool(found) and all(ends_in_register(module, what) for what in found)


def ends_in_register(module, what):
    if what[0] == "end":
        return True
    if what[0] == "child":
        return input_to_register(cell_type(module, what[1]), what[2], what[3])
    return False


# ----------------------------------------------------------------------------
# Registered bits of an instance in the block
# ----------------------------------------------------------------------------
def resolve(path):
    chain = path.split("/")
    module = chain[0]
    for cell in chain[1:]:
        module = modules[module]["cells"][cell]["type"]
    return chain


def input_registered(chain, port, index):
    if len(chain) == 1:
        return False
    parent = parent_module(chain)
    bits = modules[parent]["cells"][chain[-1]]["connections"].get(port, [])
    bit = bits[index] if index < len(bits) else None
    if not isinstance(bit, int):
        return False
    what = netlist(parent)[0].get(bit, ("logic",))
    if what[0] == "reg":
        return True
    if what[0] == "child":
        return output_from_register(cell_type(parent, what[1]), what[2], what[3])
    if what[0] == "port":
        return input_registered(chain[:-1], what[1], what[2])
    return False


def output_registered(chain, port, index):
    if len(chain) == 1:
        return False
    parent = parent_module(chain)
    bits = modules[parent]["cells"][chain[-1]]["connections"].get(port, [])
    bit = bits[index] if index < len(bits) else None
    if not isinstance(bit, int):
        return False
    found = [what for what in netlist(parent)[1].get(bit, [])
             if what[:3] != ("child", chain[-1], port)]
    if not found:
        return False
    for what in found:
        if what[0] == "port":
            if not output_registered(chain[:-1], what[1], what[2]):
                return False
        elif not ends_in_register(parent, what):
            return False
    return True


def parent_module(chain):
    return instance_module(chain[:-1])


def instance_module(chain):
    module = chain[0]
    for cell in chain[1:]:
        module = modules[module]["cells"][cell]["type"]
    return module


def port_bits(module):
    for port, info in modules[module]["ports"].items():
        if port in ("clk", "rst_n"):
            continue
        width = len(info["bits"])
        net = modules[module]["netnames"].get(port, {})
        offset, upto = net.get("offset", 0), net.get("upto", 0)
        for index in range(width):
            number = offset + (width - 1 - index if upto else index)
            names = [f"{port}[{number}]"] + ([port] if width == 1 else [])
            yield port, index, info["direction"], names


# ----------------------------------------------------------------------------
# Budget files
# ----------------------------------------------------------------------------
runs = {}
with open(instance_path) as handle:
    for line in handle:
        run, path = line.split()
        runs.setdefault(run, []).append(path)

for run, paths in sorted(runs.items()):
    chains = [resolve(path) for path in paths]
    module = instance_module(chains[0])
    inputs, outputs = [], []
    for port, index, direction, names in port_bits(module):
        check = input_registered if direction == "input" else output_registered
        if all(check(chain, port, index) for chain in chains):
            (inputs if direction == "input" else outputs).extend(names)
    with open(f"{budget_dir}/{run}.tcl", "w") as handle:
        handle.write(f"# registered port bits of {run} in {len(paths)} instance(s)\n")
        handle.write("set gk_registered_inputs {" + " ".join(inputs) + "}\n")
        handle.write("set gk_registered_outputs {" + " ".join(outputs) + "}\n")
    print(f"pnr check: {run}: {len(inputs)} registered input bits, {len(outputs)} registered output bits")

#!/usr/bin/env python3
# ============================================================================
# pnr_summary.py : one table row per laid-out unit
# ============================================================================
import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
NUMBER = r"-?(?:\d+(?:\.\d*)?|inf|INF)"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
PATH_SECTIONS = {f"{check}, {corner} corner" for corner in CORNERS for check in CHECKS}
SECTIONS = {"stage", "cells", "slack (ps)", "routing", "end"} | PATH_SECTIONS

CELL_FIELDS = {
    "standard cells": "cells",
    "standard cell area (um2)": "area",
    "macros": "macros",
    "macro area (um2)": "macro_area",
    "core area (um2)": "core_area",
    "utilization (%)": "utilization",
}
ROUTE_FIELDS = {
    "signal nets": "nets",
    "routed nets": "routed",
    "unrouted nets": "unrouted",
    "router DRC violations": "drc",
}


class ReportError(Exception):
    pass


def read_units(path):
    # One layout run per unit laid out whole, and per value of a value list
    runs = []
    for line in pathlib.Path(path).read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if len(words) < 4 or words[3] not in ("whole", "children"):
            raise ReportError(f"{path}: unit line without parameters, utilization and layout: {line}")
        if words[3] == "children":
            continue
        unit, params, util = words[:3]
        pairs = [] if params == "-" else params.split(",")
        lists = [pair for pair in pairs if "/" in pair]
        if len(lists) > 1:
            raise ReportError(f"{path}: more than one value list: {line}")
        if not lists:
            runs.append((unit, unit, params, util))
            continue
        name, values = lists[0].split("=")
        for value in values.split("/"):
            chosen = ",".join(f"{name}={value}" if pair == lists[0] else pair for pair in pairs)
            runs.append((f"{unit}_{name}{value}", unit, chosen, util))
    return runs


def parse_report(path):
    if not path.is_file():
        raise ReportError(f"no report {path}")
    values = {}
    section = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        where = f"{path}:{number}"
        text = line.strip()
        if text.startswith("== "):
            section = text[3:]
            if section not in SECTIONS:
                raise ReportError(f"{where}: unknown section {section}")
            values.setdefault("sections", set()).add(section)
            continue
        if not text or section is None:
            if text:
                raise ReportError(f"{where}: line outside a section: {text}")
            continue

        if section == "stage":
            match = (re.fullmatch(r"(stage|parasitics|port reference)\s+(.+)", text)
                     or re.fullmatch(r"(reference clock|register clocks) \(ps\)\s+("
                                     + NUMBER + r" to " + NUMBER + r")", text))
            if not match:
                raise ReportError(f"{where}: unparsed line: {text}")
            values[match.group(1)] = match.group(2)
        elif section in ("cells", "routing"):
            fields = CELL_FIELDS if section == "cells" else ROUTE_FIELDS
            match = re.fullmatch(r"(.+?)\s+(" + NUMBER + r"|none)", text)
            if not match or match.group(1) not in fields:
                raise ReportError(f"{where}: unparsed line: {text}")
            values[fields[match.group(1)]] = match.group(2)
        elif section == "slack (ps)":
            words = text.split()
            if words == ["corner", "check", "wns", "tns"]:
                continue
            if (len(words) != 4 or words[0] not in CORNERS or words[1] not in CHECKS
                    or not all(re.fullmatch(NUMBER, word) for word in words[2:])):
                raise ReportError(f"{where}: unparsed line: {text}")
            values[(words[0], words[1], "wns")] = float(words[2])
            values[(words[0], words[1], "tns")] = float(words[3])
        elif section in PATH_SECTIONS:
            if not (text.startswith("Startpoint") or set(text) == {"-"}
                    or text == "No paths found."
                    or re.search(r"\s" + NUMBER + r"$", text)):
                raise ReportError(f"{where}: unparsed line: {text}")
        else:
            raise ReportError(f"{where}: unparsed line: {text}")

    missing = {"stage", "cells", "slack (ps)", "end"} | PATH_SECTIONS
    if values.get("stage") in ("route", "finish"):
        missing.add("routing")
    missing -= values.get("sections", set())
    if missing:
        raise ReportError(f"{path}: sections missing: {', '.join(sorted(missing))}")
    for name in ("stage", "parasitics", "port reference", "reference clock", "register clocks"):
        if name not in values:
            raise ReportError(f"{path}: no {name} line")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check, "wns") not in values:
                raise ReportError(f"{path}: no {check} slack at {corner}")
    for name in list(CELL_FIELDS.values()) + (list(ROUTE_FIELDS.values()) if "routing" in values["sections"] else []):
        if name not in values:
            raise ReportError(f"{path}: no {name} figure")
    return values


def slack(value):
    return "inf" if abs(value) > 1e20 else f"{value:.1f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default=ROOT / "syn" / "pnr_units.txt")
    parser.add_argument("--build", default=ROOT / "build" / "syn" / "small_pnr")
    parser.add_argument("--runs", action="store_true",
                        help="print the layout runs (name, unit, parameters, utilization) and stop")
    args = parser.parse_args()

    try:
        runs = read_units(args.units)
    except (OSError, ReportError) as error:
        print(f"pnr summary: FAIL: {error}")
        return 1
    if not runs:
        print(f"pnr summary: FAIL: no units in {args.units}")
        return 1
    if args.runs:
        for run in runs:
            print(" ".join(run))
        return 0
    units = [run[0] for run in runs]

    columns = ["unit", "stage", "cells", "area um2", "util %", "macros"]
    for corner in CORNERS:
        for check in CHECKS:
            columns += [f"{corner} {check} wns", f"{corner} {check} tns"]
    columns += ["nets", "unrouted", "drc", "result"]
    rows = []
    failures = []

    for unit in units:
        report = pathlib.Path(args.build) / unit / "pnr_report.txt"
        try:
            values = parse_report(report)
        except (OSError, ReportError) as error:
            failures.append(f"{unit}: {error}")
            rows.append([unit] + ["-"] * (len(columns) - 2) + ["FAIL"])
            continue

        row = [unit, values["stage"], values["cells"], values["area"],
               values["utilization"], values["macros"]]
        negative = False
        for corner in CORNERS:
            for check in CHECKS:
                wns = values[(corner, check, "wns")]
                tns = values[(corner, check, "tns")]
                negative |= wns < 0 or tns < 0
                row += [slack(wns), slack(tns)]
        routed = "routing" in values["sections"]
        row += [values.get("nets", "-"), values.get("unrouted", "-"), values.get("drc", "-")]

        reasons = []
        if values["stage"] != "finish":
            reasons.append(f"stopped at {values['stage']}")
        if negative:
            reasons.append("negative slack")
        if routed and values["unrouted"] != "0":
            reasons.append(f"{values['unrouted']} unrouted nets")
        if routed and values["drc"] != "0":
            reasons.append(f"{values['drc']} router DRC violations")
        if reasons:
            failures.append(f"{unit}: {', '.join(reasons)}")
        row.append("FAIL" if reasons else "PASS")
        rows.append(row)

    widths = [max(len(str(row[index])) for row in rows + [columns]) for index in range(len(columns))]
    for row in [columns] + rows:
        print("  ".join(str(cell).rjust(width) if index else str(cell).ljust(width)
                        for index, (cell, width) in enumerate(zip(row, widths))))

    for failure in failures:
        print(f"pnr summary: FAIL: {failure}")
    if failures:
        return 1
    print(f"pnr summary: PASS: {len(rows)} units")
    return 0


if __name__ == "__main__":
    sys.exit(main())

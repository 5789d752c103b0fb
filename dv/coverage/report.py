#!/usr/bin/env python3
# ============================================================================
# report.py : merged RTL coverage and cover points against targets
# ============================================================================
import argparse
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
LEAST_COVERED = 20

# Decision arms in Verilator 5.052 data: an if without else and a ternary
# are branch points, and the arms of an if with an else and of a case are
# line points named by their keyword.
ARM_COMMENTS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}

HERE = os.path.dirname(os.path.abspath(__file__))


def fail(message):
    print(f"coverage: FAIL {message}")
    sys.exit(1)


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def parse_point(line):
    # C '<key-value pairs split by \001 and \002>' count
    if not line.startswith("C '"):
        return None
    end = line.rindex("'")
    fields = {}
    for item in line[3:end].split("\001"):
        if item:
            key, _, value = item.partition("\002")
            fields[key] = value
    return fields, int(line[end + 1:].strip())


def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            fail(f"{path} is not a coverage data file")
        for number, line in enumerate(handle, 2):
            line = line.rstrip("\n")
            if not line:
                continue
            point = parse_point(line)
            if point is None:
                fail(f"{path}:{number} cannot be parsed")
            points.append(point)
    return points


def read_info(path):
    lines = collections.defaultdict(dict)
    source = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if line.startswith("SF:"):
                source = os.path.normpath(line[3:])
            elif line.startswith("DA:"):
                if source is None:
                    fail(f"{path}:{number} DA line outside a source record")
                line_no, count = line[3:].split(",")[:2]
                lines[source][int(line_no)] = max(lines[source].get(int(line_no), 0), int(count))
            elif line == "end_of_record":
                source = None
            elif line.startswith(("BRDA:", "BRF:", "BRH:", "LF:", "LH:", "FN", "TN:")):
                continue
            elif line:
                fail(f"{path}:{number} cannot be parsed: {line}")
    return lines


def read_exclusions(path, root):
    # path <tab> line text or * <tab> reason
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            parts = line.rstrip("\n").split("\t")
            parts = [part for part in parts if part]
            if len(parts) != 3:
                fail(f"{path}:{number} needs a path, a line text, a line range or *, and a reason")
            pattern, text, reason = parts
            files = [os.path.relpath(name, root) for name in glob.glob(os.path.join(root, pattern))]
            if not files:
                fail(f"{path}:{number} matches no file: {pattern}")
            excluded = {}
            span = re.fullmatch(r"(\d+)-(\d+)", text)
            for name in files:
                if text == "*":
                    excluded[name] = None
                    continue
                if span:
                    excluded[name] = set(range(int(span.group(1)), int(span.group(2)) + 1))
                    continue
                with open(os.path.join(root, name)) as source:
                    content = [line.strip() for line in source]
                found = set()
                for index, line in enumerate(content, 1):
                    if line != text.strip():
                        continue
                    found.add(index)
                    # A function header takes its body with it
                    if line.startswith("function"):
                        end = index
                        while end < len(content) and not content[end - 1].startswith("endfunction"):
                            end += 1
                        found.update(range(index, end + 1))
                if found:
                    excluded[name] = found
            if not excluded:
                fail(f"{path}:{number} matches no line: {text}")
            rules.append((excluded, reason))
    return rules


def read_unhit(path):
    # cover point name <tab> reason
    known = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            parts = [part for part in line.rstrip("\n").split("\t") if part]
            if len(parts) != 2:
                fail(f"{path}:{number} needs a cover point name and a reason")
            known[parts[0]] = parts[1]
    return known


def check_build_exclusions(path, rules):
    # Every counter switched off at build time must be listed with its reason
    listed = set()
    for excluded, _ in rules:
        for name, lines in excluded.items():
            listed.add((name, None if lines is None else (min(lines), max(lines))))
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            found = re.match(r'\s*coverage_off\s+-file\s+"([^"]+)"(?:\s+-lines\s+(\d+)-(\d+))?', line)
            if not found or found.group(1).startswith("dv/"):
                continue
            span = None if found.group(2) is None else (int(found.group(2)), int(found.group(3)))
            names = {name for name, _ in listed if fnmatch.fnmatch(name, found.group(1))}
            if not names or any((name, span) not in listed for name in names):
                fail(f"{path}:{number} is not listed in exclusions.txt")


def is_excluded(rules, source, line):
    for excluded, _ in rules:
        if source in excluded and (excluded[source] is None or line in excluded[source]):
            return True
    return False


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    args = parser.parse_args()
    root = os.path.normpath(os.path.join(HERE, "..", ".."))
    os.chdir(root)
    out = os.path.join(args.build, "coverage")
    os.makedirs(out, exist_ok=True)

    data = sorted(glob.glob(os.path.join(args.build, "dv", "logs", "*.dat")))
    if not data:
        fail("no coverage data files in the top-level run logs")
    results = glob.glob(os.path.join(args.build, "dv", "logs", "*.result"))
    missing = sorted(os.path.basename(name)[:-7] for name in results
                     if not os.path.exists(name[:-7] + ".dat"))

    # Merge with verilator_coverage
    merged = os.path.join(out, "merged.dat")
    info = os.path.join(out, "merged.info")
    for command in (["verilator_coverage", "--write", merged] + data,
                    ["verilator_coverage", "--write-info", info, merged]):
        try:
            subprocess.run(command, check=True, stdout=subprocess.DEVNULL)
        except (OSError, subprocess.CalledProcessError) as error:
            fail(f"verilator_coverage: {error}")

    rules = read_exclusions(os.path.join(HERE, "exclusions.txt"), root)
    check_build_exclusions(os.path.join(HERE, "coverage.vlt"), rules)

    # Lines per source file
    line_hits = collections.defaultdict(lambda: [0, 0])
    line_misses = collections.defaultdict(list)
    for source, counts in read_info(info).items():
        if not source.startswith("rtl/"):
            continue
        for line_no, count in counts.items():
            if is_excluded(rules, source, line_no):
                continue
            line_hits[source][1] += 1
            if count > 0:
                line_hits[source][0] += 1
            else:
                line_misses[source].append(line_no)

    # Decision arms, merged over instances and builds
    arms = {}
    bins = {}
    for fields, count in read_points(merged):
        kind = fields.get("t", "")
        if kind == "covergroup":
            name = fields.get("h", "")
            bins[name] = bins.get(name, 0) + count
            continue
        source = os.path.normpath(fields.get("f", ""))
        if not source.startswith("rtl/") or fields.get("o") not in ARM_COMMENTS:
            continue
        line_no = int(fields.get("l", "0"))
        if is_excluded(rules, source, line_no):
            continue
        key = (source, line_no, fields.get("n", ""), fields.get("o"))
        arms[key] = arms.get(key, 0) + count
    branch_hits = collections.defaultdict(lambda: [0, 0])
    for (source, _, _, _), count in arms.items():
        branch_hits[source][1] += 1
        if count > 0:
            branch_hits[source][0] += 1

    if not line_hits or not arms:
        fail("no RTL line or branch points in the merged data")
    if not bins:
        fail("no cover points in the merged data")

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    lines_total = [sum(v[0] for v in line_hits.values()), sum(v[1] for v in line_hits.values())]
    branch_total = [sum(v[0] for v in branch_hits.values()),
                    sum(v[1] for v in branch_hits.values())]
    missed_bins = sorted(name for name, count in bins.items() if count == 0)

    report = []
    report.append(f"runs with coverage data: {len(data)}")
    for name in missing:
        report.append(f"run without coverage data (stopped before the end): {name}")
    report.append("")
    report.append(f"{'file':40} {'lines':>15} {'':>7} {'branches':>15} {'':>7}")
    files = sorted(set(line_hits) | set(branch_hits),
                   key=lambda name: (percent(line_hits[name]), percent(branch_hits[name])))
    for name in files:
        lines_pair = line_hits[name]
        branch_pair = branch_hits[name]
        report.append(f"{name:40} {lines_pair[0]:>7}/{lines_pair[1]:<7} {percent(lines_pair):6.1f}% "
                      f"{branch_pair[0]:>7}/{branch_pair[1]:<7} {percent(branch_pair):6.1f}%")
    report.append("")
    uncovered = sorted((source, line_no, "line") for source, counts in line_misses.items()
                       for line_no in counts)
    uncovered += sorted((source, line_no, f"arm {comment}")
                        for (source, line_no, _, comment), count in arms.items() if count == 0)
    for source, line_no, what in sorted(uncovered):
        with open(source) as handle:
            text = handle.read().split("\n")[line_no - 1].strip()
        report.append(f"not covered {source}:{line_no} {what}: {text}")
    report.append("")
    for name in sorted(bins):
        report.append(f"cover point {name}: {bins[name]}")
    with open(os.path.join(out, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")

    # Summary
    print(f"coverage: {len(data)} runs merged, {len(missing)} without data, report in "
          f"{os.path.join(out, 'report.txt')}")
    print(f"coverage: least covered files by lines")
    for name in files[:LEAST_COVERED]:
        print(f"  {name:40} lines {percent(line_hits[name]):5.1f}%  "
              f"branches {percent(branch_hits[name]):5.1f}%")
    status = 0
    for label, pair, target in (("lines", lines_total, LINE_TARGET),
                                ("branches", branch_total, BRANCH_TARGET)):
        verdict = "PASS" if percent(pair) >= target else "FAIL"
        status |= verdict == "FAIL"
        print(f"coverage: {verdict} RTL {label} {percent(pair):.1f}% ({pair[0]} of {pair[1]}), "
              f"target {target:.0f}%")
    known = read_unhit(os.path.join(HERE, "unhit.txt"))
    for name in missed_bins:
        if name in known:
            print(f"coverage: cover point not hit, listed: {name}: {known[name]}")
        else:
            print(f"coverage: cover point not hit: {name}")
    for name in sorted(known):
        if name not in bins:
            fail(f"unhit.txt names no cover point of the merged data: {name}")
        if bins[name] > 0:
            print(f"coverage: listed cover point is now hit: {name}")
    unlisted = [name for name in missed_bins if name not in known]
    verdict = "PASS" if not unlisted else "FAIL"
    status |= bool(unlisted)
    print(f"coverage: {verdict} cover points {len(bins) - len(missed_bins)} of {len(bins)} hit, "
          f"{len(missed_bins) - len(unlisted)} not hit and listed")
    sys.exit(1 if status else 0)


if __name__ == "__main__":
    main()

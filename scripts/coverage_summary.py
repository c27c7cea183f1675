#!/usr/bin/env python3
"""Line and branch coverage of the RTL per file from merged Verilator coverage data."""
import argparse
import collections
import fnmatch
import glob
import os
import re
import sys


def read_points(path):
    """Coverage points of a Verilator .dat file as (fields, count), keyed by source position."""
    points = collections.Counter()
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, count = line[3:].rsplit("'", 1)
            fields = {}
            for item in body.split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            # The same source line in several instances counts once, hit if any instance hits it
            key = (fields.get("f"), int(fields.get("l", 0)), fields.get("n"), fields.get("t"),
                   fields.get("o"), fields.get("S", fields.get("l")))
            points[key] += int(count)
    return points


def read_waivers(path):
    waivers = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r'(\S+)\s+(\*|"[^"]+")\s+(\S.*)', text)
            if not match:
                sys.exit(f"{path}:{number}: expected: file pattern, * or \"source text\", reason")
            pattern, selector, reason = match.groups()
            waivers.append({"where": f"{path}:{number}", "files": pattern,
                            "text": None if selector == "*" else selector[1:-1],
                            "reason": reason, "used": 0})
    return waivers


def span_lines(span):
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def waiver_of(waivers, sources, file_name, line):
    for waiver in waivers:
        if not fnmatch.fnmatch(file_name, waiver["files"]):
            continue
        if waiver["text"] is None:
            return waiver
        source = sources.setdefault(file_name, open(file_name).read().splitlines())
        if line <= len(source) and waiver["text"] in source[line - 1]:
            return waiver
    return None


def read_cover_counts(log_folder):
    counts = collections.Counter()
    for path in glob.glob(os.path.join(log_folder, "*.log")):
        with open(path, errors="replace") as handle:
            for line in handle:
                match = re.match(r"COVER (.+): (\d+)$", line.strip())
                if match:
                    counts[match.group(1)] += int(match.group(2))
    return counts


def early_returns(pattern):
    """Positions of return statements that do not end their function. Verilator 5.052 places the
    counter of a branch that ends in return behind the return, so such a branch never counts, and
    it counts the lines after the branch even in calls that returned early."""
    found = []
    for path in sorted(glob.glob(pattern)):
        if not path.endswith((".sv", ".svh", ".v")):
            continue
        lines = [line.split("//", 1)[0].strip() for line in open(path, errors="replace")]
        in_function = False
        for index, text in enumerate(lines):
            if re.match(r"(\w+\s+)*function\b", text):
                in_function = True
            elif text.startswith("endfunction"):
                in_function = False
            elif in_function and re.search(r"(^|[\s:;)])return\b", text):
                end = index
                while end < len(lines) and ";" not in lines[end]:
                    end += 1
                after = end + 1
                while after < len(lines) and not lines[after]:
                    after += 1
                if after >= len(lines) or not lines[after].startswith("endfunction"):
                    found.append(f"{path}:{index + 1}")
    return found


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--rtl", default="rtl/*", help="files counted")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--logs", help="test logs with COVER lines")
    parser.add_argument("--cover-points", help="cover point names that must be hit")
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--report-only", type=int, default=0)
    parser.add_argument("--missed", help="file to list the lines and branches not covered")
    args = parser.parse_args()

    if not os.path.exists(args.data):
        sys.exit("no coverage data at " + args.data)
    points = read_points(args.data)
    waivers = read_waivers(args.waivers)
    sources = {}

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    waived = collections.Counter()
    for (file_name, line, column, kind, name, span), count in points.items():
        if not file_name or not fnmatch.fnmatch(file_name, args.rtl):
            continue
        waiver = waiver_of(waivers, sources, file_name, line)
        if waiver:
            waiver["used"] += 1
            waived[file_name] += 1
            continue
        if kind == "line":
            for number in span_lines(span):
                lines[file_name][number] = lines[file_name].get(number, 0) or count
        elif kind == "branch":
            branches[file_name][(line, column, name)] = count
    if not lines:
        sys.exit("the coverage data holds no RTL line")

    print(f"{'file':32s} {'lines':>15s} {'branches':>15s} waived points")
    totals = [0, 0, 0, 0]
    for file_name in sorted(set(lines) | set(branches)):
        line_hit = sum(1 for count in lines[file_name].values() if count)
        branch_hit = sum(1 for count in branches[file_name].values() if count)
        line_all, branch_all = len(lines[file_name]), len(branches[file_name])
        totals = [totals[0] + line_hit, totals[1] + line_all, totals[2] + branch_hit, totals[3] + branch_all]
        print(f"{file_name:32s} {line_hit:5d}/{line_all:<5d}{percent(line_hit, line_all):4.0f}% "
              f"{branch_hit:5d}/{branch_all:<5d}{percent(branch_hit, branch_all):4.0f}% {waived[file_name]:6d}")
    if args.missed:
        with open(args.missed, "w") as handle:
            for file_name in sorted(lines):
                for number in sorted(number for number, count in lines[file_name].items() if not count):
                    handle.write(f"{file_name}:{number}: line\n")
            for file_name in sorted(branches):
                for line, column, name in sorted(key for key, count in branches[file_name].items() if not count):
                    handle.write(f"{file_name}:{line}: {name} branch (column {column})\n")
        print("lines and branches not covered are listed in " + args.missed)
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"MEASURED line coverage of the RTL {line_total:.1f}% ({totals[0]} of {totals[1]}), "
          f"target {args.target:.0f}%")
    print(f"MEASURED branch coverage of the RTL {branch_total:.1f}% ({totals[2]} of {totals[3]}), "
          f"target {args.target:.0f}%")

    failures = []
    for waiver in waivers:
        if not waiver["used"]:
            failures.append(f"waiver at {waiver['where']} matches no coverage point")
    for place in early_returns(args.rtl):
        failures.append(f"{place}: return before the end of a function, whose branches Verilator "
                        "does not count")
    if line_total < args.target:
        failures.append("line coverage below the target")
    if branch_total < args.target:
        failures.append("branch coverage below the target")

    if args.cover_points:
        counts = read_cover_counts(args.logs)
        if not counts:
            failures.append("no COVER line in the test logs")
        with open(args.cover_points) as handle:
            names = [line.strip() for line in handle if line.strip() and not line.startswith("#")]
        for name in names:
            print(f"COVER {name}: {counts[name]}")
            if counts[name] == 0:
                failures.append(f"cover point not hit: {name}")

    for failure in failures:
        print("UNMET " + failure)
    if failures and not args.report_only:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

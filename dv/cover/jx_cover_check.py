#!/usr/bin/env python3
# ============================================================================
# jx_cover_check.py : line, branch and cover point figures against target
# ============================================================================

import argparse
import collections
import glob
import os
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    points = []
    with open(path) as handle:
        for text in handle:
            match = POINT.match(text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def line_span(point):
    span = point.get("S", point["l"])
    lines = set()
    for part in span.split(","):
        low, _, high = part.partition("-")
        if low.isdigit():
            lines.update(range(int(low), int(high or low) + 1))
    return lines or {int(point["l"])}


def function_lines(source, name):
    """First and last line of a function, found by its name."""
    if not os.path.exists(source):
        return None
    first = None
    with open(source) as handle:
        for number, text in enumerate(handle, 1):
            if first is None and re.match(r"\s*function\b.*\b%s\s*[;(]" % re.escape(name), text):
                first = number
            elif first is not None and re.match(r"\s*endfunction\b", text):
                return first, number
    return None


def entries(path):
    """Line number and the first three fields of every entry of a list."""
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if text and not text.startswith("#"):
                yield number, text.split(None, 2)


def read_exclusions(path):
    """Each rule is a file, a line range or function:NAME, and a reason."""
    rules = []
    for number, parts in entries(path):
        if len(parts) < 3:
            sys.exit("%s:%d: an exclusion needs a file, a line range or function and a reason" %
                     (path, number))
        if parts[1].startswith("function:"):
            span = function_lines(parts[0], parts[1][len("function:"):])
            if span is None:
                sys.exit("%s:%d: %s not found in %s" % (path, number, parts[1], parts[0]))
            low, high = span
        else:
            low, _, high = parts[1].partition("-")
            low, high = int(low), int(high or low)
        rules.append((parts[0], low, high, parts[2]))
    return rules


def read_known(path):
    """Cover points and runs that are missed for a reason given in the file."""
    known = {"point": {}, "run": {}}
    if not path:
        return known
    for number, parts in entries(path):
        if len(parts) < 3 or parts[0] not in known:
            sys.exit("%s:%d: a known gap needs point or run, a name and a reason" % (path, number))
        known[parts[0]][parts[1]] = parts[2]
    return known


def excluded(rules, source, line):
    return any(source == r[0] and r[1] <= line <= r[2] for r in rules)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True, help="folder of per-run coverage files")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--points", required=True, help="file that holds the cover properties")
    parser.add_argument("--results", help="PASS or FAIL per run")
    parser.add_argument("--known", help="cover points and runs missed for a known reason")
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    known = read_known(args.known)

    rules = read_exclusions(args.exclude)
    files = sorted(glob.glob(os.path.join(args.runs, "*.dat")))
    if not files:
        sys.exit("no coverage data in %s" % args.runs)

    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    dropped = collections.defaultdict(set)
    cover_hits = collections.defaultdict(int)
    cover_runs = collections.defaultdict(set)
    point_file = os.path.basename(args.points)

    # A point is named by file, line, column and kind, so the instances of
    # a module and the runs of every build count as one point.
    for path in files:
        run = re.sub(r"_(\d+|run)$", "", os.path.basename(path)[:-4])
        for point in read_points(path):
            source = point.get("f", "")
            if point.get("t") == "user" and os.path.basename(source) == point_file:
                cover_hits[point["o"]] += point["count"]
                if point["count"]:
                    cover_runs[point["o"]].add(run)
                continue
            if not re.match(r"^rtl/[^/]+\.v$", source) or point.get("t") not in ("line", "branch"):
                continue
            if excluded(rules, source, int(point["l"])):
                dropped[source].add(int(point["l"]))
                continue
            if point["t"] == "branch" or point.get("o") != "block":
                arm = (source, int(point["l"]), point.get("n", ""), point.get("o", ""))
                branches[arm] = max(branches[arm], point["count"])
            if "S" in point:
                for number in line_span(point):
                    lines[(source, number)] = max(lines[(source, number)], point["count"])

    # Per-file table
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), count in lines.items():
        table[source][0] += 1
        table[source][1] += count > 0
    for (source, *_), count in branches.items():
        table[source][2] += 1
        table[source][3] += count > 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print("%-26s %7s %7s %8s %9s %9s %9s" % ("file", "lines", "hit", "line %", "branches", "hit", "branch %"))
    total = [0, 0, 0, 0]
    for source in sorted(table):
        row = table[source]
        total = [a + b for a, b in zip(total, row)]
        print("%-26s %7d %7d %7.1f%% %9d %9d %8.1f%%" % (source, row[0], row[1], percent(row[1], row[0]),
                                                        row[2], row[3], percent(row[3], row[2])))
    line_pct = percent(total[1], total[0])
    branch_pct = percent(total[3], total[2])
    print("%-26s %7d %7d %7.1f%% %9d %9d %8.1f%%" % ("total", total[0], total[1], line_pct,
                                                    total[2], total[3], branch_pct))
    print()
    for source, rule_lines in sorted(dropped.items()):
        print("excluded %s lines %s" % (source, ",".join(str(n) for n in sorted(rule_lines))))

    # Cover points, in the order written
    names = re.findall(r"^\s*(cp_\w+)\s*:", open(args.points).read(), re.M)
    print()
    print("%-28s %10s  %s" % ("cover point", "hits", "runs"))
    missed = []
    for name in names:
        if name not in cover_hits:
            missed.append(name)
            print("%-28s %10s  %s" % (name, "-", "not built into any run"))
            continue
        if cover_hits[name] == 0:
            missed.append(name)
        print("%-28s %10d  %s" % (name, cover_hits[name], " ".join(sorted(cover_runs[name])) or "gap"))

    failed_runs = []
    silent_runs = []
    if args.results and os.path.exists(args.results):
        results = [text.split() for text in open(args.results) if text.strip()]
        failed_runs = [run for verdict, run in results if verdict == "FAIL"]
        silent_runs = [run for _, run in results
                       if not glob.glob(os.path.join(args.runs, run + "_*.dat"))]

    print()
    status = 0
    if line_pct < args.target:
        print("line coverage %.1f%% is below the target of %.0f%%" % (line_pct, args.target))
        status = 1
    if branch_pct < args.target:
        print("branch coverage %.1f%% is below the target of %.0f%%" % (branch_pct, args.target))
        status = 1
    known_missed = [name for name in missed if name in known["point"]]
    missed = [name for name in missed if name not in known["point"]]
    if missed:
        print("%d cover points not hit: %s" % (len(missed), " ".join(missed)))
        status = 1
    for name in known_missed:
        print("known gap, not hit: %s (%s)" % (name, known["point"][name]))
    for name in sorted(set(known["point"]) - set(known_missed)):
        print("known gap %s is hit now or gone: take it off the list" % name)
    if failed_runs:
        print("runs that failed their own checks (data still counted): %s" % " ".join(failed_runs))
    known_silent = [run for run in silent_runs if run in known["run"]]
    silent_runs = [run for run in silent_runs if run not in known["run"]]
    if silent_runs:
        print("runs that left no coverage data: %s" % " ".join(silent_runs))
        status = 1
    for run in known_silent:
        print("known gap, no data: %s (%s)" % (run, known["run"][run]))
    print("coverage check %s" % ("passed" if status == 0 else "FAILED"))
    return status


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Merge the Verilator coverage of the passing tests and judge it.

Lines are source lines of rtl/ inside statement blocks. A line is covered when
every block that holds it ran. Branches are the arms of if, ?: and case. Points
are merged over instances, so a lane counts as covered when any instance ran it.
Exit 1 when a test failed or was not run, when the lines or branches of a build
fall below the limit, or when an exclusion is malformed, stale or was hit.
"""

import argparse
import collections
import glob
import os
import subprocess
import sys

BUILDS = ("large", "small")
COVER_FILE = "dv/tb/csw_tb_pkg.sv"


def parse_data(path):
    points = collections.Counter()
    for number, line in enumerate(open(path), 1):
        if line.startswith("#") or not line.strip():
            continue
        if not line.startswith("C '"):
            raise SystemExit("%s:%d: unparsed coverage line" % (path, number))
        end = line.rindex("'")
        fields = {}
        for part in line[3:end].split("\x01"):
            if "\x02" in part:
                name, value = part.split("\x02", 1)
                fields[name] = value
        count = int(line[end + 1:])
        if fields.get("t") != "covergroup":
            fields.pop("h", None)
        key = tuple(sorted(fields.items()))
        points[key] += count
    return points


def source_lines(fields):
    text = fields.get("S", fields["l"])
    lines = set()
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def kind(fields):
    if fields["t"] == "branch" or (fields["t"] == "line" and fields.get("o") == "case"):
        return "branch"
    return None


def read_exclusions(path):
    exclusions = []
    errors = []
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 5)
        if len(words) < 6 or words[2] not in ("line", "branch") or words[4] not in BUILDS + ("both",):
            errors.append("%s:%d: expected FILE LINE line|branch OBJECT large|small|both REASON" % (path, number))
            continue
        if not words[1].isdigit():
            errors.append("%s:%d: line number expected" % (path, number))
            continue
        exclusions.append({"file": words[0], "line": words[1], "type": words[2], "object": words[3],
                           "build": words[4], "reason": words[5], "where": "%s:%d" % (path, number),
                           "matched": 0, "hits": 0})
    return exclusions, errors


def matches(exclusion, fields, build):
    if exclusion["build"] not in ("both", build):
        return False
    point_type = "branch" if kind(fields) == "branch" else "line"
    return (fields.get("f") == exclusion["file"] and fields.get("l") == exclusion["line"]
            and point_type == exclusion["type"] and fields.get("o") == exclusion["object"])


def measure(points, exclusions, build):
    files = collections.defaultdict(lambda: {"lines": {}, "branches": [0, 0]})
    uncovered = []
    for key, count in points.items():
        fields = dict(key)
        if fields.get("t") not in ("line", "branch") or not fields.get("f", "").startswith("rtl/"):
            continue
        excluded = False
        for exclusion in exclusions:
            if matches(exclusion, fields, build):
                exclusion["matched"] += 1
                exclusion["hits"] += count
                excluded = True
        if excluded:
            continue
        entry = files[fields["f"]]
        if fields["t"] == "line":
            for line in source_lines(fields):
                entry["lines"][line] = entry["lines"].get(line, True) and count > 0
        if kind(fields) == "branch":
            entry["branches"][1] += 1
            entry["branches"][0] += count > 0
        if count == 0:
            uncovered.append((fields["f"], int(fields["l"]), fields["t"], fields.get("o", "")))
    table = {}
    for name, entry in files.items():
        table[name] = (sum(entry["lines"].values()), len(entry["lines"]),
                       entry["branches"][0], entry["branches"][1])
    return table, sorted(set(uncovered))


def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


def total(table):
    sums = [0, 0, 0, 0]
    for row in table.values():
        sums = [a + b for a, b in zip(sums, row)]
    return sums


def merge(inputs, output):
    command = ["verilator_coverage", "-write", output] + inputs
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit("verilator_coverage failed: " + result.stderr.strip())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--limit", type=float, required=True)
    parser.add_argument("--known-issues", default="",
                        help="tests that fail as listed known issues")
    options = parser.parse_args()
    known = set()
    if options.known_issues:
        for line in open(options.known_issues):
            if line.strip() and not line.startswith("#"):
                known.add(line.split()[0])
    out = options.out_dir
    report_dir = os.path.join(out, "report")
    os.makedirs(report_dir, exist_ok=True)
    failures = []

    # TEST RESULTS
    tests = [line.split() for line in open(os.path.join(out, "tests.txt")) if line.strip()]
    passed = {build: [] for build in BUILDS}
    results = []
    for name, build, label, _seed in tests:
        path = os.path.join(out, "results", name + ".result")
        if not os.path.exists(path):
            text = "NOTRUN %s build %s failed, see %s/bin/%s/build.log" % (name, label, out, label)
        else:
            text = open(path).read().strip()
        results.append(text)
        if text.startswith("PASS"):
            passed[build].append(os.path.join(out, "data", build, name + ".dat"))
        elif name in known and not text.startswith("NOTRUN"):
            # A test on the known-issues list fails as it does in make test; its
            # coverage is not counted.
            print("KNOWN ISSUE %s" % text)
        else:
            failures.append(text)
    with open(os.path.join(report_dir, "tests.txt"), "w") as handle:
        handle.write("\n".join(results) + "\n")

    # MERGE
    merged = {}
    for build in BUILDS:
        data = [path for path in passed[build] if os.path.exists(path)]
        missing = sorted(set(passed[build]) - set(data))
        for path in missing:
            failures.append("no coverage data from passing test: " + path)
        if not data:
            failures.append("no coverage data for the %s build" % build)
            continue
        merged[build] = os.path.join(report_dir, build + ".dat")
        merge(data, merged[build])
    if merged:
        builds = list(merged.values())
        merged["combined"] = os.path.join(report_dir, "combined.dat")
        merge(builds, merged["combined"])
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(report_dir, "annotated"),
                        "--annotate-min", "1", merged["combined"]], capture_output=True, text=True)

    # EXCLUSIONS AND FIGURES
    exclusions, errors = read_exclusions(options.exclusions)
    failures += errors
    lines_out = []
    uncovered_out = []
    for build in [name for name in BUILDS + ("combined",) if name in merged]:
        points = parse_data(merged[build])
        if build == "combined":
            table, uncovered = measure_combined(merged, exclusions)
        else:
            table, uncovered = measure(points, exclusions, build)
        lines_out.append("%s build" % build if build != "combined" else "both builds")
        lines_out.append("  %-28s %18s %18s" % ("file", "lines", "branches"))
        for name in sorted(table):
            line_hit, line_total, branch_hit, branch_total = table[name]
            lines_out.append("  %-28s %6d/%-5d %5.1f%% %6d/%-5d %5.1f%%" % (
                name, line_hit, line_total, percent(line_hit, line_total),
                branch_hit, branch_total, percent(branch_hit, branch_total)))
        line_hit, line_total, branch_hit, branch_total = total(table)
        line_percent = percent(line_hit, line_total)
        branch_percent = percent(branch_hit, branch_total)
        lines_out.append("  %-28s %6d/%-5d %5.1f%% %6d/%-5d %5.1f%%" % (
            "total", line_hit, line_total, line_percent, branch_hit, branch_total, branch_percent))
        lines_out.append("")
        if line_percent < options.limit or branch_percent < options.limit:
            failures.append("%s: lines %.1f%%, branches %.1f%%, below %.0f%%" % (
                build, line_percent, branch_percent, options.limit))
        for name, line, point_type, what in uncovered:
            uncovered_out.append("%s %s:%d %s %s" % (build, name, line, point_type, what))
    for exclusion in exclusions:
        if not exclusion["matched"]:
            failures.append("%s: exclusion matches no coverage point" % exclusion["where"])
        elif exclusion["hits"]:
            failures.append("%s: excluded point was hit %d times, so it is reachable" % (
                exclusion["where"], exclusion["hits"]))

    # COVER POINTS
    cover_out = []
    for build in [name for name in BUILDS + ("combined",) if name in merged]:
        hit = bins = 0
        for key, count in sorted(parse_data(merged[build]).items()):
            fields = dict(key)
            if fields.get("t") != "covergroup" or fields.get("f") != COVER_FILE:
                continue
            bins += 1
            hit += count > 0
            cover_out.append("%s %s %d" % (build, fields["h"].replace("__vlAnonCG_", ""), count))
        cover_out.insert(0, "%s: %d of %d cover bins hit" % (build, hit, bins))

    with open(os.path.join(report_dir, "figures.txt"), "w") as handle:
        handle.write("\n".join(lines_out) + "\n")
    with open(os.path.join(report_dir, "uncovered.txt"), "w") as handle:
        handle.write("\n".join(uncovered_out) + "\n")
    with open(os.path.join(report_dir, "cover_points.txt"), "w") as handle:
        handle.write("\n".join(cover_out) + "\n")

    print("\n".join(lines_out))
    print("\n".join(line for line in cover_out if "cover bins hit" in line))
    print("%d tests, %d passed" % (len(tests), sum(len(paths) for paths in passed.values())))
    print("details in %s" % report_dir)
    if failures:
        print("coverage failed:")
        for failure in failures:
            print("  " + failure)
        return 1
    print("coverage passed")
    return 0


def measure_combined(merged, exclusions):
    """Merge per build after its own exclusions, so each point is judged once."""
    combined = collections.defaultdict(lambda: [0, 0, 0, 0])
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    uncovered = set()
    for build in BUILDS:
        if build not in merged:
            continue
        for key, count in parse_data(merged[build]).items():
            fields = dict(key)
            if fields.get("t") not in ("line", "branch") or not fields.get("f", "").startswith("rtl/"):
                continue
            if any(matches(exclusion, fields, build) for exclusion in exclusions):
                continue
            name = fields["f"]
            point = tuple(fields.get(name, "") for name in ("f", "l", "n", "t", "o", "S"))
            if fields["t"] == "line":
                for line in source_lines(fields):
                    lines[name].setdefault(line, {})
                    lines[name][line][point] = lines[name][line].get(point, False) or count > 0
            if kind(fields) == "branch":
                branches[name][point] = branches[name].get(point, False) or count > 0
    for name in set(lines) | set(branches):
        line_states = [all(states.values()) for states in lines[name].values()]
        combined[name] = [sum(line_states), len(line_states),
                          sum(branches[name].values()), len(branches[name])]
        for point, hit in branches[name].items():
            if not hit:
                uncovered.add((name, int(point[1]), point[3], point[4]))
        for line, states in lines[name].items():
            for point, hit in states.items():
                if not hit:
                    uncovered.add((name, int(point[1]), point[3], point[4]))
    return dict(combined), sorted(uncovered)


if __name__ == "__main__":
    sys.exit(main())

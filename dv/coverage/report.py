#!/usr/bin/env python3
# =============================================================================
# report.py : merge coverage data and check the targets
# =============================================================================

import collections
import glob
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
EXCLUSIONS = os.path.join("dv", "coverage", "exclusions.txt")
KNOWN_FAILURES = os.path.join("dv", "known_failures.txt")
# cover points of the detector and of the LDPC decoder testbenches
COVER_FILES = ("tb_cover.sv", "tb_ldpc_cover.sv")


def fail_now(message):
    print("FAIL coverage: " + message)
    sys.exit(1)


def read_ids(path):
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}


def read_exclusions():
    rows = []
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", fields[1]) if len(fields) == 3 else None
            if not match:
                fail_now("%s line %d is not <file> <line[-line]> <reason>" % (EXCLUSIONS, number))
            first = int(match.group(1))
            last = int(match.group(2) or first)
            rows.append({"file": fields[0], "first": first, "last": last,
                         "reason": fields[2].strip(), "points": 0})
    return rows


def parse_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, count = line.rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body[3:].split("\x01") if item)
            fields["count"] = int(count)
            points.append(fields)
    return points


def unit_of(path):
    parts = path.split("/")
    if parts[1] == "engine":
        return parts[2].split("_")[1].split(".")[0]
    return parts[1]


def main():
    data_dir = sys.argv[1] if len(sys.argv) > 1 else os.path.join("build", "cov", "coverage")
    manifest = os.path.join(data_dir, "tests.txt")
    if not os.path.exists(manifest):
        fail_now("no %s, run make test COVERAGE=1 first" % manifest)

    # data files of every test
    known = read_ids(KNOWN_FAILURES)
    files = []
    problems = []
    with open(manifest) as handle:
        results = [line.split() for line in handle if line.strip()]
    for test_id, result in results:
        folder = os.path.join(data_dir, test_id.replace(":", "_").replace("/", "_"))
        found = sorted(glob.glob(os.path.join(folder, "*.dat")))
        if result == "PASS" and not found:
            problems.append("%s passed but wrote no coverage data" % test_id)
        elif result != "PASS" and test_id in known:
            print("NO-DATA %s: known failure, a failing run writes no data" % test_id)
        elif result != "PASS":
            problems.append("%s failed, so its coverage is missing" % test_id)
        files += found
    if not files:
        fail_now("no data files under %s" % data_dir)

    merged = os.path.join(data_dir, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True,
                   stdout=subprocess.DEVNULL)
    points = parse_points(merged)
    print("merged %d data files of %d tests into %s" % (len(files), len(results), merged))

    # line and branch points of the RTL, instances folded
    exclusions = read_exclusions()
    folded = collections.defaultdict(int)
    for point in points:
        if point.get("t") not in ("line", "branch") or not point.get("f", "").startswith("rtl/"):
            continue
        key = (point["f"], int(point["l"]), point["n"], point["t"], point.get("o", ""))
        folded[key] += point["count"]
    if not folded:
        fail_now("the data holds no line or branch points of rtl/")

    table = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    excluded = {"line": 0, "branch": 0}
    misses = []
    for (path, line, _, kind, label), count in sorted(folded.items()):
        rule = next((row for row in exclusions if row["file"] == path
                     and row["first"] <= line <= row["last"]), None)
        if rule:
            rule["points"] += 1
            excluded[kind] += 1
            if count:
                problems.append("excluded point %s:%d (%s) was hit, so its reason is wrong"
                                % (path, line, label))
            continue
        for unit in (unit_of(path), "total"):
            table[unit][kind][1] += 1
            table[unit][kind][0] += count > 0
        if not count:
            misses.append("%s:%d %s %s" % (path, line, kind, label))
    for row in exclusions:
        if not row["points"]:
            problems.append("exclusion %s %d-%d matches no point" % (row["file"], row["first"],
                                                                     row["last"]))

    def ratio(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    print()
    print("%-10s %-21s %-21s" % ("unit", "lines", "branches"))
    for unit in sorted(table, key=lambda name: (name == "total", name)):
        cells = ["%6d/%-6d %6.1f %%" % (row[0], row[1], ratio(row))
                 for row in (table[unit]["line"], table[unit]["branch"])]
        print("%-10s %s %s" % (unit, cells[0], cells[1]))
    print("excluded   %d line and %d branch points, %d rules in %s"
          % (excluded["line"], excluded["branch"], len(exclusions), EXCLUSIONS))
    line_total = ratio(table["total"]["line"])
    branch_total = ratio(table["total"]["branch"])
    if line_total < LINE_TARGET:
        problems.append("line coverage %.1f%% is below %.0f%%" % (line_total, LINE_TARGET))
    if branch_total < BRANCH_TARGET:
        problems.append("branch coverage %.1f%% is below %.0f%%" % (branch_total, BRANCH_TARGET))
    with open(os.path.join(data_dir, "misses.txt"), "w") as handle:
        handle.write("\n".join(misses) + "\n")
    print("%d points not hit, listed in %s" % (len(misses), os.path.join(data_dir, "misses.txt")))

    # cover points of each cover module
    for cover_file in COVER_FILES:
        cover = collections.defaultdict(int)
        for point in points:
            if (point.get("t") in ("user", "covergroup")
                    and os.path.basename(point.get("f", "")) == cover_file):
                name = point["h"] if point["t"] == "covergroup" else point.get("o", point["h"])
                cover[name] += point["count"]
        if not cover:
            problems.append("the data holds no cover points of %s" % cover_file)
        print()
        for name, count in sorted(cover.items()):
            print("%s %-44s %d" % ("HIT " if count else "MISS", name, count))
            if not count:
                problems.append("cover point %s not hit" % name)
        print("cover points of %s hit: %d of %d"
              % (cover_file, sum(1 for count in cover.values() if count), len(cover)))

    print()
    for problem in problems:
        print("FAIL " + problem)
    print("coverage " + ("failed" if problems else "passed"))
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()

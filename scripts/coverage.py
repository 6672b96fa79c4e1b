#!/usr/bin/env python3
"""Merge the coverage files of a test run and check lines, branches and cover points."""

import fnmatch
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
DATA = run_tests.COVERAGE_DATA
OUT = os.path.dirname(DATA)
CONFIG = os.path.join(ROOT, "dv", "coverage", "coverage.vlt")
POINTS = run_tests.COVER_POINTS
PLAN = os.path.join(ROOT, "doc", "verification.rst")
TARGET = 90.0


def fail(message):
    print(f"coverage: {message}", flush=True)
    sys.exit(1)


def relative(path):
    path = os.path.normpath(os.path.join(ROOT, path))
    return os.path.relpath(path, ROOT)


# Every file that a test's file list compiles, followed through nested lists
def listed_files(filelist, seen=None):
    seen = set() if seen is None else seen
    with open(os.path.join(ROOT, filelist)) as handle:
        for line in handle:
            fields = line.split("//", 1)[0].split()
            if fields[:1] == ["-f"] and len(fields) > 1:
                listed_files(fields[1], seen)
            elif len(fields) == 1 and not fields[0].startswith(("+", "-")):
                seen.add(relative(fields[0]))
    return seen


# Whole files and line ranges that the configuration file excludes
def exclusions():
    patterns = []
    ranges = []
    with open(CONFIG) as handle:
        for line in handle:
            match = re.match(r'\s*coverage_off\s+-file\s+"([^"]+)"(?:\s+-lines\s+(\d+)-(\d+))?\s*$', line)
            if match and match.group(2):
                ranges.append((match.group(1), int(match.group(2)), int(match.group(3))))
            elif match:
                patterns.append(match.group(1))
            elif line.strip().startswith("coverage_off"):
                fail(f"cannot read the exclusion line '{line.strip()}' in {relative(CONFIG)}")
    return patterns, ranges


# Drop the points of excluded line ranges, which older builds may still carry
def drop_ranges(files, ranges):
    for path, value in files.items():
        for pattern, first, last in ranges:
            if fnmatch.fnmatch(path, pattern):
                value["lines"] = {n: c for n, c in value["lines"].items() if not first <= n <= last}
                value["branches"] = {k: c for k, c in value["branches"].items() if not first <= k[0] <= last}


def run(cmd, log):
    print(f"coverage: {' '.join(os.path.relpath(c, ROOT) if c.startswith(ROOT) else c for c in cmd[:3])} ...",
          flush=True)
    with open(log, "w") as handle:
        code = subprocess.call(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if code != 0:
        fail(f"{cmd[0]} exited with {code}, see {relative(log)}")


# Line and branch counts per file from the lcov file of verilator_coverage
def read_info(path):
    files = {}
    current = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if line.startswith("SF:"):
                current = files.setdefault(relative(line[3:]), {"lines": {}, "branches": {}})
            elif line.startswith("DA:") and current is not None:
                where, count = line[3:].split(",")[:2]
                current["lines"][int(where)] = max(current["lines"].get(int(where), 0), int(count))
            elif line.startswith("BRDA:") and current is not None:
                where, block, branch, count = line[5:].split(",")
                key = (int(where), block, branch)
                hits = 0 if count == "-" else int(count)
                current["branches"][key] = max(current["branches"].get(key, 0), hits)
            elif line in ("end_of_record",) or line.startswith(("TN:", "BRF:", "BRH:", "LF:", "LH:")):
                continue
            elif line:
                fail(f"{relative(path)}:{number}: unparsed line '{line}'")
    return files


# Hits of each cover property of the bound module, summed over its instances
def read_points(path):
    hits = {}
    points_file = relative(POINTS)
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            match = re.match(r"C '(.*)' (\d+)\s*$", line)
            if not match:
                fail(f"unparsed point in {relative(path)}: {line.strip()}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            if fields.get("t") == "user" and relative(fields.get("f", "")) == points_file:
                hits[fields["o"]] = hits.get(fields["o"], 0) + int(match.group(2))
    return hits


def planned_points():
    with open(POINTS) as handle:
        source = handle.read()
    written = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", source, re.M)
    with open(PLAN) as handle:
        plan = handle.read()
    section = re.search(r"^Cover points\n[-~]+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)", plan, re.M | re.S)
    if not section:
        fail(f"{relative(PLAN)} has no Cover points section")
    named = re.findall(r"^\s+\* - ``(\w+)``", section.group(1), re.M)
    if set(named) != set(written) or len(named) != len(written):
        fail(f"cover points of the plan {sorted(set(named) - set(written))} and of {relative(POINTS)} "
             f"{sorted(set(written) - set(named))} differ")
    return written


# True when a file holds a procedural block, function or task, the only places of line points
def has_statements(path):
    with open(os.path.join(ROOT, path)) as handle:
        source = re.sub(r"/\*.*?\*/", "", handle.read(), flags=re.S)
    source = re.sub(r"//[^\n]*", "", source)
    return re.search(r"\b(always|always_comb|always_ff|always_latch|initial|final|function|task)\b", source) is not None


def share(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    known = run_tests.read_known_issues()
    tests = run_tests.read_tests([])
    points = planned_points()

    # Require a data file from every test
    seconds = run_tests.read_seconds()
    points_only = sorted({t["top"] for t in tests
                          if run_tests.coverage_kind((t["filelist"], t["top"]), seconds) == "points"})
    for top in points_only:
        count = sum(1 for t in tests if t["top"] == top)
        print(f"coverage: {top} counts cover points only, so lines and branches exclude its {count} tests",
              flush=True)
    missing = [t["name"] for t in tests if not os.path.exists(os.path.join(DATA, t["name"] + ".dat"))]
    listed_missing = [name for name in missing if name in known]
    missing = [name for name in missing if name not in known]
    for name in listed_missing:
        print(f"coverage: no data from {name}, listed as a known issue", flush=True)
    # Report a partial run in full, but fail it at the end
    if missing:
        print(f"coverage: no data from {len(missing)} tests ({', '.join(missing[:8])}"
              f"{', ...' if len(missing) > 8 else ''}), so the figures below are partial", flush=True)
    data = sorted(glob.glob(os.path.join(DATA, "*.dat")))
    if not data:
        fail("no coverage data, run make test first")
    print(f"coverage: merging {len(data)} data files", flush=True)

    # Merge, then write the lcov summary and the annotated sources
    merged = os.path.join(OUT, "merged.dat")
    info = os.path.join(OUT, "coverage.info")
    run(["verilator_coverage", "--write", merged, *data], os.path.join(OUT, "merge.log"))
    run(["verilator_coverage", "--write-info", info, merged], os.path.join(OUT, "info.log"))
    run(["verilator_coverage", "--annotate", os.path.join(OUT, "annotated"), "--annotate-min", "1", merged],
        os.path.join(OUT, "annotate.log"))
    files = {path: value for path, value in read_info(info).items() if path.startswith("rtl" + os.sep)}

    # Every RTL file must be compiled by a testbench with line points, unless the configuration file
    # excludes it or the file holds no statement block, which Verilator would give no line point
    patterns, ranges = exclusions()
    drop_ranges(files, ranges)
    compiled = set()
    for filelist in {t["filelist"] for t in tests if t["top"] not in points_only}:
        compiled |= listed_files(filelist)
    sources = sorted(relative(p) for p in glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True))
    unbuilt = [p for p in sources if p not in compiled
               and not any(fnmatch.fnmatch(p, pattern) for pattern in patterns)]
    blockless = [p for p in unbuilt if not has_statements(p)]
    for path in blockless:
        print(f"coverage: {path} is built with cover points only and holds no statement block", flush=True)
    unbuilt = [p for p in unbuilt if p not in blockless]
    if unbuilt:
        fail(f"RTL files that no testbench with line points builds: {', '.join(unbuilt)}")
    counted = [p for p in files if any(fnmatch.fnmatch(p, pattern) for pattern in patterns)]
    if counted:
        fail(f"excluded files carry points, rebuild with {relative(CONFIG)}: {', '.join(counted)}")

    # Sum lines and branches per unit
    units = {}
    for path, value in files.items():
        unit = path.split(os.sep)[1]
        totals = units.setdefault(unit, [0, 0, 0, 0])
        totals[0] += sum(1 for c in value["lines"].values() if c)
        totals[1] += len(value["lines"])
        totals[2] += sum(1 for c in value["branches"].values() if c)
        totals[3] += len(value["branches"])
    units["total"] = [sum(u[i] for u in units.values()) for i in range(4)]

    # Name the units whose compiled modules carry no points, such as the tops, which only connect
    pointless = set()
    for path in sources:
        if any(fnmatch.fnmatch(path, pattern) for pattern in patterns):
            continue
        with open(os.path.join(ROOT, path)) as handle:
            if re.search(r"^\s*module\s", handle.read(), re.M) and path.split(os.sep)[1] not in units:
                pointless.add(path.split(os.sep)[1])

    unmet = listed = 0
    report = [f"{'unit':10} {'lines':>20} {'branches':>20}"]
    for unit in sorted(pointless):
        report.append(f"{unit:10} {'no points':>20} {'no points':>20}  (no statement blocks)")
    for unit in sorted(units, key=lambda u: (u == "total", u)):
        lines_hit, lines, branches_hit, branches = units[unit]
        line_share, branch_share = share(lines_hit, lines), share(branches_hit, branches)
        row = (f"{unit:10} {lines_hit:6}/{lines:<6} {line_share:5.1f}% "
               f"{branches_hit:6}/{branches:<6} {branch_share:5.1f}%")
        name = f"coverage_{unit}"
        if min(line_share, branch_share) < TARGET:
            if name in known:
                row += f"  below {TARGET:.0f}%, listed as a known issue"
                listed += 1
            else:
                row += f"  BELOW {TARGET:.0f}%"
                unmet += 1
        elif name in known:
            row += "  (listed as a known issue, now met)"
        report.append(row)

    # Count the hits of each cover point
    hits = read_points(merged)
    report.append("")
    report.append(f"{'cover point':40} {'hits':>10}")
    for point in points:
        row = f"{point:40} {hits.get(point, 0):10}"
        name = f"cover_{point}"
        if not hits.get(point):
            if name in known:
                row += "  never hit, listed as a known issue"
                listed += 1
            else:
                row += "  NEVER HIT"
                unmet += 1
        elif name in known:
            row += "  (listed as a known issue, now hit)"
        report.append(row)

    summary = os.path.join(OUT, "summary.txt")
    with open(summary, "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"coverage: {len(files)} RTL files measured, annotated sources in {relative(OUT)}/annotated")
    if listed:
        print(f"coverage: {listed} misses listed in dv/known_issues.txt")
    if missing:
        print(f"coverage: {len(missing)} tests left no data file")
    print(f"coverage: {unmet} unmet")
    return 1 if unmet or missing else 0


if __name__ == "__main__":
    sys.exit(main())

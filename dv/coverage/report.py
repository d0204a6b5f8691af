#!/usr/bin/env python3
# =============================================================================
# report.py : merged RTL coverage and cover points against the goal
# =============================================================================

import argparse
import fnmatch
import re
import shlex
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT       = Path(__file__).resolve().parents[2]
EXCLUSIONS = Path(__file__).resolve().parent / "exclusions.txt"
COVER_FILE = ROOT / "dv" / "tb" / "rbl_cover.sv"
GOAL       = 90.0
BUILDS     = ("255_239", "255_223")

POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property", re.MULTILINE)
REGIONS = (
    (re.compile(r"\s*`if(n?def)\b"), re.compile(r"\s*`endif\b")),
    (re.compile(r"\s*function\b"), re.compile(r"\s*endfunction\b")),
)


def fields_of(key):
    fields = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def rtl_path(name):
    path = (ROOT / name).resolve()
    try:
        return path.relative_to(ROOT).as_posix()
    except ValueError:
        return None


# =============================================================================
# Exclusions
# =============================================================================
class Exclusion:
    def __init__(self, pattern, fragment, reason, line_number):
        self.pattern = pattern
        self.fragment = fragment
        self.reason = reason
        self.line_number = line_number
        self.points = 0


def load_exclusions():
    exclusions = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        words = shlex.split(line)
        if len(words) != 3 or not words[2].strip():
            sys.exit(f"{EXCLUSIONS.name}:{number}: expected file, source text and reason")
        exclusions.append(Exclusion(*words, number))
    return exclusions


def excluded_lines(path, exclusions):
    """Source lines of one file that an exclusion covers, with the exclusion."""
    lines = (ROOT / path).read_text().splitlines()
    covered = {}
    for exclusion in exclusions:
        if not fnmatch.fnmatch(path, exclusion.pattern):
            continue
        for index, text in enumerate(lines):
            if exclusion.fragment not in text:
                continue
            last = index
            # A conditional block or a function is excluded up to its end
            for opener, closer in REGIONS:
                if not opener.match(text):
                    continue
                depth = 0
                for last in range(index, len(lines)):
                    if opener.match(lines[last]):
                        depth += 1
                    elif closer.match(lines[last]):
                        depth -= 1
                        if depth == 0:
                            break
                break
            for number in range(index + 1, last + 2):
                covered.setdefault(number, exclusion)
    return covered


# =============================================================================
# Points
# =============================================================================
def read_points(merged):
    """Line and branch points of rtl/, keyed by source position, hits summed
    over every instance and parameter set."""
    points = defaultdict(int)
    for line in merged.read_text(errors="replace").splitlines():
        match = POINT.match(line)
        if not match:
            continue
        fields = fields_of(match.group(1))
        hits = int(match.group(2))
        path = rtl_path(fields.get("f", ""))
        if path is None or not path.startswith("rtl/"):
            continue
        kind = "line" if fields.get("o") == "block" else "branch"
        key = (path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""), kind)
        points[key] += hits
    return points


def read_cover_points(data):
    """Cover-property hits per build, the build taken from the model folder."""
    hits = defaultdict(lambda: defaultdict(int))
    for path in data:
        build = "_".join(path.parent.name.split("_")[:2])
        for line in path.read_text(errors="replace").splitlines():
            match = POINT.match(line)
            if match:
                fields = fields_of(match.group(1))
                if fields.get("t") == "user":
                    hits[build][fields.get("o", "")] += int(match.group(2))
    return hits


def main():
    parser = argparse.ArgumentParser(description="Merge and report coverage data.")
    parser.add_argument("--build-dir", default="build/coverage")
    parser.add_argument("--list-missed", action="store_true", help="print every missed point")
    args = parser.parse_args()

    build_dir = Path(args.build_dir)
    if not build_dir.is_absolute():
        build_dir = ROOT / build_dir
    merged = build_dir / "merged.dat"
    data = sorted(path for path in build_dir.rglob("*.coverage.dat"))
    if not data:
        print(f"FAIL no coverage data under {build_dir}")
        return 1

    # Merge and annotate
    merged.unlink(missing_ok=True)
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(build_dir / "annotated"),
                    "--annotate-min", "1", str(merged)],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    print(f"merged {len(data)} coverage files into {merged}")

    points = read_points(merged)
    exclusions = load_exclusions()

    # Tally per file
    totals = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    missed = []
    excluded_by_file = {}
    every_point = [0, 0]
    for key, hits in sorted(points.items()):
        path, line, _, kind_name, kind = key
        every_point[0] += hits > 0
        every_point[1] += 1
        if path not in excluded_by_file:
            excluded_by_file[path] = excluded_lines(path, exclusions)
        exclusion = excluded_by_file[path].get(line)
        if exclusion is not None:
            exclusion.points += 1
            totals[path]["excluded"] += 1
            continue
        totals[path][kind][1] += 1
        if hits > 0:
            totals[path][kind][0] += 1
        else:
            missed.append((path, line, kind_name))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print()
    print(f"{'file':28} {'lines':>13} {'branches':>13} {'total':>7} {'excl':>5}")
    grand = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    for path in sorted(totals):
        row = totals[path]
        for kind in ("line", "branch"):
            grand[kind][0] += row[kind][0]
            grand[kind][1] += row[kind][1]
        grand["excluded"] += row["excluded"]
        hit = row["line"][0] + row["branch"][0]
        total = row["line"][1] + row["branch"][1]
        print(f"{Path(path).name:28} {row['line'][0]:5}/{row['line'][1]:<5}  "
              f"{row['branch'][0]:5}/{row['branch'][1]:<5}  {percent(hit, total):6.1f}% "
              f"{row['excluded']:5}")
    hit = grand["line"][0] + grand["branch"][0]
    total = grand["line"][1] + grand["branch"][1]
    line_pct = percent(*grand["line"])
    branch_pct = percent(*grand["branch"])
    total_pct = percent(hit, total)
    print(f"{'total':28} {grand['line'][0]:5}/{grand['line'][1]:<5}  "
          f"{grand['branch'][0]:5}/{grand['branch'][1]:<5}  {total_pct:6.1f}% "
          f"{grand['excluded']:5}")
    print(f"lines {line_pct:.1f}%, branches {branch_pct:.1f}%, total {total_pct:.1f}%")
    print(f"without exclusions {every_point[0]} of {every_point[1]} points, "
          f"{percent(*every_point):.1f}%")

    if args.list_missed or min(line_pct, branch_pct, total_pct) < GOAL:
        print()
        for path, line, kind_name in missed:
            print(f"missed {path}:{line} {kind_name}")

    # Cover points, each to be hit in every build
    labels = COVER_LABEL.findall(COVER_FILE.read_text())
    cover = read_cover_points(data)
    failures = []
    print()
    print(f"{'cover point':28}" + "".join(f" {build:>10}" for build in BUILDS))
    for label in labels:
        row = [cover[build].get(label, 0) for build in BUILDS]
        print(f"{label:28}" + "".join(f" {count:10}" for count in row))
        for build, count in zip(BUILDS, row):
            if count == 0:
                failures.append(f"cover point {label} never hit in {build}")
    if not labels:
        failures.append(f"no cover points found in {COVER_FILE.name}")

    for exclusion in exclusions:
        if exclusion.points == 0:
            failures.append(f"exclusion on line {exclusion.line_number} of {EXCLUSIONS.name} "
                            "matches no point")
    for kind, value in (("line", line_pct), ("branch", branch_pct), ("total", total_pct)):
        if value < GOAL:
            failures.append(f"{kind} coverage {value:.1f}% is under {GOAL:.0f}%")

    print()
    for failure in failures:
        print(f"FAIL {failure}")
    print("coverage FAILED" if failures else "coverage PASSED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

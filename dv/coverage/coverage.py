#!/usr/bin/env python3
"""Turnings-IOCB coverage report."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
RTL = re.compile(r"^rtl/[^/]+\.v$")
CHECKERS = re.compile(r"^rtl/checkers/[^/]+\.sv$")
EXCLUSION = re.compile(r"^(rtl/[^/\s]+\.v):(\d+)(?:-(\d+)|:(\d+))?\s+(line|branch)(?:/(\w+))?\s+(\S.*)$")
POINT = re.compile(r"^C '(.*)' (\d+)$")


class Failure(Exception):
    pass


def read_list(path):
    lines = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            lines.append(line)
    return lines


# Name every test that make test runs, as the runner names its data file
def expected_tests():
    names = []
    for flist in sorted((ROOT / "dv/unit").glob("*/files*.f")):
        names.append("unit_" + flist.parent.name + flist.stem[len("files"):])
    seen = []
    for entry in read_list(ROOT / "dv/tests/top_tests.txt"):
        words = entry.split()
        name = "top_" + words[0]
        # A test listed again at another seed is named by that seed
        if words[0] in seen:
            seed = [w for w in words[1:] if w.startswith("+seed=")]
            name += "_seed" + seed[0].split("=", 1)[1] if seed else "_%d" % seen.count(words[0])
        seen.append(words[0])
        names.append(name)
    return names


# Parse a merged data file into (file, line, column, type, comment) -> count
def parse_points(path):
    lines = path.read_text().splitlines()
    if not lines or lines[0] != "# SystemC::Coverage-3":
        raise Failure("%s: not a Verilator coverage file" % path)
    points = collections.Counter()
    for number, text in enumerate(lines[1:], 2):
        match = POINT.match(text)
        if not match:
            raise Failure("%s:%d: cannot parse: %r" % (path, number, text[:120]))
        fields = {}
        for field in match.group(1).split("\x01")[1:]:
            key, sep, value = field.partition("\x02")
            if not sep:
                raise Failure("%s:%d: cannot parse field %r" % (path, number, field))
            fields[key] = value
        if not {"f", "l", "n", "t", "o"} <= fields.keys():
            raise Failure("%s:%d: point without file, line, column, type or comment" % (path, number))
        name = fields["f"]
        if name.startswith(str(ROOT) + "/"):
            name = name[len(str(ROOT)) + 1:]
        points[(name, int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])] += int(match.group(2))
    return points


def read_exclusions(path):
    exclusions = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = EXCLUSION.match(text)
        if not match:
            raise Failure("%s:%d: expected 'rtl/<file>.v:<line>[-<line>|:<column>] line|branch[/<arm>] <reason>'"
                          % (path, number))
        first = int(match.group(2))
        last = int(match.group(3) or first)
        column = int(match.group(4)) if match.group(4) else None
        exclusions.append((number, match.group(1), first, last, column, match.group(5), match.group(6)))
    return exclusions


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--merge-tool", default="verilator_coverage")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, required=True)
    args = parser.parse_args()
    cov_dir = pathlib.Path(args.dir)

    # Check that every test left its data file, and report the others before failing
    problems = []
    names = expected_tests()
    files = [cov_dir / (name + ".dat") for name in names if (cov_dir / (name + ".dat")).is_file()]
    missing = [name for name in names if not (cov_dir / (name + ".dat")).is_file()]
    if missing:
        problems.append("no coverage data from %d of %d tests: %s" % (len(missing), len(names), ", ".join(missing)))
    if not files:
        raise Failure("no coverage data in %s" % cov_dir)
    print("coverage: merging %d data files" % len(files), flush=True)

    # Merge them and annotate the sources
    merged = cov_dir / "merged.dat"
    subprocess.run([args.merge_tool, "-write", str(merged)] + [str(f) for f in files], cwd=ROOT, check=True)
    subprocess.run([args.merge_tool, "--annotate", str(cov_dir / "annotated"), "--annotate-min", "1",
                    str(merged)], cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    points = parse_points(merged)

    # Apply the exclusions, each of which must name only points that no test reaches
    excluded = set()
    for number, name, first, last, column, kind, arm in read_exclusions(pathlib.Path(args.exclusions)):
        matched = [p for p in points if p[0] == name and first <= p[1] <= last and column in (None, p[2])
                   and p[3] == kind and arm in (None, p[4])]
        if not matched:
            problems.append("exclusion line %d names no %s point at %s:%d-%d" % (number, kind, name, first, last))
        for point in matched:
            if points[point]:
                problems.append("exclusion line %d names %s:%d, which is hit %d times"
                                % (number, name, point[1], points[point]))
            excluded.add(point)

    # Sum line and branch points per RTL file
    table = collections.defaultdict(lambda: collections.Counter())
    uncovered = []
    for point, count in sorted(points.items()):
        name, line, column, kind, _ = point
        if not RTL.match(name) or kind not in ("line", "branch"):
            continue
        if point in excluded:
            table[name]["excluded"] += 1
            continue
        table[name][kind] += 1
        if count:
            table[name][kind + "_hit"] += 1
        else:
            uncovered.append("%s:%d:%d %s/%s" % (name, line, column, kind, point[4]))
    if not table:
        raise Failure("no RTL points in %s" % merged)

    print("%-28s %18s %18s %9s" % ("file", "line", "branch", "excluded"))
    total = collections.Counter()
    for name in sorted(table):
        row = table[name]
        total.update(row)
        print("%-28s %6.1f%% %5d/%-5d %6.1f%% %5d/%-5d %9d" % (
            name[4:], percent(row["line_hit"], row["line"]), row["line_hit"], row["line"],
            percent(row["branch_hit"], row["branch"]), row["branch_hit"], row["branch"], row["excluded"]))
    line_total = percent(total["line_hit"], total["line"])
    branch_total = percent(total["branch_hit"], total["branch"])
    print("%-28s %6.1f%% %5d/%-5d %6.1f%% %5d/%-5d %9d" % (
        "total", line_total, total["line_hit"], total["line"], branch_total, total["branch_hit"],
        total["branch"], total["excluded"]))
    (cov_dir / "uncovered.txt").write_text("\n".join(uncovered) + "\n")
    print("coverage: uncovered points listed in %s, annotated sources in %s"
          % (cov_dir / "uncovered.txt", cov_dir / "annotated"))

    # Report every cover point of the checkers
    covers = sorted((p[4], p[0], p[1], count) for p, count in points.items()
                    if p[3] == "user" and CHECKERS.match(p[0]))
    if not covers:
        problems.append("no cover points in the data")
    for label, name, line, count in covers:
        print("cover %-34s %10d  %s%s" % (label, count, "" if count else "NOT HIT  ", "%s:%d" % (name, line)))
    missed = [label for label, _, _, count in covers if not count]
    print("coverage: %d of %d cover points hit" % (len(covers) - len(missed), len(covers)))

    # Decide
    if line_total < args.min:
        problems.append("line coverage %.1f%% is below %.0f%%" % (line_total, args.min))
    if branch_total < args.min:
        problems.append("branch coverage %.1f%% is below %.0f%%" % (branch_total, args.min))
    if missed:
        problems.append("cover points never hit: " + ", ".join(missed))
    for problem in problems:
        print("coverage: FAIL " + problem)
    if problems:
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, OSError, subprocess.CalledProcessError) as exc:
        print("coverage: FAIL %s" % exc)
        sys.exit(1)

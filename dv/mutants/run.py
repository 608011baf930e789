#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv/mutants"
TABLE = HERE / "table.tsv"
COLUMNS = ["id", "unit", "class", "file", "line", "test", "operator", "old", "new", "waiver"]
MAX_WAIVERS = 2
VERDICT = re.compile(r"FAIL|watchdog|Assertion|%Error|%Fatal")
# Memory to allow for one testbench build. The fabric interface bench took 2.5 GB in
# Verilator alone, and eight builds at once ran a 24 GiB machine out of memory.
BUILD_GIB = 5


def read_table(table):
    rows = []
    for line in table.read_text().splitlines():
        if line and not line.startswith("#"):
            fields = line.split("\t")
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def locate(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True) if path.exists() else []
    hits = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if len(hits) != 1:
        return None, "old text %s in %s" % ("not unique" if hits else "gone", row["file"])
    number = hits[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    moved = "" if number + 1 == int(row["line"]) else " (now line %d)" % (number + 1)
    return "".join(lines), moved


# Build and then run one unit testbench in a copy with the unit targets of the Makefile.
# Builds take one of the build slots, so that parallel builds fit in memory, and the
# timeout counts from the start of the build.
def run_test(work, bench, flist, args, build_slots):
    command = ["make", "--no-print-directory", "-f", str(ROOT / "Makefile"), "U=" + bench,
               "F=" + flist, "BUILD=obj", "JOBS=%d" % args.build_jobs, "COPT=" + args.copt,
               "PLUSARGS=+stop_on_fail"]
    binary = work / "obj/unit" / ("%s_%s" % (bench, flist.rsplit(".", 1)[0])) / ("tb_" + bench)

    # Run one target of the unit within what is left of the timeout
    def step(target, start):
        proc = subprocess.Popen(command + [target], cwd=work, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, start_new_session=True)
        try:
            output, _ = proc.communicate(timeout=max(1.0, args.timeout - (time.time() - start)))
            return ("passed" if proc.returncode == 0 else "failed"), output
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            output, _ = proc.communicate()
            return "time-out", output

    with build_slots:
        start = time.time()
        outcome, output = step("unit-build", start)
    if outcome == "passed":
        outcome, part = step("unit-run", start)
        output += part
    if not binary.exists():
        outcome = "time-out" if outcome == "time-out" else "build error"
    build_log = pathlib.Path(str(binary.parent) + ".build.log")
    log = output + (build_log.read_text() if outcome == "build error" and build_log.exists() else "")
    reasons = [line.strip() for line in output.splitlines() if VERDICT.search(line)]
    detail = reasons[0][:110] if reasons else ""
    if outcome == "time-out":
        detail = "after %d s, in the %s" % (args.timeout, "run" if binary.exists() else "build")
    shutil.rmtree(work / "obj", ignore_errors=True)
    return outcome, time.time() - start, detail, log


# Builds that fit in the memory of this machine at once, at least one
def build_slot_count(jobs):
    with open("/proc/meminfo") as meminfo:
        for line in meminfo:
            if line.startswith("MemTotal:"):
                total_gib = int(line.split()[1]) / (1024 * 1024)
                return max(1, min(jobs, int(total_gib // BUILD_GIB)))
    return 1


# Settle a survivor by its equivalence proof
def prove(name, args):
    environment = dict(os.environ, BUILD=str(pathlib.Path(args.build).resolve()))
    proof = subprocess.run([str(HERE / "equiv.sh"), name], cwd=ROOT, env=environment,
                           stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if proof.returncode == 0:
        return "equivalent", "proved by eqy"
    return "survived", "equivalence proof failed: " + proof.stdout.strip().splitlines()[-1][:80]


# Seconds that each test took in make test, to start the longest first
def read_durations():
    durations = {}
    path = ROOT / "dv/tests/durations.txt"
    for line in path.read_text().splitlines() if path.exists() else []:
        words = line.split("#", 1)[0].split()
        if len(words) == 2:
            durations[words[0]] = float(words[1])
    return durations


# Name a unit test as make test does, for example unit_wr_tracker_4 for "wr_tracker files_4.f"
def test_name(test):
    bench, flist = test.split()
    return "unit_" + bench + flist.rsplit(".", 1)[0][len("files"):]


def snapshot(build):
    tree = build / "tree"
    shutil.rmtree(tree, ignore_errors=True)
    for part in ("rtl", "dv/unit"):
        shutil.copytree(ROOT / part, tree / part)
    return tree


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build-jobs", type=int, default=2)
    # Compile mutant builds without optimization, because a build runs once and
    # its compile takes several times the CPU of its run at -O1
    parser.add_argument("--copt", default="-O0", help="C++ optimization of the testbench builds")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="ids or units, comma separated")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--check", action="store_true", help="only find every row in the tree")
    parser.add_argument("--apply", default="", help="write each selected mutant's sources under this folder")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve() / "mutants"
    rows = read_table(pathlib.Path(args.table))
    waivers = [row["id"] for row in rows if row["waiver"]]
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted or row["unit"] in wanted]
    if not rows:
        print("mutants: no row selected")
        return 1

    # Find the rows without building
    if args.check:
        missing = 0
        for row in rows:
            text, note = locate(row, ROOT)
            missing += text is None
            print("%-4s %-13s %s%s" % (row["id"], row["unit"], "not applied " if text is None else "applies", note))
        print("mutants: %d of %d rows apply" % (len(rows) - missing, len(rows)))
        return 1 if missing else 0

    # Write mutated copies of the sources for a proof
    if args.apply:
        for row in rows:
            text, note = locate(row, ROOT)
            if text is None:
                print("%s not applied: %s" % (row["id"], note))
                return 1
            target = pathlib.Path(args.apply).resolve() / row["id"]
            shutil.rmtree(target, ignore_errors=True)
            shutil.copytree(ROOT / "rtl", target / "rtl")
            (target / row["file"]).write_text(text)
            print("%s applied to a copy in %s" % (row["id"], target))
        return 0

    # Copy the sources once so every mutant sees the same tree, and share one compile cache
    build.mkdir(parents=True, exist_ok=True)
    os.environ.setdefault("CCACHE_DIR", str(build.parent / "ccache"))
    tree = snapshot(build)
    slots = build_slot_count(args.jobs)
    build_slots = threading.Semaphore(slots)
    print("mutants: %d rows, %d jobs, %d builds at once, sources copied to %s" %
          (len(rows), args.jobs, slots, tree), flush=True)
    counts = {}
    failures = []
    if len(waivers) > MAX_WAIVERS:
        failures.append("%d waivers (%s), at most %d" % (len(waivers), ", ".join(waivers), MAX_WAIVERS))

    def job(name, test, source):
        work = build / name
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(tree, work)
        if source is not None:
            (work / source[0]).write_text(source[1])
        bench, flist = test.split()
        outcome, seconds, detail, log = run_test(work, bench, flist, args, build_slots)
        (build / (name + ".log")).write_text(log)
        return outcome, seconds, detail

    # Queue the rows of each test behind its unmutated run
    waiting = {}
    for row in rows:
        text, note = locate(row, tree)
        if text is None:
            print("%-4s %-13s not applied  %s" % (row["id"], row["unit"], note), flush=True)
            counts["not applied"] = counts.get("not applied", 0) + 1
            failures.append(row["id"] + " not applied")
            continue
        waiting.setdefault(row["test"], []).append((row, text, note))

    def record(row, outcome, seconds, detail, note):
        counts[outcome] = counts.get(outcome, 0) + 1
        if outcome not in ("killed", "equivalent", "waived"):
            failures.append("%s %s" % (row["id"], outcome))
        print("%-4s %-13s %-12s %5.0f s %s%s" % (row["id"], row["unit"], outcome, seconds, detail, note),
              flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Run every unmutated test once, the longest first, so that a failing test counts
        # no kill. Its rows start only after it, so their builds find its objects in the cache.
        durations = read_durations()
        tests = sorted({row["test"] for row in rows}, key=lambda test: (-durations.get(test_name(test), 1e9), test))
        baselines = {pool.submit(job, "base_" + test.replace(" ", "_"), test, None): test for test in tests}
        pending = set(baselines)
        mutants = {}
        while pending:
            done, pending = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                outcome, seconds, detail = future.result()
                if future in baselines:
                    test = baselines[future]
                    print("base %-18s %-12s %5.0f s %s" % (test, outcome, seconds, detail), flush=True)
                    if outcome != "passed":
                        failures.append("unmutated %s %s" % (test, outcome))
                    for row, text, note in waiting.get(test, []):
                        if outcome != "passed":
                            record(row, "no verdict", 0, "unmutated test does not pass", note)
                            continue
                        mutant = pool.submit(job, row["id"], test, (row["file"], text))
                        mutants[mutant] = (row, note)
                        pending.add(mutant)
                    continue
                row, note = mutants[future]
                if outcome == "failed":
                    outcome = "killed" if detail else "no verdict"
                elif outcome == "passed" and (HERE / (row["id"] + ".eqy")).exists():
                    outcome, detail = prove(row["id"], args)
                elif outcome == "passed":
                    outcome = "waived" if row["waiver"] else "survived"
                    detail = row["waiver"]
                record(row, outcome, seconds, detail, note)

    order = ["killed", "equivalent", "survived", "waived", "build error", "time-out", "not applied", "no verdict"]
    print("mutants: " + ", ".join("%d %s" % (counts.get(name, 0), name) for name in order))
    for failure in failures:
        print("mutants: FAIL " + failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Turnings-IOCB random-seed regression of the top-level tests."""

import argparse
import concurrent.futures
import os
import pathlib
import random
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
WALL_MESSAGE = re.compile(r"watchdog: \d+ s of wall time")
CYCLE_LINE = re.compile(r"cycle (\d+):")


def read_list(path):
    entries = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            entries.append(line)
    return entries


# Randomized tests of the list, each once, with its other plusargs
def randomized_tests(path):
    tests = {}
    for entry in read_list(path):
        words = entry.split()
        if not any(w.startswith("+seed=") for w in words[1:]):
            continue
        if words[0] not in tests:
            tests[words[0]] = [w for w in words[1:] if not w.startswith("+seed=")]
    return tests


def plusarg(words, key):
    for word in words:
        if word.startswith("+%s=" % key):
            return word.split("=", 1)[1]
    return None


def command(binary, test, seed, plusargs):
    return "%s +verilator+rand+reset+2 +test=%s +seed=%d %s" % (binary, test, seed, " ".join(plusargs))


# Run one test at one seed and classify the result
def run_one(binary, test, seed, plusargs, wall, log_dir):
    cmd = command(binary, test, seed, plusargs)
    start = time.time()
    try:
        proc = subprocess.run(cmd, shell=True, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              timeout=wall, text=True)
        output = proc.stdout
        status = "PASS" if proc.returncode == 0 and ("%s: PASS" % test) in output else "FAIL"
        if status == "FAIL" and WALL_MESSAGE.search(output):
            status = "TIMEOUT"
    except subprocess.TimeoutExpired as exc:
        output = exc.stdout.decode() if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        output += "\nregress: killed after %d s of wall time\n" % wall
        status = "TIMEOUT"
    secs = time.time() - start
    (log_dir / ("%s_%d.log" % (test, seed))).write_text(output)

    # Last reported cycle and the failure line
    cycles = 0
    for match in CYCLE_LINE.finditer(output):
        cycles = int(match.group(1))
    reason = ""
    if status != "PASS":
        lines = [l for l in output.splitlines() if "FAIL" in l or "watchdog" in l or "regress:" in l]
        reason = lines[-1].strip() if lines else "no PASS line, exit without a reason"
    return test, seed, status, secs, cycles, reason


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--seeds", type=int, default=10)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--base", type=int, default=None)
    parser.add_argument("--only", default="")
    parser.add_argument("--seconds", type=int, default=900)
    parser.add_argument("--seed-list", default="", help="comma-separated seeds to run instead of drawn ones")
    args = parser.parse_args()

    build_dir = pathlib.Path(args.build).resolve()
    binary = build_dir / "tb" / "Vtb_top"
    if not binary.exists():
        print("regress: FAIL, %s is missing (make top-build)" % binary)
        return 1
    log_dir = build_dir / "regress"
    log_dir.mkdir(parents=True, exist_ok=True)

    tests = randomized_tests(ROOT / "dv/tests/top_tests.txt")
    if args.only:
        tests = {name: plus for name, plus in tests.items() if re.search(args.only, name)}
    if not tests or (args.seeds < 1 and not args.seed_list):
        print("regress: FAIL, no randomized test or no seed to run")
        return 1

    # Draw the seeds from a recorded base, unless they are given
    base = args.base if args.base is not None else random.SystemRandom().randrange(1, 1 << 31)
    draw = random.Random(base)
    seeds = []
    while len(seeds) < args.seeds and not args.seed_list:
        seed = draw.randrange(1, 1 << 31)
        if seed not in seeds:
            seeds.append(seed)
    if args.seed_list:
        seeds = [int(s) for s in args.seed_list.split(",") if s.strip()]
    print("regress: base %d, %d seeds per test, %d tests, %d jobs" % (base, len(seeds), len(tests), args.jobs))
    print("regress: seeds %s" % " ".join(str(s) for s in seeds), flush=True)
    if not args.seed_list:
        print("regress: rerun the same set with REGRESS_BASE=%d" % base, flush=True)

    # The wall-clock limit is a backstop above each test's own, and is reported as a time-out
    jobs = []
    for seed in seeds:
        for test, plus in tests.items():
            own = int(plusarg(plus, "seconds") or 120)
            seconds = max(own, args.seconds)
            plusargs = [p for p in plus if not p.startswith("+seconds=")] + ["+seconds=%d" % seconds]
            jobs.append((test, seed, plusargs, seconds + 60))

    started = time.time()
    results = []
    total = len(jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, binary, test, seed, plus, wall, log_dir): (test, seed, plus)
                   for test, seed, plus, wall in jobs}
        for future in concurrent.futures.as_completed(futures):
            test, seed, status, secs, cycles, reason = future.result()
            results.append((test, seed, status, secs, cycles, reason, futures[future][2]))
            print("[%d/%d] %-36s seed %-10d %-7s %6.1f s %9d cycles %s" %
                  (len(results), total, test, seed, status, secs, cycles, reason), flush=True)

    # Summary per test
    print("\n%-36s %5s %5s %5s %7s %8s %8s %10s" % ("test", "runs", "pass", "fail", "timeout", "mean s",
                                                  "max s", "max cycles"))
    for test in tests:
        mine = [r for r in results if r[0] == test]
        times = [r[3] for r in mine]
        print("%-36s %5d %5d %5d %7d %8.1f %8.1f %10d" % (
            test, len(mine), sum(r[2] == "PASS" for r in mine), sum(r[2] == "FAIL" for r in mine),
            sum(r[2] == "TIMEOUT" for r in mine), sum(times) / len(times), max(times),
            max(r[4] for r in mine)))

    # Every failing seed with its rerun command
    bad = sorted((r for r in results if r[2] != "PASS"), key=lambda r: (r[0], r[1]))
    for test, seed, status, secs, cycles, reason, plus in bad:
        print("\n%s %s seed %d: %s" % (status, test, seed, reason))
        print("  log:   %s" % (log_dir / ("%s_%d.log" % (test, seed))))
        print("  rerun: %s" % command(binary, test, seed, plus))
    passed = sum(r[2] == "PASS" for r in results)
    print("\nregress: base %d, %d runs, %d passed, %d failed, %d timed out in %.0f s" % (
        base, len(results), passed, sum(r[2] == "FAIL" for r in results),
        sum(r[2] == "TIMEOUT" for r in results), time.time() - started))
    return 0 if passed == len(results) == total else 1


if __name__ == "__main__":
    sys.exit(main())

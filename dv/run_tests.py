#!/usr/bin/env python3
"""Turnings-IOCB test runner."""

import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent


def read_list(path):
    entries = []
    if not path.exists():
        return entries
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            entries.append(line)
    return entries


# Seconds that each test took, to start the longest first. A test not listed counts as the longest.
def read_durations(path):
    durations = {}
    for entry in read_list(path):
        name, seconds = entry.split()
        durations[name] = float(seconds)
    return durations


# Run the steps of one test, each (command, time-out), stopping at the first failure
def run(name, steps, log_dir):
    start = time.time()
    log = log_dir / (name + ".log")
    output = ""
    ok = True
    reason = ""
    for command, timeout in steps:
        try:
            proc = subprocess.run(command, shell=True, cwd=ROOT, stdout=subprocess.PIPE,
                                  stderr=subprocess.STDOUT, timeout=timeout, text=True)
            output += proc.stdout
            ok = proc.returncode == 0
            reason = "" if ok else "exit %d" % proc.returncode
        except subprocess.TimeoutExpired as exc:
            output += exc.stdout.decode() if isinstance(exc.stdout, bytes) else (exc.stdout or "")
            ok = False
            reason = "wall-clock time-out after %d s" % timeout
        if not ok:
            break
    log.write_text(output)
    return name, ok, reason, time.time() - start, output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--build-timeout", type=int, default=1200)
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    build_dir = pathlib.Path(args.build).resolve()
    log_dir = build_dir / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    # A known issue is the test's name as reported here, then the reason
    known = set(e.split()[0] for e in read_list(ROOT / "dv/tests/known_issues.txt"))
    started = time.time()

    # With COVERAGE=1 every test writes its own data file, so remove those of an earlier run
    coverage = os.environ.get("COVERAGE", "0") == "1"
    top_binary = build_dir / "tb" / ("Vtb_top_cov" if coverage else "Vtb_top")
    cov_dir = build_dir / "coverage"
    if coverage:
        cov_dir.mkdir(parents=True, exist_ok=True)
        print("coverage: data files in %s" % cov_dir, flush=True)

    # Collect unit tests, one per testbench folder
    tests = []
    for flist in sorted((ROOT / "dv/unit").glob("*/files*.f")):
        unit = flist.parent.name
        suffix = flist.stem[len("files"):]
        make = "make --no-print-directory %%s U=%s F=%s BUILD=%s" % (unit, flist.name, build_dir)
        tests.append(("unit_" + unit + suffix,
                      [(make % "unit-build", args.build_timeout), (make % "unit-run", args.timeout)]))

    # Build the top-level testbench once, beside the unit tests
    top_list = read_list(ROOT / "dv/tests/top_tests.txt")

    # A test listed again at another seed is named by that seed
    top_names = []
    seen = []
    for entry in top_list:
        test, _, plusargs = entry.partition(" ")
        name = "top_" + test
        if test in seen:
            seed = [p for p in plusargs.split() if p.startswith("+seed=")]
            name += "_seed" + seed[0].split("=", 1)[1] if seed else "_%d" % seen.count(test)
        seen.append(test)
        top_names.append(name)
    top_list = list(zip(top_names, top_list))
    if args.only:
        units = [t for t in tests if args.only in t[0]]
        top_list = [(n, e) for n, e in top_list if args.only in n]
    else:
        units = tests

    # Start the longest tests first, so that no long one is left alone at the end
    durations = read_durations(ROOT / "dv/tests/durations.txt")
    units.sort(key=lambda test: -durations.get(test[0], float("inf")))
    top_list.sort(key=lambda test: -durations.get(test[0], float("inf")))
    if coverage:
        names = [name for name, _ in units] + [n for n, _ in top_list]
        for name in names:
            (cov_dir / (name + ".dat")).unlink(missing_ok=True)

    results = []

    def report(name, ok, reason, secs, output):
        tag = "PASS" if ok else ("KNOWN" if name in known else "FAIL")
        print("%-40s %-5s %6.1f s %s" % (name, tag, secs, reason), flush=True)
        for line in output.splitlines():
            if line.startswith(("perf_", "snoop_bound", "measure:")):
                print("    " + line)
        if tag == "FAIL":
            print("\n".join("    | " + l for l in output.splitlines()[-20:]))
        results.append((name, tag, secs))

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = set()
        build = None
        if top_list:
            # Give the top-level build every job, because its tests wait for it
            print("building top-level testbench", flush=True)
            build = pool.submit(run, "top_build",
                                [("make --no-print-directory top-build BUILD=%s JOBS=%d" % (build_dir, args.jobs),
                                  args.build_timeout)], log_dir)
            pending.add(build)
        for name, cmd in units:
            pending.add(pool.submit(run, name, cmd, log_dir))
        while pending:
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                name, ok, reason, secs, output = future.result()
                if future is build:
                    print("top_build: %s (%.0f s)" % ("ok" if ok else "FAILED " + reason, secs),
                          flush=True)
                    if not ok:
                        print("\n".join(output.splitlines()[-30:]))
                    # Queue the top-level tests now that their binary exists
                    for top_name, entry in top_list:
                        test, _, plusargs = entry.partition(" ")
                        if ok:
                            cmd = "%s +verilator+rand+reset+2 +test=%s %s" % (top_binary, test, plusargs)
                            if coverage:
                                cmd += " +verilator+coverage+file+%s/%s.dat" % (cov_dir, top_name)
                        else:
                            cmd = "echo 'top-level testbench did not build'; false"
                        pending.add(pool.submit(run, top_name, [(cmd, args.timeout)], log_dir))
                    continue
                report(name, ok, reason, secs, output)

    passed = sum(1 for _, tag, _ in results if tag == "PASS")
    failed = sum(1 for _, tag, _ in results if tag == "FAIL")
    known_failed = sorted(name for name, tag, _ in results if tag == "KNOWN")
    fixed = sorted(name for name, tag, _ in results if tag == "PASS" and name in known)
    missing = [] if args.only else sorted(known - {name for name, _, _ in results})
    if known_failed:
        print("known issues still failing: " + ", ".join(known_failed))
    if fixed:
        print("known issues now passing: " + ", ".join(fixed))
    if missing:
        print("known issues naming no test: " + ", ".join(missing))
    # Keep this run's times beside the logs, in the form of the durations list
    (log_dir / "durations.txt").write_text("".join("%s %.0f\n" % (name, secs) for name, _, secs in results))
    print("known issues: %d" % len(known_failed))
    print("%d passed, %d failed in %.0f s" % (passed, failed, time.time() - started))
    if not results:
        print("no test ran")
        return 1
    return 1 if failed or missing else 0


if __name__ == "__main__":
    sys.exit(main())

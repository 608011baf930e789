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


def run(name, command, timeout, log_dir):
    start = time.time()
    log = log_dir / (name + ".log")
    try:
        proc = subprocess.run(command, shell=True, cwd=ROOT, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, timeout=timeout, text=True)
        output = proc.stdout
        ok = proc.returncode == 0
        reason = "" if ok else "exit %d" % proc.returncode
    except subprocess.TimeoutExpired as exc:
        output = exc.stdout.decode() if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        ok = False
        reason = "wall-clock time-out after %d s" % timeout
    log.write_text(output)
    return name, ok, reason, time.time() - start, output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    log_dir = build / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    known = set(read_list(ROOT / "dv/tests/known_issues.txt"))

    # Collect unit tests, one per testbench folder
    tests = []
    for flist in sorted((ROOT / "dv/unit").glob("*/files*.f")):
        unit = flist.parent.name
        suffix = flist.stem[len("files"):]
        tests.append(("unit_" + unit + suffix,
                      "make --no-print-directory unit U=%s F=%s BUILD=%s" % (unit, flist.name, build)))

    # Build the top-level testbench once
    top_list = read_list(ROOT / "dv/tests/top_tests.txt")
    top_ok = True
    if top_list:
        print("building top-level testbench", flush=True)
        name, top_ok, reason, secs, output = run(
            "top_build", "make --no-print-directory top-build BUILD=%s" % build, 1200, log_dir)
        print("top_build: %s (%.0f s)" % ("ok" if top_ok else "FAILED " + reason, secs), flush=True)
        if not top_ok:
            print("\n".join(output.splitlines()[-30:]))
    for entry in top_list:
        name, _, plusargs = entry.partition(" ")
        if top_ok:
            command = "%s/tb/Vtb_top +verilator+rand+reset+2 +test=%s %s" % (build, name, plusargs)
        else:
            command = "echo 'top-level testbench did not build'; false"
        tests.append(("top_" + name, command))

    if args.only:
        tests = [t for t in tests if args.only in t[0]]

    # Run everything, reporting each result as it lands
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, name, cmd, args.timeout, log_dir) for name, cmd in tests]
        for future in concurrent.futures.as_completed(futures):
            name, ok, reason, secs, output = future.result()
            tag = "PASS" if ok else ("KNOWN" if name in known else "FAIL")
            print("%-40s %-5s %6.1f s %s" % (name, tag, secs, reason), flush=True)
            for line in output.splitlines():
                if line.startswith(("perf_", "snoop_bound", "measure:")):
                    print("    " + line)
            if tag == "FAIL":
                print("\n".join("    | " + l for l in output.splitlines()[-20:]))
            results.append((name, tag))

    passed = sum(1 for _, tag in results if tag == "PASS")
    failed = sum(1 for _, tag in results if tag == "FAIL")
    known_failed = sorted(name for name, tag in results if tag == "KNOWN")
    fixed = sorted(name for name, tag in results if tag == "PASS" and name in known)
    missing = sorted(known - {name for name, _ in results})
    if known_failed:
        print("known issues still failing: " + ", ".join(known_failed))
    if fixed:
        print("known issues now passing: " + ", ".join(fixed))
    if missing:
        print("known issues naming no test: " + ", ".join(missing))
    print("known issues: %d" % len(known_failed))
    print("%d passed, %d failed" % (passed, failed))
    if not results:
        print("no test ran")
        return 1
    return 1 if failed or missing else 0


if __name__ == "__main__":
    sys.exit(main())

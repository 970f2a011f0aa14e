#!/usr/bin/env python3
"""Run the unit, model and top-level tests and summarize them.

A test listed in dv/tests/known_failures.txt still runs. Its failure is
reported as known, and does not fail the run, only when its log holds the
line given in the list, so a time-out or any other failure still fails.
"""
import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
KNOWN = ROOT / "dv" / "tests" / "known_failures.txt"


def known_failures():
    """NAME | line the failing log must hold | reason"""
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                fields = [field.strip() for field in line.split("|")]
                if len(fields) != 3 or not all(fields):
                    raise SystemExit(f"{KNOWN.relative_to(ROOT)}: bad line: {line}")
                known[fields[0]] = (fields[1], fields[2])
    return known


def is_known(known, name, ok, log):
    if ok or name not in known:
        return False
    lines = log.read_text(errors="replace").splitlines()
    return any(line.strip() == known[name][0] for line in lines)


def run(name, command, log_dir, timeout):
    log = log_dir / f"{name}.log"
    start = time.time()
    with open(log, "w") as out:
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=timeout)
            ok = result.returncode == 0
            why = "" if ok else f"exit {result.returncode}"
        except subprocess.TimeoutExpired:
            ok, why = False, f"wall-clock limit of {timeout} s"
    return name, ok, why, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--units", default="")
    parser.add_argument("--top", default="")
    parser.add_argument("--make", default="", help="further make targets run as tests")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=2400)
    args = parser.parse_args()

    log_dir = ROOT / args.build / "test"
    log_dir.mkdir(parents=True, exist_ok=True)
    make = ["make", "--no-print-directory", f"BUILD={args.build}", f"SEED={args.seed}"]

    first = [("model", make + ["test-model"])]
    first += [(f"unit-{u}", make + [f"unit-{u}"]) for u in args.units.split()]
    first += [(f"make-{m}", make + [m]) for m in args.make.split()]
    tops = [(f"top-{t}", ["dv/tb/run_top.sh", t, args.seed]) for t in args.top.split()]

    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(run, n, c, log_dir, args.timeout) for n, c in first]
        # The top-level binary is built once by the first case, then shared
        if tops:
            results.append(run(*tops[0], log_dir, args.timeout))
            jobs += [pool.submit(run, n, c, log_dir, args.timeout) for n, c in tops[1:]]
        results += [j.result() for j in jobs]

    known = known_failures()
    passed = failed = unexpected = 0
    for name, ok, why, seconds, log in sorted(results):
        if ok:
            passed += 1
            note = "  (listed as a known failure, now passes)" if name in known else ""
            print(f"PASS  {name:32s} {seconds:7.1f} s{note}")
        else:
            failed += 1
            if is_known(known, name, ok, log):
                print(f"KNOWN {name:32s} {seconds:7.1f} s  {why}: {known[name][1]}")
            else:
                unexpected += 1
                listed = ", not the listed known failure" if name in known else ""
                print(f"FAIL  {name:32s} {seconds:7.1f} s  {why}{listed}, log {log.relative_to(ROOT)}")
                tail = log.read_text(errors="replace").splitlines()[-15:]
                print("\n".join("      " + line for line in tail))
    if not results:
        print("no test ran")
        return 1
    print(f"{failed - unexpected} of the failures are known and listed in "
          f"{KNOWN.relative_to(ROOT)}")
    print(f"test: {passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())

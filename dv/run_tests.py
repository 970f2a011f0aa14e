#!/usr/bin/env python3
"""Run the model tests, the checks and every unit and top-level test, and summarize them.

Every unit and top-level test runs once, in the coverage build of
dv/coverage/coverage.py, and takes its verdict from that run. A test listed
in dv/tests/known_failures.txt still runs. Its failure is reported as known,
and does not fail the run, only when its log holds the line given in the
list, so a time-out or any other failure still fails.
"""
import argparse
import pathlib
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
KNOWN = ROOT / "dv" / "tests" / "known_failures.txt"
sys.path.insert(0, str(ROOT / "dv" / "coverage"))
from process import run_timed  # noqa: E402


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
    if ok or name not in known or not log.exists():
        return False
    lines = log.read_text(errors="replace").splitlines()
    return any(line.strip() == known[name][0] for line in lines)


class Step:
    def __init__(self, name, command, log, timeout):
        self.name = name
        self.command = command
        self.log = log
        self.timeout = timeout
        self.ok = False
        self.why = "not run"
        self.wall = self.cpu = 0.0

    def run(self):
        with open(self.log, "w") as out:
            status, self.wall, self.cpu = run_timed(self.command, out, ROOT, timeout=self.timeout)
        self.ok = status == 0
        self.why = "" if self.ok else (f"wall-clock limit of {self.timeout} s" if status is None
                                       else f"exit {status}")


def test_results(tests, verdicts, step):
    """One result per requested test from the coverage run's verdicts."""
    found = {}
    if verdicts.exists():
        for line in verdicts.read_text().splitlines():
            name, verdict, why, wall, cpu, log = line.split("\t")
            found[name] = (verdict == "PASS", why, float(wall), float(cpu), ROOT / log)
    missing = f"no verdict from the coverage run ({step.why or 'see its log'})"
    return [(name,) + found.get(name, (False, missing, 0.0, 0.0, step.log)) for name in tests]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--units", default="")
    parser.add_argument("--top", default="")
    parser.add_argument("--make", default="", help="checks run beside the tests (make targets)")
    parser.add_argument("--jobs", type=int, default=2, help="tests run at a time")
    parser.add_argument("--timeout", type=int, default=5400, help="wall seconds per check")
    args = parser.parse_args()

    start = time.time()
    log_dir = ROOT / args.build / "test"
    log_dir.mkdir(parents=True, exist_ok=True)
    make = ["make", "--no-print-directory", f"BUILD={args.build}", f"SEED={args.seed}", f"JOBS={args.jobs}"]
    checks = args.make.split()

    # The tests and the coverage figures come from one run. The model tests
    # and the other checks run one after another beside it.
    verdicts = log_dir / "verdicts.tsv"
    verdicts.unlink(missing_ok=True)
    tests_step = Step("tests", [sys.executable, "dv/coverage/coverage.py", "--build",
                                f"{args.build}/coverage", "--seed", args.seed, "--jobs", str(args.jobs),
                                "--units", args.units, "--top", args.top,
                                "--verdicts", str(verdicts)],
                      log_dir / "coverage.log", None)
    others = [Step("model", make + ["test-model"], log_dir / "model.log", args.timeout)]
    others += [Step(f"make-{check}", make + [check], log_dir / f"make-{check}.log", args.timeout)
               for check in checks if check != "coverage"]
    lane = threading.Thread(target=lambda: [step.run() for step in others])
    lane.start()
    tests_step.run()
    lane.join()

    tests = [f"unit-{unit}" for unit in args.units.split()] + [f"top-{case}" for case in args.top.split()]
    results = test_results(tests, verdicts, tests_step)
    results += [(step.name, step.ok, step.why, step.wall, step.cpu, step.log) for step in others]
    if "coverage" in checks:
        results.append(("make-coverage", tests_step.ok, tests_step.why, tests_step.wall, tests_step.cpu,
                        tests_step.log))

    known = known_failures()
    passed = failed = unexpected = 0
    for name, ok, why, wall, cpu, log in sorted(results):
        timing = f"{wall:7.0f} s {cpu:7.0f} s CPU"
        if ok:
            passed += 1
            note = "  (listed as a known failure, now passes)" if name in known else ""
            print(f"PASS  {name:32s} {timing}{note}")
        else:
            failed += 1
            if is_known(known, name, ok, log):
                print(f"KNOWN {name:32s} {timing}  {why}: {known[name][1]}")
            else:
                unexpected += 1
                listed = ", not the listed known failure" if name in known else ""
                print(f"FAIL  {name:32s} {timing}  {why}{listed}, log {log.relative_to(ROOT)}")
                tail = log.read_text(errors="replace").splitlines()[-15:] if log.exists() else []
                print("\n".join("      " + line for line in tail))
    if not results:
        print("no test ran")
        return 1
    print(f"{failed - unexpected} of the failures are known and listed in "
          f"{KNOWN.relative_to(ROOT)}")
    print(f"test: {passed} passed, {failed} failed")

    # CPU is the user plus system time of a step's processes. Two cores need
    # at least half the total, and no more than all of it while one is busy.
    steps = [tests_step] + others
    cpu = sum(step.cpu for step in steps)
    print(f"\n{'step':20s} {'wall':>9s} {'CPU':>9s}")
    for step in steps:
        print(f"{step.name:20s} {step.wall:7.0f} s {step.cpu:7.0f} s")
    print(f"{'total':20s} {time.time() - start:7.0f} s {cpu:7.0f} s")
    print(f"two cores: {cpu / 2:.0f} to {cpu:.0f} s wall, lint and elab not included")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())

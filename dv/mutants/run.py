#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/table.tsv to a copy and run its test.

These faults are deliberate test bugs. Each runs in its own copy under
build/mutants/, never in the product tree. A mutant is killed when its test
fails, including by the testbench's cycle watchdog; a build error, a
wall-clock time-out or a simulator abort is not a kill, and neither is the
failure of a test that also fails on the unmutated copy. Rows named in
dv/mutants/proved.txt (proved equivalent by make mutant-proofs) or
dv/mutants/waivers.txt may survive.
"""
import argparse
import concurrent.futures
import pathlib
import re
import resource
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
PROVED = ROOT / "dv" / "mutants" / "proved.txt"


def listed(path):
    if not path.exists():
        return {}
    rows = {}
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            name, _, reason = line.partition(" ")
            rows[name] = reason
    return rows


def command(test):
    if test.startswith("unit-"):
        return ["make", "--no-print-directory", "BUILD=build", test]
    return ["dv/tb/run_top.sh", test[len("top-"):], "1"]


def limit_memory():
    # A mutant can turn a loop endless; keep its memory bounded
    resource.setrlimit(resource.RLIMIT_AS, (6 << 30, 6 << 30))


def run_copy(name, test, out_dir, timeout, mutation=None):
    """Run test on a copy of the tree, with one line changed where given.
    Returns a verdict for a mutant, or "passed"/"failed" for the baseline."""
    copy = out_dir / name
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for part in ("rtl", "dv", "Makefile"):
        source = ROOT / part
        if source.is_dir():
            shutil.copytree(source, copy / part,
                            ignore=shutil.ignore_patterns("__pycache__", "cases"))
        else:
            shutil.copy(source, copy / part)
    (copy / "dv" / "tests" / "cases").mkdir(exist_ok=True)
    if mutation is not None:
        file_name, number, old, new = mutation
        target = copy / file_name
        lines = target.read_text().splitlines()
        # An edit above the line moves it; the nearest line with the same
        # text is the same mutant
        places = [i for i, line in enumerate(lines) if line.strip() == old]
        if not places:
            return "line gone"
        index = min(places, key=lambda i: abs(i - (int(number) - 1)))
        indent = re.match(r"\s*", lines[index]).group(0)
        lines[index] = indent + new
        target.write_text("\n".join(lines) + "\n")
    log = copy / "mutant.log"
    try:
        with open(log, "w") as out:
            result = subprocess.run(command(test), cwd=copy, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=timeout,
                                    preexec_fn=limit_memory)
    except subprocess.TimeoutExpired:
        return "time-out (not a kill)"
    if mutation is None:
        return "passed" if result.returncode == 0 else "failed"
    text = log.read_text(errors="replace")
    if result.returncode == 0:
        return "survived"
    if re.search(r"FAIL \S+: build$|FAIL \S+: testbench build failed", text, re.M):
        return "build error (not a kill)"
    # A simulator that dies before a check fails has caught nothing
    if re.search(r"terminate called|std::bad_alloc|Segmentation fault|\bAborted\b", text):
        return "simulator abort (not a kill)"
    return "killed"


def run_one(row, out_dir, timeout):
    ident, file_name, number, _, _, old, new, test = row
    return ident, run_copy(ident, test, out_dir, timeout, (file_name, number, old, new)), test


def baseline(test, out_dir, timeout):
    return test, run_copy(f"unmutated_{test}", test, out_dir, timeout)


def result_line(ident, verdict, test, note=""):
    return f"{ident}  {verdict:26s} {test}{note}"


def summary_line(bad):
    return f"mutants neither killed, proved nor waived: {' '.join(bad) or 'none'}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", default="", help="run only rows of these tests")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    rows = [line.split("\t") for line in TABLE.read_text().splitlines()
            if line and not line.startswith(("#", "id\t"))]
    chosen = set(args.tests.split())
    if chosen:
        rows = [r for r in rows if r[7] in chosen]
    out_dir = ROOT / "build" / "mutants"
    out_dir.mkdir(parents=True, exist_ok=True)
    # Each test runs once unmutated, and a test that fails there kills
    # nothing
    tests = sorted({r[7] for r in rows})
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        clean = dict(pool.map(lambda t: baseline(t, out_dir, args.timeout), tests))
        live = [r for r in rows if clean[r[7]] == "passed"]
        results = list(pool.map(lambda r: run_one(r, out_dir, args.timeout), live))
    results += [(r[0], f"test {clean[r[7]]} unmutated (not a kill)", r[7]) for r in rows if clean[r[7]] != "passed"]
    for test in tests:
        print(f"unmutated {test}: {clean[test]}")

    waived = listed(WAIVERS)
    proved = listed(PROVED)
    bad = []
    for ident, verdict, test in results:
        note = ""
        if verdict != "killed":
            if verdict == "survived" and ident in proved:
                note = f"  proved equivalent: {proved[ident]}"
            elif verdict == "survived" and ident in waived:
                note = f"  waived: {waived[ident]}"
            else:
                bad.append(ident)
        print(result_line(ident, verdict, test, note))
    killed = sum(1 for _, v, _ in results if v == "killed")
    print(f"mutants: {killed} passed, {len(results) - killed} failed")
    print(summary_line(bad))
    if not results:
        print("no mutant ran")
        return 1
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over the unit and top-level tests."""
import argparse
import collections
import concurrent.futures
import os
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
TARGET = 90.0
TIMEOUT = 2400

# The flags of dv/tb/run_top.sh and of the Makefile's unit rule, plus coverage
COMMON = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user", "-j", "2",
          "-Irtl", "--x-assign", "unique", "--x-initial", "unique",
          "-Wno-fatal", "-Wno-lint", "-Wno-style"]
TOP_FILES = ["-f", "dv/tb/top.f", "dv/checkers/gsic_cover.sv"]


def build(name, binary, args, sources, log):
    # Rebuild when a source is newer than the binary or the command changed
    stamp = binary.parent / "command.txt"
    files = [p for d in sources for p in ([ROOT / d] if (ROOT / d).is_file() else (ROOT / d).rglob("*"))]
    newest = max(p.stat().st_mtime for p in files if p.is_file())
    if (binary.exists() and binary.stat().st_mtime > newest and stamp.exists()
            and stamp.read_text() == " ".join(args)):
        return True
    print(f"building {binary.relative_to(ROOT)}", flush=True)
    with open(log, "w") as out:
        ok = subprocess.run(["verilator"] + args, cwd=ROOT, stdout=out,
                            stderr=subprocess.STDOUT).returncode == 0
    if ok:
        stamp.write_text(" ".join(args))
    else:
        print(f"FAIL {name}: build, see {log.relative_to(ROOT)}")
    return ok


def listed(file_list):
    words = (ROOT / file_list).read_text().split()
    return [word for word in words if not word.startswith(("-", "+")) and (ROOT / word).is_file()]


def run(name, commands, log, pass_line, data):
    data.unlink(missing_ok=True)
    result = run_checked(name, commands, log, pass_line, data)
    if not result[1]:
        data.unlink(missing_ok=True)
    return result


def run_checked(name, commands, log, pass_line, data):
    with open(log, "w") as out:
        for command, env in commands:
            try:
                status = subprocess.run(command, cwd=ROOT, env=env, stdout=out,
                                        stderr=subprocess.STDOUT, timeout=TIMEOUT).returncode
            except subprocess.TimeoutExpired:
                return name, False, f"wall-clock limit of {TIMEOUT} s"
            if status != 0:
                return name, False, f"exit {status}"
    if pass_line not in log.read_text().splitlines():
        return name, False, "no PASS line"
    if not data.exists():
        return name, False, "no coverage data written"
    return name, True, ""


def parse(path):
    points = []
    for line in path.read_text().splitlines():
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
        points.append((fields, int(count)))
    return points


def load_exclusions():
    # FILE:LINE POINT reason, where POINT is the point's label (if, else, case, cond_then ...)
    rules = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split(None, 2)
        path, _, where = words[0].rpartition(":")
        if len(words) < 3 or not path or not where.isdigit():
            sys.exit(f"FAIL coverage: {EXCLUSIONS.name} line {number} needs FILE:LINE POINT and a reason")
        rules.append((path, int(where), words[1], words[2]))
    return rules


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--only", nargs="*", help="run only these tests (top case or unit-NAME)")
    parser.add_argument("--report-only", action="store_true",
                        help="no build or run, report on the data the last run left")
    args = parser.parse_args()

    build_dir = ROOT / args.build
    data_dir = build_dir / "data"
    for folder in (build_dir / "top", build_dir / "cases", data_dir):
        folder.mkdir(parents=True, exist_ok=True)
    seed = args.seed
    failures = []

    if args.report_only:
        data = sorted(str(path) for path in data_dir.glob("*.dat"))
        failures.append("report only, no tests run")
        return report(build_dir, data, failures)

    # Binaries
    top_binary = build_dir / "top" / "obj" / "Vgsic_tb_top"
    top_ok = build("top", top_binary, COMMON + TOP_FILES + ["--top-module", "gsic_tb_top", "-Mdir",
                   str(top_binary.parent)], ["rtl", "dv/tb", "dv/checkers"], build_dir / "top" / "build.log")
    units = sorted(p.name for p in (ROOT / "dv" / "units").iterdir() if (p / "files.f").exists())
    cases = [line.split("#", 1)[0].split()[0] for line in (ROOT / "dv" / "tests" / "top_tests.txt")
             .read_text().splitlines() if line.split("#", 1)[0].strip()]
    if args.only:
        units = [u for u in units if f"unit-{u}" in args.only]
        cases = [c for c in cases if c in args.only]
    if not top_ok:
        failures.append("top-level build")
        cases = []

    # Top-level cases run while the unit binaries build, at most --jobs runs at a time
    pool = concurrent.futures.ThreadPoolExecutor(args.jobs)
    jobs = []
    model_env = dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))
    for case in cases:
        folder = build_dir / "cases" / case
        generate = ([sys.executable, "-m", "gsic_model.cases", case, "--out", str(folder)], model_env)
        simulate = ([str(top_binary), f"+case={folder}", "+verilator+rand+reset+2", f"+seed={seed}",
                     f"+verilator+seed+{seed}", f"+verilator+coverage+file+{data_dir / case}.dat"], None)
        job = (case, [generate, simulate], build_dir / "cases" / f"{case}.log", f"PASS {case}",
               data_dir / f"{case}.dat")
        jobs.append((job, pool.submit(run, *job)))
    for unit in units:
        folder = build_dir / "unit" / unit
        folder.mkdir(parents=True, exist_ok=True)
        binary = folder / "obj" / f"Vtb_{unit}"
        if not build(f"unit-{unit}", binary, COMMON + ["-O2", "-f", f"dv/units/{unit}/files.f",
                     "--top-module", f"tb_{unit}", "-Mdir", str(binary.parent)],
                     ["rtl", f"dv/units/{unit}"] + listed(f"dv/units/{unit}/files.f"), folder / "build.log"):
            failures.append(f"unit-{unit} build")
            continue
        commands = []
        if (ROOT / "dv" / "units" / unit / "gen.py").exists():
            commands.append(([sys.executable, f"dv/units/{unit}/gen.py", str(folder)], None))
        commands.append(([str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                          f"+build={folder}", f"+verilator+coverage+file+{data_dir}/unit-{unit}.dat"], None))
        job = (f"unit-{unit}", commands, folder / "run.log", f"PASS tb_{unit}", data_dir / f"unit-{unit}.dat")
        jobs.append((job, pool.submit(run, *job)))
    pool.shutdown()

    results = [future.result() for _, future in jobs]
    for name, ok, why in sorted(results):
        print(f"{'PASS' if ok else 'FAIL'}  {name}{'' if ok else '  (' + why + ', not counted)'}")
        if not ok:
            failures.append(name)
    data = [str(job[4]) for (job, _), (_, ok, _) in zip(jobs, results) if ok]
    if args.only:
        failures.append("partial run (--only)")
    return report(build_dir, data, failures)


def report(build_dir, data, failures):
    if not data:
        print("FAIL coverage: no run produced coverage data")
        return 1

    # Merge every passing run
    merged = build_dir / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + data, cwd=ROOT, check=True)

    # RTL points merged over instances, testbench and checker files left out
    rules = load_exclusions()
    rtl = collections.OrderedDict()
    user = collections.OrderedDict()
    for fields, count in parse(merged):
        if fields["t"] == "user":
            key = (fields["f"], int(fields["l"]), fields["o"])
            user[key] = user.get(key, 0) + count
        elif fields["t"] in ("line", "branch") and fields["f"].startswith("rtl/"):
            key = (fields["f"], int(fields["l"]), fields["n"], fields["t"], fields["o"], fields.get("S", ""))
            rtl[key] = rtl.get(key, 0) + count

    excluded = {}
    used_rules = set()
    for key in list(rtl):
        for index, (path, line, label, _) in enumerate(rules):
            if key[0] == path and key[1] == line and key[4] == label:
                excluded[key] = rtl.pop(key)
                used_rules.add(index)
                break
    for index, (path, line, label, _) in enumerate(rules):
        if index not in used_rules:
            failures.append(f"exclusion {path}:{line} {label} matches no coverage point")
    for key, count in excluded.items():
        if count:
            failures.append(f"excluded point {key[0]}:{key[1]} {key[4]} was hit {count} times")

    # Filtered data for verilator_coverage's own summary and annotation
    filtered = build_dir / "rtl.dat"
    with open(filtered, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for (path, line, column, kind, comment, span), count in rtl.items():
            unit = pathlib.Path(path).stem
            fields = [("f", path), ("l", line), ("n", column), ("t", kind), ("page", f"v_{kind}/{unit}"),
                      ("o", comment), ("S", span), ("h", unit)]
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields)
            out.write(f"C '{key}' {count}\n")
    annotate = build_dir / "annotate"
    summary = subprocess.run(["verilator_coverage", "--annotate", str(annotate), str(filtered)],
                             cwd=ROOT, capture_output=True, text=True, check=True).stdout

    # Per-file table
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, line, column, kind, comment, span), count in rtl.items():
        row = table[path]
        offset = 0 if kind == "line" else 2
        row[offset + 1] += 1
        row[offset] += 1 if count else 0
    print(f"\n{'RTL file':28s} {'lines':>16s} {'branches':>16s}")
    total = [0, 0, 0, 0]
    for path in sorted(table):
        row = table[path]
        total = [a + b for a, b in zip(total, row)]
        print(f"{path:28s} {row[0]:5d}/{row[1]:5d} {percent(row[0], row[1]):5.1f}% "
              f"{row[2]:5d}/{row[3]:5d} {percent(row[2], row[3]):5.1f}%")
    line_pct, branch_pct = percent(total[0], total[1]), percent(total[2], total[3])
    print(f"{'total':28s} {total[0]:5d}/{total[1]:5d} {line_pct:5.1f}% "
          f"{total[2]:5d}/{total[3]:5d} {branch_pct:5.1f}%")
    print(f"{len(excluded)} points excluded by {EXCLUSIONS.relative_to(ROOT)}")
    print("verilator_coverage on the RTL points:")
    print("\n".join(line for line in summary.splitlines() if "line" in line or "branch" in line))

    # Uncovered points
    missed = sorted(key for key, count in rtl.items() if not count)
    with open(build_dir / "uncovered.txt", "w") as out:
        for path, line, column, kind, comment, span in missed:
            out.write(f"{path}:{line} {kind} {comment}\n")
    print(f"\n{len(missed)} uncovered points in {(build_dir / 'uncovered.txt').relative_to(ROOT)}, "
          f"annotated sources in {annotate.relative_to(ROOT)}")

    # Cover properties
    print("\nCover properties")
    for (path, line, label), count in sorted(user.items()):
        print(f"{count:10d}  {path}:{line} {label}")
        if not count:
            failures.append(f"cover {path}:{line} {label} not hit")

    if line_pct < TARGET:
        failures.append(f"line coverage {line_pct:.1f}% below {TARGET:.0f}%")
    if branch_pct < TARGET:
        failures.append(f"branch coverage {branch_pct:.1f}% below {TARGET:.0f}%")
    if failures:
        print("FAIL coverage: " + "; ".join(failures))
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, subprocess.CalledProcessError) as error:
        print(f"FAIL coverage: {error}")
        sys.exit(1)

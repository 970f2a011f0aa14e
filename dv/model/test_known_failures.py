"""The known-failure rule of dv/run_tests.py on logs of every kind it reads."""

import contextlib
import importlib.util
import io
import pathlib
import sys

import pytest

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path[:0] = [str(REPO / "dv" / "model"), str(REPO / "dv" / "coverage")]


def load(name, path):
    spec = importlib.util.spec_from_file_location(name, REPO / path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


runner = load("run_tests", "dv/run_tests.py")
coverage = load("coverage_script", "dv/coverage/coverage.py")
mutants = load("mutants_run", "dv/mutants/run.py")
import accuracy  # noqa: E402

PROOFS = sorted(path.stem for path in (REPO / "dv" / "formal").glob("*.sby"))
CHECKER_TESTS = sorted((REPO / "dv" / "checkers" / "tests").glob("*.traces"))
POINT = "cover dv/checkers/gsic_cover.sv:302 cover_y_freed_by_prior_cut not hit"
OTHER_POINT = "cover dv/checkers/gsic_cover.sv:290 cover_start_prior_left not hit"
TRACEBACK = ["Traceback (most recent call last):", '  File "x.py", line 1, in <module>', "KeyError: 'y'"]


def listed(*lines):
    return {runner.squeeze(line): "reason" for line in lines}


def accuracy_log(*failure_sets):
    out = io.StringIO()
    with contextlib.redirect_stdout(out):
        for failures in failure_sets:
            accuracy.verdict(failures, 0.0)
    return out.getvalue()


# Logs of each kind, as their producers write them
def coverage_log(failures):
    return "\n".join(["building build/coverage/top/obj/Vgsic_tb_top", "Cover properties",
                      coverage.verdict_line(failures)]) + "\n"


def mutant_log(rows, bad):
    lines = ["python3 dv/mutants/run.py --jobs 4"]
    lines += [mutants.result_line(*row) for row in rows]
    lines += [f"mutants: 37 passed, {len(rows)} failed", mutants.summary_line(bad),
              "make: *** [Makefile:289: mutants] Error 1"]
    return "\n".join(lines) + "\n"


def formal_log(results):
    return "".join(f"formal {name}: {results.get(name, 'PASS')}\n" for name in PROOFS)


def checker_log(failing):
    lines = []
    for index, _ in enumerate(CHECKER_TESTS):
        lines += failing if index == 0 else []
        lines.append(f"4 passed, {len(failing) if index == 0 else 0} failed")
    return "\n".join(lines) + "\n"


def pytest_log(failing):
    return ("F.\n=========================== short test summary info ============================\n"
            + "".join(f"{line} - AssertionError: bad\n" for line in failing)
            + f"{len(failing)} failed, 332 passed in 61.20s\n")


def log_of(name, lines):
    """A well-formed failing log of the kind of name whose failing lines are lines."""
    if name.startswith(("unit-", "top-")):
        return "\n".join(lines) + "\n"
    if name == "model":
        return pytest_log(lines)
    if name == "make-coverage":
        return coverage_log([line[len("FAIL coverage: "):] for line in lines])
    if name == "make-mutants":
        rows = [(line.split()[0], " ".join(line.split()[1:-1]), line.split()[-1]) for line in lines]
        return mutant_log(rows, [row[0] for row in rows])
    if name == "make-formal":
        return formal_log(dict(line[len("formal "):].split(": ", 1) for line in lines))
    if name == "make-checkers":
        return checker_log(lines)
    if name.startswith("make-accuracy"):
        failures = [line[len("FAIL: "):] for line in lines]
        return accuracy_log(failures, []) if name == "make-accuracy" else accuracy_log(failures)
    raise AssertionError(f"no log of {name} can be written here")


# One listed and one unlisted failing line fail, only listed lines are known
@pytest.mark.parametrize("name, known_line, other_line", [
    ("make-coverage", f"FAIL coverage: {POINT}", f"FAIL coverage: {OTHER_POINT}"),
    ("make-coverage", f"FAIL coverage: {POINT}", "FAIL coverage: partial run"),
    ("make-mutants", "M30  simulator abort (not a kill) unit-engine", "M12  survived unit-rd"),
    ("make-formal", "formal soft_queue: FAIL", "formal rd_pbuf: UNKNOWN"),
    ("make-checkers", "FAIL burst_4k: FAIL burst_4k: a_page: x", "FAIL last_beat: no verdict, see x.log"),
    ("make-accuracy", "FAIL: corner case zero_h", "FAIL: 64x8 I_A 0.5: agreement 0.99000 under 0.995"),
    ("make-accuracy-code-blocks", "FAIL: 64x8 64-QAM code blocks, quarter perfect, block 0 decoded: pass BER "
     "above the MMSE op's", "FAIL: 64x8 64-QAM: BER 0.01 of mmse not bracketed by the sweep"),
    ("model", "FAILED test_soft.py::test_order", "ERROR test_txn.py"),
    ("unit-sic", "ERROR @812: estimate 3 of layer 2", "ERROR @990: estimate 1 of layer 0"),
    ("top-sic_64x4_p2", "FAIL sic_64x4_p2: llr mismatch at 0000000000300000",
     "[4410] %Error: gsic_wr_checker.sv:88: Assertion failed in TOP.gsic_tb_top.dut.u_wr: gsic_wr: WLAST early"),
])
def test_every_failing_line_must_be_listed(name, known_line, other_line):
    both = log_of(name, [known_line, other_line])
    assert not runner.classify(name, "exit 1", both, listed(known_line))[0]
    assert runner.classify(name, "exit 1", both, listed(known_line, other_line))[0]
    assert runner.classify(name, "exit 1", log_of(name, [known_line]), listed(known_line))[0]


@pytest.mark.parametrize("name", ["make-coverage", "make-mutants", "make-formal", "make-checkers",
                                  "make-accuracy", "make-accuracy-code-blocks", "model", "unit-sic",
                                  "top-sic_64x4_p2"])
def test_no_failing_line_is_never_known(name):
    everything = listed(f"FAIL coverage: {POINT}", "M30 simulator abort (not a kill) unit-engine")
    assert not runner.classify(name, "exit 1", "", everything)[0]
    assert not runner.classify(name, "exit 2", "make: *** [Makefile:1: x] Error 1\n", everything)[0]
    assert runner.failing_lines(name, log_of(name, [])) in ([], None)


@pytest.mark.parametrize("name, line", [
    ("make-coverage", f"FAIL coverage: {POINT}"),
    ("make-mutants", "M30  simulator abort (not a kill) unit-engine"),
    ("make-accuracy", "FAIL: corner case zero_h"),
    ("top-sic_64x4_p2", "FAIL sic_64x4_p2: llr mismatch at 0000000000300000"),
])
def test_crash_or_time_out_is_never_known(name, line):
    good = log_of(name, [line])
    assert runner.classify(name, "exit 1", good, listed(line))[0]
    crashed = good + "\n".join(TRACEBACK) + "\n"
    assert not runner.classify(name, "exit 1", crashed, listed(line))[0]
    assert not runner.classify(name, "wall-clock limit of 5400 s", good, listed(line))[0]
    assert not runner.classify(name, "exit -6", good, listed(line))[0]
    assert not runner.classify(name, "exit 1", good + "terminate called after throwing an instance of "
                               "'std::bad_alloc'\n", listed(line))[0]


def test_a_log_cut_short_is_never_known():
    line = f"FAIL coverage: {POINT}"
    assert not runner.classify("make-coverage", "exit 1", "building x\nCover properties\n", listed(line))[0]
    row = "M30  simulator abort (not a kill) unit-engine"
    assert not runner.classify("make-mutants", "exit 1", row + "\n", listed(row))[0]
    summary_only = mutants.summary_line(["M30"]) + "\n"
    assert not runner.classify("make-mutants", "exit 1", summary_only, listed(row))[0]
    first_proof = f"formal {PROOFS[0]}: FAIL\n"
    assert not runner.classify("make-formal", "exit 2", first_proof, listed(first_proof.strip()))[0]
    accuracy_half = accuracy_log(["corner case zero_h"])
    assert not runner.classify("make-accuracy", "exit 2", accuracy_half, listed("FAIL: corner case zero_h"))[0]
    assert not runner.classify("make-other", "exit 2", "FAIL x\n", listed("FAIL x"))[0]


def test_stop_echoes_are_not_failing_lines():
    # As Verilator 5.052 prints a failed assertion and a $fatal after a FAIL line
    assertion = ["[25] %Error: t.sv:9: Assertion failed in t.a_one: checker: cyc is two",
                 "%Error: t.sv:9: Verilog $stop", "Aborting..."]
    verdict = ["FAIL x: reason", "  seed 1, cycle 3, firmware line 4 (wait_idle)",
               "[35] %Fatal: gsic_tb_pkg.sv:147: Assertion failed in TOP.gsic_tb_pkg: test failed",
               "%Error: gsic_tb_pkg.sv:147: Verilog $stop", "Aborting..."]
    assert runner.failing_lines("top-x", "\n".join(assertion)) == [assertion[0]]
    assert runner.failing_lines("top-x", "\n".join(verdict)) == ["FAIL x: reason"]
    bare = ["[10] %Fatal: t2.sv:4: Assertion failed in t2", "%Error: t2.sv:4: Verilog $stop"]
    assert runner.failing_lines("unit-x", "\n".join(bare)) == []


def test_each_coverage_item_is_a_line_of_its_own():
    log = coverage_log(["partial run", POINT])
    assert runner.failing_lines("make-coverage", log) == ["FAIL coverage: partial run", f"FAIL coverage: {POINT}"]
    assert runner.failing_lines("make-coverage", coverage_log([])) == []


def test_the_list_file(tmp_path):
    path = tmp_path / "known.txt"
    path.write_text("# NAME | failing line | reason\nmake-x | FAIL a | one\nmake-x | FAIL  b | two\n")
    assert runner.known_failures(path) == {"make-x": {"FAIL a": "one", "FAIL b": "two"}}
    path.write_text("make-x | FAIL a | one\nmake-x | FAIL a | again\n")
    with pytest.raises(SystemExit):
        runner.known_failures(path)
    path.write_text("make-x | FAIL a\n")
    with pytest.raises(SystemExit):
        runner.known_failures(path)


def test_listed_entries_are_failing_lines_of_their_kind():
    # Every row of dv/tests/known_failures.txt must be a line that its log
    # can show, so that a well-formed log of those lines classes as known
    known = runner.known_failures()
    for name, rows in known.items():
        log = log_of(name, list(rows))
        assert sorted(runner.failing_lines(name, log)) == sorted(rows), name
        assert runner.classify(name, "exit 2", log, rows)[0], name

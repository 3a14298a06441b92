"""Plants each fault of a block's mutant table (tests/mutants/<block>.tsv) in its own copy of rtl/
and runs the test named for it; all tables' mutants share one pool of workers.

First every distinct test named in the tables runs once on the unmodified RTL: one that does not
pass there fails the run before any fault is planted. A mutant counts as killed only when its test
fails on the faulty copy; a build error, a collection error, a wall-clock time-out or a table line
that no longer matches the RTL is no kill and fails the run. A survivor fails the run unless its row
carries a waiver, which names an eqy equivalence proof in tests/mutants/proofs/ (gold: the
unmodified RTL in gold/rtl/, gate: the faulty copy in rtl/, both relative to the copy, where eqy
runs); the runner runs it, and a proof that does not pass fails the run."""

import argparse
import os
import shutil
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLES = Path(__file__).resolve().parent
PROOFS = TABLES / "proofs"
FIELDS = ("name", "file", "line", "kind", "test", "old", "new")
KINDS = ("control", "data")
NUM_MUTANTS = 30
MAX_WAIVED = 2
PYTEST_TESTS_FAILED = 1
PROVED = "survived, proved equivalent"
# Test runs in progress, each in a session of its own, ended together if the runner stops.
RUNNING = set()


@dataclass
class Mutant:
    name: str
    file: str
    line: int
    kind: str
    test: str
    old: str
    new: str
    waiver: str
    block: str = ""


def read_table(table):
    mutants = []
    for number, text in enumerate(table.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) not in (len(FIELDS), len(FIELDS) + 1):
            sys.exit(f"{table.name} line {number}: {len(fields)} tab-separated fields")
        if fields[0] == FIELDS[0]:
            continue
        waiver = fields[len(FIELDS)] if len(fields) > len(FIELDS) else ""
        mutant = Mutant(*fields[:len(FIELDS)], waiver)
        mutant.line = int(mutant.line)
        mutant.block = table.stem
        if mutant.kind not in KINDS or mutant.old == mutant.new:
            sys.exit(f"{table.name} line {number}: bad kind or no change")
        mutants.append(mutant)
    return mutants


def plant(mutant, copy):
    """Copy rtl/ and replace old by new on the mutant's line; None if the line no longer matches."""
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(REPO / "rtl", copy / "rtl")
    path = copy / mutant.file
    lines = path.read_text().split("\n")
    if not 1 <= mutant.line <= len(lines) or lines[mutant.line - 1].count(mutant.old) != 1:
        return None
    line = lines[mutant.line - 1]
    lines[mutant.line - 1] = line.replace(mutant.old, mutant.new)
    path.write_text("\n".join(lines))
    return lines[mutant.line - 1]


def end_session(test):
    """Kill a test run with everything it started (the simulator)."""
    try:
        os.killpg(test.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run_logged(command, cwd, env, timeout, log_file):
    """Return code of a command run in a session of its own (so that a time-out also ends the
    simulator or solver it started), or None after a time-out; its output goes to log_file."""
    with subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True, start_new_session=True) as child:
        RUNNING.add(child)
        try:
            log, _ = child.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            end_session(child)
            log, _ = child.communicate()
            return None
        finally:
            RUNNING.discard(child)
            log_file.parent.mkdir(parents=True, exist_ok=True)
            log_file.write_text(log or "")
    return child.returncode


def run_test(test, rtl_root, build, timeout):
    """killed (the test failed), survived (it passed) or why the run says neither."""
    env = dict(os.environ, NS_RTL_ROOT=str(rtl_root), NS_BUILD_DIR=str(build))
    command = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-q", "-x", test]
    code = run_logged(command, REPO, env, timeout, build / "test.log")
    if code is None:
        return f"time-out after {timeout} s: no kill"
    if "BuildError" in (build / "test.log").read_text():
        return "build error: no kill"
    if code == 0:
        return "survived"
    if code == PYTEST_TESTS_FAILED:
        return "killed"
    return f"pytest exit code {code}: no kill"


def prove(mutant, copy, timeout):
    """Runs the waiver's eqy proof on the planted copy: None if it passed, else what went wrong."""
    proof = REPO / mutant.waiver.split()[0]
    if proof.parent != PROOFS or proof.suffix != ".eqy" or not proof.is_file():
        return f"waiver names no eqy proof in {PROOFS.relative_to(REPO)}/"
    shutil.copytree(REPO / "rtl", copy / "gold" / "rtl")
    command = ["eqy", "-f", "-d", str(copy / "eqy"), str(proof)]
    code = run_logged(command, copy, dict(os.environ), timeout, copy / "eqy.log")
    if code is None:
        return f"proof time-out after {timeout} s"
    return None if code == 0 else f"proof failed (eqy exit code {code})"


def run(mutant, build, timeout):
    copy = build / mutant.block / mutant.name
    if plant(mutant, copy) is None:
        return "stale: the old text is not on that line once"
    outcome = run_test(mutant.test, copy, copy / "build", timeout)
    if outcome == "survived" and mutant.waiver:
        failure = prove(mutant, copy, timeout)
        return PROVED if failure is None else f"survived, {failure}"
    return outcome


def check_table(block, mutants, outcomes):
    """The table's own rules and its outcomes: problems found, and the line to print."""
    problems = []
    if len(mutants) != NUM_MUTANTS:
        problems.append(f"{block}: {len(mutants)} mutants in the table, {NUM_MUTANTS} required")
    control = sum(mutant.kind == "control" for mutant in mutants)
    if control * 2 < len(mutants):
        problems.append(f"{block}: only {control} of {len(mutants)} mutants in control logic")
    waived = sum(bool(mutant.waiver) for mutant in mutants)
    if waived > MAX_WAIVED:
        problems.append(f"{block}: {waived} waivers, at most {MAX_WAIVED} allowed")
    for mutant, outcome in zip(mutants, outcomes):
        print(f"{block:12} {mutant.name:4} {mutant.kind:7} {mutant.file}:{mutant.line:<4} "
              f"{outcome:32} {mutant.test}{'  (' + mutant.waiver + ')' if mutant.waiver else ''}")
        if outcome == "killed" and mutant.waiver:
            problems.append(f"{block} {mutant.name}: killed, but the table waives it")
        elif outcome not in ("killed", PROVED):
            problems.append(f"{block} {mutant.name}: {outcome}")
    summary = (f"mutants {block}: {outcomes.count('killed')} of {len(mutants)} killed, "
               f"{outcomes.count(PROVED)} waived with a passing equivalence proof")
    return problems, summary


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--table", type=Path, action="append",
                        help="a block's table (repeatable); default: every tests/mutants/*.tsv")
    args = parser.parse_args()
    tables = args.table or sorted(TABLES.glob("*.tsv"))
    if not tables:
        sys.exit("mutants: no table found")
    by_block = {table.stem: read_table(table) for table in tables}
    mutants = [mutant for block in by_block.values() for mutant in block]
    # A termination (a cancelled CI job) stops the runner like an interrupt, which ends the
    # test sessions: they no longer share the runner's process group.
    signal.signal(signal.SIGTERM, lambda *_: sys.exit("mutants: terminated"))
    build = args.build.resolve()
    tests = sorted({mutant.test for mutant in mutants})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        try:
            baseline = list(pool.map(lambda pair: run_test(pair[1], REPO, build / "baseline" /
                                                           f"t{pair[0]:02}", args.timeout),
                                     enumerate(tests)))
            failing = [f"{test} ({outcome})" for test, outcome in zip(tests, baseline)
                       if outcome != "survived"]
            print(f"baseline: {len(tests) - len(failing)} of {len(tests)} named tests pass on "
                  "the unmodified RTL")
            if failing:
                sys.exit("mutants: FAIL: not passing on the unmodified RTL: " + "; ".join(failing))
            outcomes = list(pool.map(lambda mutant: run(mutant, build, args.timeout), mutants))
        except BaseException:
            pool.shutdown(wait=False, cancel_futures=True)
            for test in list(RUNNING):
                end_session(test)
            raise
    problems = []
    summaries = []
    start = 0
    for block, block_mutants in by_block.items():
        block_problems, summary = check_table(block, block_mutants,
                                              outcomes[start:start + len(block_mutants)])
        start += len(block_mutants)
        problems += block_problems
        summaries.append(summary)
    print("\n".join(summaries))
    if problems:
        sys.exit("mutants: FAIL: " + "; ".join(problems))


if __name__ == "__main__":
    main()

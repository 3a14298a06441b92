"""Plants each fault of a block's mutant table (tests/mutants/<block>.tsv) in its own copy of rtl/
and runs the test named for it; all tables' mutants share one pool of workers.

A mutant counts as killed only when its test fails on the faulty copy; a build error, a collection
error, a wall-clock time-out or a table line that no longer matches the RTL is no kill and fails the
run. A survivor fails the run unless its row carries a waiver."""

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
FIELDS = ("name", "file", "line", "kind", "test", "old", "new")
KINDS = ("control", "data")
NUM_MUTANTS = 30
MAX_WAIVED = 2
PYTEST_TESTS_FAILED = 1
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


def run(mutant, build, timeout):
    copy = build / mutant.block / mutant.name
    if plant(mutant, copy) is None:
        return "stale: the old text is not on that line once"
    env = dict(os.environ, NS_RTL_ROOT=str(copy), NS_BUILD_DIR=str(copy / "build"))
    command = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-q", "-x", mutant.test]
    # A session of its own, so that a time-out also ends the simulator pytest started.
    with subprocess.Popen(command, cwd=REPO, env=env, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True, start_new_session=True) as test:
        RUNNING.add(test)
        try:
            log, _ = test.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            end_session(test)
            test.communicate()
            return f"time-out after {timeout} s: no kill"
        finally:
            RUNNING.discard(test)
    (copy / "test.log").write_text(log)
    if "BuildError" in log:
        return "build error: no kill"
    if test.returncode == 0:
        return "survived"
    if test.returncode == PYTEST_TESTS_FAILED:
        return "killed"
    return f"pytest exit code {test.returncode}: no kill"


def check_table(block, mutants, outcomes):
    """The table's own rules and its outcomes: problems found, and the line to print."""
    problems = []
    if len(mutants) != NUM_MUTANTS:
        problems.append(f"{block}: {len(mutants)} mutants in the table, {NUM_MUTANTS} required")
    control = sum(mutant.kind == "control" for mutant in mutants)
    if control * 2 < len(mutants):
        problems.append(f"{block}: only {control} of {len(mutants)} mutants in control logic")
    waived = 0
    for mutant, outcome in zip(mutants, outcomes):
        print(f"{block:12} {mutant.name:4} {mutant.kind:7} {mutant.file}:{mutant.line:<4} "
              f"{outcome:32} {mutant.test}{'  (' + mutant.waiver + ')' if mutant.waiver else ''}")
        if outcome == "survived" and mutant.waiver:
            waived += 1
        elif outcome != "killed":
            problems.append(f"{block} {mutant.name}: {outcome}")
        elif mutant.waiver:
            problems.append(f"{block} {mutant.name}: killed, but the table waives it")
    if waived > MAX_WAIVED:
        problems.append(f"{block}: {waived} survivors waived, at most {MAX_WAIVED} allowed")
    summary = f"mutants {block}: {outcomes.count('killed')} of {len(mutants)} killed, {waived} waived"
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
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        try:
            outcomes = list(pool.map(lambda mutant: run(mutant, args.build.resolve(),
                                                        args.timeout), mutants))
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

"""Merges one block's coverage data from the last test run with verilator_coverage, keeps the
points of the block's own design and checker files (a test that builds the block beside another
block records both), writes the merged data and its lcov info, and fails unless line and branch
coverage reach their thresholds and every cover property was hit at least once."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

HEADER = "# SystemC::Coverage-3"
# One coverage point: C '<key/value pairs>' <count>.
RECORD = re.compile(r"^C '([^']*)' (\d+)$")
# A type's total in verilator_coverage's summary report, e.g. "line : 93.1% (512/550)".
SUMMARY = re.compile(r"^\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)$")
FIELD_SEP, VALUE_SEP = "\x01", "\x02"


def records(path):
    """(fields, count) of every point in a coverage data file; fails on anything unparsable."""
    lines = path.read_text(errors="replace").splitlines()
    if not lines or lines[0] != HEADER:
        sys.exit(f"coverage: {path}: not a Verilator coverage data file")
    points = []
    for number, line in enumerate(lines[1:], start=2):
        match = RECORD.match(line)
        if not match:
            sys.exit(f"coverage: {path}:{number}: unparsable line: {line[:80]!r}")
        fields = dict(item.split(VALUE_SEP, 1) for item in match.group(1).split(FIELD_SEP) if item)
        points.append((fields, int(match.group(2))))
    if not points:
        sys.exit(f"coverage: {path}: no coverage points")
    return points


def listed_files(file_list):
    """Repository-relative paths that a file list names, comments and blank lines left out."""
    lines = Path(file_list).read_text().splitlines()
    return {line.strip() for line in lines if line.strip() and not line.startswith("#")}


def write_block_points(merged, block_files, out):
    """Writes the points of merged whose source file is one of block_files; fails if none is."""
    lines = merged.read_text(errors="replace").splitlines()
    kept = [lines[0]]
    # records() checks every line and yields its points in file order, one a line.
    for line, (fields, _count) in zip(lines[1:], records(merged)):
        if any(fields.get("f", "").endswith("/" + name) or fields.get("f") == name
               for name in block_files):
            kept.append(line)
    if len(kept) == 1:
        sys.exit(f"coverage: {merged}: no points in the block's files")
    out.write_text("\n".join(kept) + "\n")


def verilator_coverage(*args):
    result = subprocess.run(["verilator_coverage", *args], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"coverage: verilator_coverage {' '.join(args[:2])} failed:\n{result.stderr}")
    return result.stdout


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim-dir", type=Path, required=True, help="the simulations' build root")
    parser.add_argument("--file-list", required=True, help="the block's design file list")
    parser.add_argument("--chk-list", required=True, help="the block's checker file list")
    parser.add_argument("--out", type=Path, required=True, help="folder for the merged results")
    parser.add_argument("--min-line", type=float, required=True, help="percent")
    parser.add_argument("--min-branch", type=float, required=True, help="percent")
    args = parser.parse_args()

    stem = Path(args.file_list).stem
    inputs = sorted(args.sim_dir.glob(f"*/coverage-{stem}-*.dat"))
    if not inputs:
        sys.exit(f"coverage: no coverage data for {args.file_list} under {args.sim_dir}")
    for path in inputs:
        records(path)
    args.out.mkdir(parents=True, exist_ok=True)
    merged, user = args.out / "merged.dat", args.out / "cover_points.dat"
    every_point = args.out / "all_builds.dat"
    verilator_coverage("--write", str(every_point), *map(str, inputs))
    block_files = listed_files(args.file_list) | listed_files(args.chk_list)
    write_block_points(every_point, block_files, merged)
    verilator_coverage("--write-info", str(args.out / "merged.info"), str(merged))
    summary = verilator_coverage("--report", "summary", str(merged))
    (args.out / "summary.txt").write_text(summary)

    totals = {}
    for line in summary.splitlines():
        match = SUMMARY.match(line)
        if match:
            totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    failures = []
    print(f"coverage of {args.file_list}: {len(inputs)} simulations merged into {merged}")
    for kind, minimum in (("line", args.min_line), ("branch", args.min_branch)):
        if kind not in totals or totals[kind][1] == 0:
            sys.exit(f"coverage: no {kind} total in verilator_coverage's summary:\n{summary}")
        hit, total = totals[kind]
        percent = 100.0 * hit / total
        verdict = "ok" if percent >= minimum else "BELOW"
        print(f"  {kind:7s} {percent:6.2f} % ({hit}/{total}), minimum {minimum:g} %: {verdict}")
        if percent < minimum:
            failures.append(f"{kind} coverage {percent:.2f} % is below {minimum:g} %")

    # A cover property counts once per checker file and name, over every build that binds it.
    verilator_coverage("--filter-type", "user", "--write", str(user), str(merged))
    hits = {}
    for fields, count in records(user):
        name = f"{Path(fields['f']).stem}.{fields['o']}"
        hits[name] = hits.get(name, 0) + count
    print(f"  cover points: {sum(1 for count in hits.values() if count)}/{len(hits)} hit")
    for name, count in sorted(hits.items()):
        print(f"    {name:50s} {count:10d}{'' if count else '  NEVER HIT'}")
        if not count:
            failures.append(f"cover point {name} never hit")
    if failures:
        sys.exit("coverage: FAILED\n  " + "\n  ".join(failures))
    print("coverage: passed")


if __name__ == "__main__":
    main()

"""Lists the candidate lines for the mutant draw: every line of the unit files that holds an
executable statement or part of one's expression inside an always block or a package function.
<block>_candidates.txt holds its output as it was at the block's draw, kept so that the draw can
be repeated. Without arguments it lists nibble_scrub's unit files (rtl/*.sv, rtl/common/*.sv);
with a block's folder (rtl/<block>) the unit files of that folder, not its checkers."""

import re
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
# Statement-free lines inside a block: declarations, and closers of a multi-line expression.
DECLARATION = re.compile(r"(logic|int|hsiao_matrix_t|input)\b")
CLOSERS = ("endfunction", "}", ")")


def candidates(path):
    """(line number, text) of every candidate line of one file."""
    depth = 0
    block = None
    block_depth = 0
    for number, raw in enumerate(path.read_text().split("\n"), 1):
        code = re.sub(r"/\*.*?\*/", "", raw.split("//")[0])
        stripped = code.strip()
        opener = re.match(r"(always_comb|always_ff|function\b)", stripped)
        if opener and block is None:
            block = opener.group(1)
            block_depth = depth
        ends = len(re.findall(r"\bend\b", code))
        depth += len(re.findall(r"\bbegin\b", code)) - ends
        if block and not opener and stripped:
            body = re.sub(r"\b(begin|end|else)\b", "", stripped).strip(" ;")
            declaration = DECLARATION.match(stripped) and "=" not in stripped
            if body and body not in CLOSERS and not declaration:
                yield number, raw.strip()
        if block == "function" and stripped.startswith("endfunction"):
            block = None
        elif block and block != "function" and not opener and depth <= block_depth and ends:
            block = None


def main():
    if len(sys.argv) > 1:
        files = sorted((REPO / sys.argv[1]).glob("*.sv"))
    else:
        files = sorted((REPO / "rtl").glob("*.sv")) + sorted((REPO / "rtl" / "common").glob("*.sv"))
    for path in files:
        for number, text in candidates(path):
            print(f"{path.relative_to(REPO)}:{number}\t{text}")


if __name__ == "__main__":
    main()

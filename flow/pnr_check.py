"""Release check of a layout run: every net routed, no router DRC violation, setup and hold
slack non-negative at every corner; prints the worst setup path at each corner (start and end
point beside its slack). Reads the flow's reports; a missing report, a missing figure or path,
or a line it cannot parse fails the check."""

import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
FIGURE = re.compile(r"^(setup_slack|hold_slack) (\w+) (-?\d+\.\d+)$|^(routed_nets|unrouted_nets) (\d+)$")
# The worst setup path of a corner: its slack, start point and end point (pin names).
PATH = re.compile(r"^setup_path (\w+) (-?\d+\.\d+) (\S+) (\S+)$")


def main(reports):
    failures = []
    figures = {}
    paths = {}
    for line in (reports / "signoff.rpt").read_text().splitlines():
        path = PATH.match(line)
        if path:
            if path[1] in paths:
                sys.exit(f"pnr_check: two setup_path lines for corner {path[1]} in signoff.rpt")
            paths[path[1]] = (float(path[2]), path[3], path[4])
            continue
        match = FIGURE.match(line)
        if not match:
            sys.exit(f"pnr_check: cannot parse signoff.rpt line {line!r}")
        if match[1]:
            figures[(match[1], match[2])] = float(match[3])
        else:
            figures[match[4]] = int(match[5])
    for check in ("setup_slack", "hold_slack"):
        for corner in CORNERS:
            if (check, corner) not in figures:
                sys.exit(f"pnr_check: no {check} for corner {corner} in signoff.rpt")
            if figures[(check, corner)] < 0:
                failures.append(f"{check} {figures[(check, corner)]} ns at {corner}")
    for corner in CORNERS:
        if corner not in paths:
            sys.exit(f"pnr_check: no setup_path for corner {corner} in signoff.rpt")
        # The path is the one that sets the worst slack, so the two figures agree.
        if abs(paths[corner][0] - figures[("setup_slack", corner)]) > 0.0015:
            sys.exit(f"pnr_check: setup_path slack {paths[corner][0]} at {corner} is not the "
                     f"worst setup slack {figures[('setup_slack', corner)]}")
    for name in ("routed_nets", "unrouted_nets"):
        if name not in figures:
            sys.exit(f"pnr_check: no {name} in signoff.rpt")
    if figures["routed_nets"] == 0:
        failures.append("no routed net found")
    if figures["unrouted_nets"]:
        failures.append(f"{figures['unrouted_nets']} unrouted nets")
    # The detailed router lists each remaining violation with a "violation type" line.
    drc_lines = [line for line in (reports / "5_route_drc.rpt").read_text().splitlines()
                 if line.strip()]
    violations = sum(1 for line in drc_lines if line.lstrip().startswith("violation type"))
    if drc_lines and not violations:
        sys.exit("pnr_check: 5_route_drc.rpt has lines but no violation entry to count")
    if violations:
        failures.append(f"{violations} router DRC violations")
    summary = ", ".join(f"{check.split('_')[0]} {figures[(check, corner)]:+.3f} ns at {corner}"
                        for check in ("setup_slack", "hold_slack") for corner in CORNERS)
    print(f"pnr_check: {figures['routed_nets']} nets, {figures['unrouted_nets']} unrouted, "
          f"{violations} DRC violations; {summary}")
    for corner in CORNERS:
        slack, start, end = paths[corner]
        print(f"pnr_check: worst setup path at {corner}: {start} -> {end}, slack {slack:+.3f} ns")
    if failures:
        sys.exit("pnr_check: FAIL: " + "; ".join(failures))
    print("pnr_check: PASS")


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("pnr_check: give the flow's reports folder")
    main(Path(sys.argv[1]))

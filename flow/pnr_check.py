"""Release check of a layout run: every net routed, no router DRC violation, setup and hold
slack non-negative at every corner; prints the worst setup path at each corner (start and end
point beside its slack), and, where the block's settings name watched inputs, their worst setup
and hold paths at each corner. Reads the flow's reports; a missing report, a missing figure or
path, or a line it cannot parse fails the check."""

import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
FIGURE = re.compile(r"^(setup_slack|hold_slack) (\w+) (-?\d+\.\d+)$|^(routed_nets|unrouted_nets) (\d+)$")
# The worst setup path of a corner: its slack, start point and end point (pin names).
PATH = re.compile(r"^setup_path (\w+) (-?\d+\.\d+) (\S+) (\S+)$")
# The inputs a block's settings watch, and the worst path from them per check and corner.
WATCHED = re.compile(r"^watched_inputs (\S+)$")
WATCHED_PATH = re.compile(r"^watched_(setup|hold)_path (\w+) (-?\d+\.\d+) (\S+) (\S+)$")


def main(reports):
    failures = []
    figures = {}
    paths = {}
    watched = None
    watched_paths = {}
    for line in (reports / "signoff.rpt").read_text().splitlines():
        watched_line = WATCHED.match(line)
        if watched_line:
            watched = watched_line[1]
            continue
        watched_path = WATCHED_PATH.match(line)
        if watched_path:
            key = (watched_path[1], watched_path[2])
            if key in watched_paths:
                sys.exit(f"pnr_check: two watched {key[0]} paths for corner {key[1]} in signoff.rpt")
            watched_paths[key] = (float(watched_path[3]), watched_path[4], watched_path[5])
            continue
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
    if watched_paths and watched is None:
        sys.exit("pnr_check: watched paths in signoff.rpt without the watched_inputs line")
    if watched is not None:
        for check in ("setup", "hold"):
            for corner in CORNERS:
                if (check, corner) not in watched_paths:
                    sys.exit(f"pnr_check: no watched {check} path for corner {corner} from "
                             f"{watched} in signoff.rpt")
                # The worst slack of the design bounds every path's.
                slack = watched_paths[(check, corner)][0]
                if slack < figures[(f"{check}_slack", corner)] - 0.0015:
                    sys.exit(f"pnr_check: watched {check} slack {slack} at {corner} is below "
                             f"the design's worst")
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
    for check in ("setup", "hold"):
        for corner in CORNERS if watched is not None else ():
            slack, start, end = watched_paths[(check, corner)]
            print(f"pnr_check: worst {check} path from {watched} at {corner}: {start} -> {end}, "
                  f"slack {slack:+.3f} ns")
    if failures:
        sys.exit("pnr_check: FAIL: " + "; ".join(failures))
    print("pnr_check: PASS")


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("pnr_check: give the flow's reports folder")
    main(Path(sys.argv[1]))

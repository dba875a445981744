#!/usr/bin/env python3
# ============================================================================
# report.py : Layout figures per top and corner
# ============================================================================
"""Print the figures of each layout's reports folder, one line per corner.

Exit 2 when a report, a line or a figure is missing or unreadable, exit 1
when a layout has an unrouted net, a router DRC violation or a negative
setup or hold slack, else 0.
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?(?:[eE][-+]?[0-9]+)?)"
CORNER_RE = re.compile(
    rf"^corner (\w+) setup {NUMBER} hold {NUMBER} setup_tns {NUMBER} hold_tns {NUMBER}$"
)


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"missing report {path}")
    return path.read_text()


def figure(text, name, path):
    match = re.search(rf"^{name} {NUMBER}$", text, re.M)
    if not match:
        raise Missing(f"no '{name}' figure in {path}")
    return float(match.group(1))


def layout(folder):
    top = folder.parent.name
    corners_path = folder / "6_corners.rpt"
    text = read(corners_path)
    cells = int(figure(text, "cells", corners_path))
    area = figure(text, "area", corners_path)
    utilization = figure(text, "utilization", corners_path)
    unrouted = int(figure(text, "unrouted", corners_path))

    # The router lists each violation as one entry
    drc_path = folder / "5_route_drc.rpt"
    drc = len(re.findall(r"^\s*violation type", read(drc_path), re.M))

    rows = {}
    for line in text.splitlines():
        match = CORNER_RE.match(line)
        if match:
            rows[match.group(1)] = [float(value) for value in match.groups()[1:]]
        elif line.startswith("corner"):
            raise Missing(f"cannot read '{line}' in {corners_path}")
    for corner in CORNERS:
        if corner not in rows:
            raise Missing(f"no corner {corner} in {corners_path}")

    lines = []
    failed = unrouted > 0 or drc > 0
    for corner in CORNERS:
        setup, hold, setup_tns, hold_tns = rows[corner]
        met = setup >= 0 and hold >= 0 and unrouted == 0 and drc == 0
        failed = failed or not met
        lines.append(
            f"{top:<10} {corner:<6} {cells:>9,d} {area:>11,.1f} {utilization:>6.1f} "
            f"{setup:>8.1f} {hold:>8.1f} {setup_tns:>11.1f} {hold_tns:>9.1f} "
            f"{unrouted:>8d} {drc:>5d}  {'met' if met else 'MISSED'}"
        )
    return lines, failed


def main(folders):
    if not folders:
        print("report.py: no reports folder given", file=sys.stderr)
        return 2
    print("Layout figures, slacks in ps, area in um^2, utilization in % of the core.")
    print(
        f"{'Top':<10} {'Corner':<6} {'Cells':>9} {'Area':>11} {'Util':>6} "
        f"{'Setup':>8} {'Hold':>8} {'Setup TNS':>11} {'Hold TNS':>9} "
        f"{'Unrouted':>8} {'DRC':>5}  Verdict"
    )
    status = 0
    for folder in folders:
        try:
            lines, failed = layout(Path(folder))
        except (Missing, OSError, ValueError) as error:
            print(f"{Path(folder).parent.name:<10} error: {error}")
            status = 2
            continue
        print("\n".join(lines))
        if failed and status == 0:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))

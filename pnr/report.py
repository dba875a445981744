#!/usr/bin/env python3
# ============================================================================
# report.py : Layout figures per top and corner
# ============================================================================
"""Print the figures of each layout's reports folder, one line per top.

Exit 2 when a report, a line or a figure is missing or unreadable, exit 1
when a layout has an unrouted net, a router DRC violation, a negative setup
or hold slack or no proof of equivalence, else 0.
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?(?:[eE][-+]?[0-9]+)?)"
CORNER_RE = re.compile(
    rf"^corner (\w+) setup {NUMBER} hold {NUMBER} setup_tns {NUMBER} hold_tns {NUMBER}$"
)
VERDICTS = ("equal", "not equal", "no answer")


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


# The check of a top leaves its verdict in build/pnr/TOP/equiv, four folders
# above the reports folder build/pnr/TOP/flow/reports/asap7/TOP/base.
def equivalence(folder):
    path = folder.parents[4] / "equiv" / "verdict.txt"
    if not path.is_file():
        return "not run"
    verdict = path.read_text().strip()
    if verdict not in VERDICTS:
        raise Missing(f"cannot read '{verdict}' in {path}")
    return verdict


def layout(folder):
    top = folder.parent.name
    corners_path = folder / "6_corners.rpt"
    text = read(corners_path)
    counts = {
        name: int(figure(text, name, corners_path))
        for name in ("cells", "registers", "macros", "unrouted")
    }
    area = figure(text, "area", corners_path)
    utilization = figure(text, "utilization", corners_path)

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

    slacks = []
    tns = 0.0
    for corner in CORNERS:
        setup, hold, setup_tns, hold_tns = rows[corner]
        slacks += [setup, hold]
        tns += setup_tns + hold_tns
    verdict = equivalence(folder)
    met = (
        min(slacks) >= 0
        and tns == 0
        and counts["unrouted"] == 0
        and drc == 0
        and verdict == "equal"
    )
    line = (
        f"{top:<9} {counts['cells']:>9,d} {counts['registers']:>8,d} {counts['macros']:>6d} "
        f"{area:>10,.0f} {utilization:>5.1f} "
        + " ".join(f"{slack:>7.1f}" for slack in slacks)
        + f" {tns:>8.1f} {counts['unrouted']:>8d} {drc:>5d} {verdict:<9}  "
        + ("met" if met else "MISSED")
    )
    return line, not met


def main(folders):
    if not folders:
        print("report.py: no reports folder given", file=sys.stderr)
        return 2
    print("Layout figures. Slacks in ps, area in um^2 with the macros, utilization")
    print("in % of the core, TNS the sum of setup and hold TNS at both corners.")
    print(
        f"{'Top':<9} {'Cells':>9} {'Regs':>8} {'Macros':>6} {'Area':>10} {'Util':>5} "
        f"{'WC set':>7} {'WC hold':>7} {'BC set':>7} {'BC hold':>7} {'TNS':>8} "
        f"{'Unrouted':>8} {'DRC':>5} {'Equiv':<9}  Verdict"
    )
    status = 0
    for folder in folders:
        try:
            line, failed = layout(Path(folder).resolve())
        except (Missing, OSError, ValueError, IndexError) as error:
            print(f"{Path(folder).parent.name:<9} error: {error}")
            status = 2
            continue
        print(line)
        if failed and status == 0:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))

#!/usr/bin/env python3
# ============================================================================
# coverage.py : Line, branch and cover point figures of a merged run
# ============================================================================
"""Sum the Verilator coverage of the shipped RTL and check it against the floor.

Usage: coverage.py MERGED.dat EXCLUDE_FILE MIN_PERCENT [DEFAULT_OBJ_DIR]

Prints the figures and exits 1 when a figure is below MIN_PERCENT, a cover
point of the testbench is not hit, an exclusion no longer matches its line, a
point of the default build is missing from the merged data, or any input
cannot be read or parsed. A cover point named in dv/coverage.known is a
listed known miss: it is printed as such when not hit and does not fail the
run, as a known test failure does not.
"""

import collections
import os
import re
import sys

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
SOURCES = "rtl/tg_sources.f"
RECORD = re.compile(r"^C '(.*)' (\d+)$")
INSERT = re.compile(r'__vlCoverInsert\([^,]+, [^,]+, [^,]+, "([^"]+)", (\d+), (\d+), "[^"]*", '
                    r'"(v_\w+)/[^"]*", "(\w+)"')
KINDS = ("line", "branch")
KNOWN = os.path.join(ROOT, "dv", "coverage.known")

errors = []


def fail(text):
    errors.append(text)


def relative(path):
    path = os.path.normpath(path if os.path.isabs(path) else os.path.join(ROOT, path))
    return os.path.relpath(path, ROOT)


# ============================================================================
# Shipped sources
# ============================================================================
def read_list(path, files):
    base = os.path.dirname(path)
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line or line.startswith("+"):
                continue
            if line.startswith("-F") or line.startswith("-f"):
                read_list(os.path.join(base, line[2:].strip()), files)
            else:
                files.add(relative(os.path.join(base, line)))


def shipped_files():
    files = set()
    read_list(os.path.join(ROOT, SOURCES), files)
    return {f for f in files if not re.search(r"_(chk|bind)\.sv$", f)}


# ============================================================================
# Merged coverage data
# ============================================================================
def read_points(path):
    points = collections.defaultdict(int)
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                fail(f"{path}:{number}: cannot parse '{text[:60]}'")
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            kind = fields.get("t")
            if kind in KINDS:
                needed = ("f", "l", "n", "o")
            elif kind in ("user", "covergroup"):
                needed = ("f", "l", "h")
            else:
                continue
            if any(k not in fields for k in needed):
                fail(f"{path}:{number}: point without {'/'.join(needed)}")
                continue
            if kind in KINDS:
                key = (relative(fields["f"]), int(fields["l"]), int(fields["n"]), kind, fields["o"])
            else:
                key = (relative(fields["f"]), int(fields["l"]), fields["h"], kind, "")
            points[key] += int(match.group(2))
    return points


# ============================================================================
# Exclusions: FILE | LINE | POINT | SOURCE TEXT | REASON
# ============================================================================
def read_exclusions(path, points):
    """Exclusions may name points of the merged data or of the default build."""
    excluded = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [f.strip() for f in text.split("|")]
            where = f"{path}:{number}"
            if len(fields) != 5 or not fields[1].isdigit() or not all(fields):
                fail(f"{where}: needs FILE | LINE | POINT | SOURCE TEXT | REASON")
                continue
            name, line, point, snippet, reason = fields
            line = int(line)
            try:
                with open(os.path.join(ROOT, name)) as source:
                    lines = source.read().split("\n")
            except OSError:
                fail(f"{where}: cannot read {name}")
                continue
            if line > len(lines) or snippet not in lines[line - 1]:
                fail(f"{where}: {name} line {line} no longer holds '{snippet}'")
                continue
            matched = [k for k in points
                       if k[0] == name and k[1] == line and k[3] in KINDS and
                       (point == k[3] or point == k[4])]
            if not matched:
                fail(f"{where}: no {point} point at {name} line {line}")
            for key in matched:
                excluded[key] = reason
    return excluded


# ============================================================================
# Points of the default build
# ============================================================================
def read_known(path, names):
    """Cover points listed as known misses, each with its reason."""
    known = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [f.strip() for f in text.split("|")]
            if len(fields) != 2 or not fields[1]:
                fail(f"{path}:{number}: expected POINT | REASON")
                continue
            if fields[0] not in names:
                fail(f"{path}:{number}: no cover point {fields[0]}")
                continue
            known[fields[0]] = fields[1]
    return known


def default_points(obj_dir, shipped):
    found = set()
    names = [n for n in os.listdir(obj_dir) if n.endswith(".cpp")]
    if not names:
        fail(f"{obj_dir}: no generated C++ files")
    for name in names:
        with open(os.path.join(obj_dir, name), encoding="latin-1") as handle:
            for match in INSERT.finditer(handle.read()):
                source = relative(match.group(1))
                if source not in shipped:
                    continue
                kind = {"v_line": "line", "v_branch": "branch"}.get(match.group(4))
                if kind:
                    found.add((source, int(match.group(2)), int(match.group(3)), kind,
                               match.group(5)))
    if not found:
        fail(f"{obj_dir}: no line or branch points of the shipped RTL")
    return found


# ============================================================================
# Figures
# ============================================================================
def main():
    if len(sys.argv) not in (4, 5):
        sys.exit(__doc__)
    merged, exclude_file, floor = sys.argv[1], sys.argv[2], float(sys.argv[3])
    shipped = shipped_files()
    points = read_points(merged)
    declared = default_points(sys.argv[4], shipped) if len(sys.argv) == 5 else set()
    excluded = read_exclusions(exclude_file, set(points) | declared)

    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = collections.defaultdict(list)
    for key, count in points.items():
        source, line, _, kind, _ = key
        if kind not in KINDS or source not in shipped or key in excluded:
            continue
        column = KINDS.index(kind) * 2
        table[source][column + 1] += 1
        if count:
            table[source][column] += 1
        else:
            missed[source].append(f"{line}{'' if kind == 'line' else ' ' + key[4]}")

    # A file of instances and assigns only carries no point of its own.
    bare = sorted(shipped - set(table))

    if declared:
        absent = declared - set(points) - set(excluded)
        for source, line, _, kind, comment in sorted(absent):
            fail(f"{source} line {line}: {kind} {comment} of the default build is in no run")

    print(f"{'File':<36} {'Lines':>13} {'Branches':>13}")
    totals = [0, 0, 0, 0]
    for source in sorted(table):
        row = table[source]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"{source:<36} {row[0]:>6}/{row[1]:<6} {row[2]:>6}/{row[3]:<6}")
    figures = []
    for index, kind in enumerate(("lines", "branches")):
        hit, total = totals[2 * index], totals[2 * index + 1]
        if total == 0:
            fail(f"no {kind} of the shipped RTL in {merged}")
            continue
        percent = 100.0 * hit / total
        figures.append(f"{kind} {percent:.1f}% ({hit}/{total})")
        if percent < floor:
            fail(f"{kind} {percent:.1f}% below {floor:g}%")
    print(f"coverage: {', '.join(figures)}, {len(excluded)} points excluded")
    if declared:
        print(f"default build: {len(declared)} points declared, "
              f"{len(declared & set(points))} in the runs")
    print(f"files without points: {' '.join(bare) or 'none'}")

    covers = {k: c for k, c in points.items() if k[3] in ("user", "covergroup")}
    if not covers:
        fail(f"no cover points in {merged}")
    unhit = sorted(k[2] for k, c in covers.items() if c == 0)
    print(f"cover points: {len(covers) - len(unhit)} of {len(covers)} hit")
    known = read_known(KNOWN, {k[2] for k in covers})
    for name in unhit:
        if name in known:
            print(f"known: cover point {name} not hit, {known[name]}")
        else:
            fail(f"cover point {name} not hit")
    for name in sorted(set(known) - set(unhit)):
        print(f"note: cover point {name} is listed as a known miss and was hit")

    for source in sorted(missed):
        print(f"missed {source}: {' '.join(missed[source])}")
    for text in errors:
        print(f"error: {text}")
    return 1 if errors else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as problem:
        print(f"error: {problem}")
        sys.exit(1)

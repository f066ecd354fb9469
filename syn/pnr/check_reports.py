#!/usr/bin/env python3
"""Usage: check_reports.py BUILD_DIR UNIT.."""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

SIGNOFF_LINES = [
    (re.compile(r"^design (\S+)$"), lambda m, f: f.__setitem__("design", m[1])),
    (re.compile(r"^cells (\d+)$"), lambda m, f: f.__setitem__("cells", int(m[1]))),
    (re.compile(r"^macros (\d+)$"), lambda m, f: f.__setitem__("macros", int(m[1]))),
    (re.compile(r"^area ([\d.]+)$"), lambda m, f: f.__setitem__("area", float(m[1]))),
    (re.compile(r"^nets (\d+)$"), lambda m, f: f.__setitem__("nets", int(m[1]))),
    (re.compile(r"^unrouted (\d+)$"), lambda m, f: f.__setitem__("unrouted", int(m[1]))),
    (re.compile(r"^slack (WC|BC) (max|min) worst (-?[\d.]+) total (-?[\d.]+)$"),
     lambda m, f: f.__setitem__(f"slack {m[1]} {m[2]}", (float(m[3]), float(m[4])))),
]

REQUIRED = ["design", "cells", "macros", "area", "nets", "unrouted"] + [
    f"slack {corner} {side}" for corner in CORNERS for side in ("max", "min")]

# the router's violation list: a heading per violation and indented details
DRC_HEAD = re.compile(r"^violation type: .+$")
DRC_DETAIL = re.compile(r"^\s+(srcs:|congestion information:|bbox = |comment:).*$")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for pattern, store in SIGNOFF_LINES:
            match = pattern.match(line)
            if match:
                store(match, figures)
                break
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
    missing = [key for key in REQUIRED if key not in figures]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return figures


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if DRC_HEAD.match(line):
            count += 1
        elif not DRC_DETAIL.match(line):
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
    return count


def read_equivalence(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    text = path.read_text().strip()
    match = re.fullmatch(r"equivalence pass x=(strict|any) unread=(\d+)", text)
    if match:
        # under x=any an unknown value of the source may be matched by any value,
        # and unread counts the macro outputs of the source proved to reach nothing
        notes = [] if match[1] == "strict" else ["x any"]
        if int(match[2]):
            notes.append(f"{match[2]} unread macros")
        return "pass" + (f" ({', '.join(notes)})" if notes else "")
    match = re.fullmatch(r"equivalence fail (\d+)", text)
    if not match:
        raise ReportError(f"{path}: unparsed line: {text!r}")
    return f"fail ({match[1]})"


def check_unit(build, unit):
    unit_dir = build / unit
    reports = unit_dir / "reports" / "asap7" / unit / "base"
    figures = read_signoff(reports / "7_signoff.rpt")
    # a bonded-build layout of a module is named for the module with _x128 added,
    # and a layout at a smaller size with _reduced
    if figures["design"] != unit.removesuffix("_x128").removesuffix("_reduced"):
        raise ReportError(f"{reports / '7_signoff.rpt'}: design {figures['design']}, expected {unit}")
    figures["drc"] = count_drc(reports / "5_route_drc.rpt")
    figures["equivalence"] = read_equivalence(unit_dir / "equiv" / "result")
    problems = []
    if figures["unrouted"]:
        problems.append(f"{figures['unrouted']} unrouted nets")
    if figures["drc"]:
        problems.append(f"{figures['drc']} DRC violations")
    for corner in CORNERS:
        for side, name in (("max", "setup"), ("min", "hold")):
            worst, _ = figures[f"slack {corner} {side}"]
            if worst < 0:
                problems.append(f"{name} slack {worst:.1f} ps at {corner}")
    if not figures["equivalence"].startswith("pass"):
        problems.append(f"equivalence {figures['equivalence']}")
    return figures, problems


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    build = Path(sys.argv[1])
    units = sys.argv[2:]
    header = ("unit", "cells", "area um2", "WNS WC ps", "TNS WC ps", "hold WNS BC ps",
              "DRC", "unrouted", "equivalence")
    rows, notes = [], []
    for unit in units:
        try:
            figures, problems = check_unit(build, unit)
        except ReportError as error:
            rows.append((unit,) + ("-",) * (len(header) - 2) + ("error",))
            notes.append(f"{unit}: {error}")
            continue
        wns, tns = figures["slack WC max"]
        hold, _ = figures["slack BC min"]
        rows.append((unit, str(figures["cells"]), f"{figures['area']:.1f}", f"{wns:.1f}",
                     f"{tns:.1f}", f"{hold:.1f}", str(figures["drc"]),
                     str(figures["unrouted"]), figures["equivalence"]))
        notes.extend(f"{unit}: {problem}" for problem in problems)

    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.rjust(width) if column else cell.ljust(width)
                        for column, (cell, width) in enumerate(zip(row, widths))))
    for note in notes:
        print(f"FAIL {note}")
    print(f"{len(units) - len({note.split(':')[0] for note in notes})} of {len(units)} units pass")
    return 1 if notes else 0


if __name__ == "__main__":
    sys.exit(main())

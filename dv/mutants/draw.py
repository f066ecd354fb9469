#!/usr/bin/env python3
"""Draw mutant lines from the unit RTL and append them to dv/mutants/mutants.tsv.

Lines are drawn with shuf from a fixed random source, half from control
logic (conditions, state and handshake updates) and half from data-path
assignments. Each drawn line gets the first operator from OPERATORS that
changes it. Rows already in the table are kept; later draws only add rows. With
--relocate, a row whose line moved within its file is pointed at the nearest
line that still holds its text, and a row whose line moved to another file of
its unit at the line that holds the same place among lines of that text; no
row is drawn. With --changed REV, only
lines added or changed since the git revision REV are drawn.
"""
import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# fixed list of one-line faults, tried in order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1\b", "+ 2"),
    (r"- 1\b", "- 2"),
    (r"(?<=[^+])\+(?=[^+:])", "-"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\bif \(!", "if ("),
    (r"\bif \((?!!)", "if (!"),
    (r"(?<=\S) \^ ", " | "),
    (r"(?<=\S) & ", " | "),
    (r"(?<=\S) \| ", " & "),
]

CONTROL = re.compile(r"\b(if|case|state|_r\b|valid|ready|accept|drop|commit|credit|ack|nak|done|start)")


def changed_lines(revision, unit_files):
    """Line numbers of the working tree that git diff shows as added or changed since revision."""
    names = [str(path.relative_to(ROOT)) for path in unit_files]
    out = subprocess.run(["git", "diff", "-U0", "--no-color", "--no-ext-diff", revision, "--", *names],
                         cwd=ROOT, capture_output=True, text=True, check=True)
    lines = {}
    current = None
    for text in out.stdout.splitlines():
        if text.startswith("+++ "):
            current = None if text == "+++ /dev/null" else ROOT / text[len("+++ b/"):]
            lines.setdefault(current, set())
        elif text.startswith("@@") and current is not None:
            match = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
            start, count = int(match.group(1)), int(match.group(2) or 1)
            lines[current].update(range(start, start + count))
    return lines


def candidates(unit_files, only=None):
    control, data = [], []
    for path in unit_files:
        # a fault in the checks kept from synthesis would test the checks, not the design
        blocks = []
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            stripped = code.strip()
            if stripped.startswith(("`ifdef", "`ifndef")):
                blocks.append(stripped.split()[:2] == ["`ifndef", "SYNTHESIS"])
            elif stripped.startswith("`endif") and blocks:
                blocks.pop()
            if any(blocks) or (only is not None and number not in only.get(path, ())):
                continue
            if not stripped or stripped.startswith(("`", "assert", "a_", "property", "input", "output",
                                                    "logic", "localparam", "parameter", "module",
                                                    "import", "typedef", "end")):
                continue
            if "$" in code or mutate(text) is None:
                continue
            entry = f"{path.relative_to(ROOT)}:{number}"
            (control if CONTROL.search(code) else data).append(entry)
    return control, data


def shuf(lines, count, seed):
    source = ROOT / "build" / "mutants" / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(bytes((seed * 7919 + k * 104729) % 251 for k in range(1 << 16)))
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input="\n".join(lines), capture_output=True, text=True, check=True)
    return out.stdout.split()


NONBLOCKING = re.compile(r"^(\s*[\w.\[\]:+\-' ]+?<=)(.*)$")


def mutate(text):
    code, sep, comment = text.partition("//")
    # the target of a nonblocking assignment is kept; only its right side changes
    head, body = "", code
    match = NONBLOCKING.match(code)
    if match and not re.search(r"\b(if|for|while|assert)\b", match.group(1)):
        head, body = match.group(1), match.group(2)
    for pattern, replacement in OPERATORS:
        changed, hits = re.subn(pattern, replacement, body, count=1)
        if hits and changed != body:
            return head + changed + sep + comment
    return None


def unit_of(path, units):
    # the longest name wins, so that rd2d_flit_rx_release is not taken for rd2d_flit_rx
    names = [u for u in units if path.stem == u or path.stem.startswith(u + "_")]
    return max(names, key=len) if names else None


def occurrence(row, revision):
    """How many lines with the row's text stand before its line in the file at revision."""
    out = subprocess.run(["git", "show", f"{revision}:{row['file']}"], cwd=ROOT, capture_output=True, text=True)
    if out.returncode != 0:
        return 0
    lines = out.stdout.splitlines()[:int(row["line"]) - 1]
    return sum(1 for text in lines if text.strip() == row["old"])


def relocate(rows, revision):
    units = {row["unit"] for row in rows}
    for row in rows:
        lines = (ROOT / row["file"]).read_text().splitlines() if (ROOT / row["file"]).exists() else []
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index].strip() == row["old"]:
            continue
        hits = [n + 1 for n, text in enumerate(lines) if text.strip() == row["old"]]
        if hits:
            line = min(hits, key=lambda n: abs(n - int(row["line"])))
            print(f"{row['id']} {row['file']}:{row['line']} moved to {line}")
            row["line"] = str(line)
            continue
        # a line split off into another file of its unit keeps its place among lines of the same text
        found = {}
        for path in sorted((ROOT / "rtl").glob("rd2d_*.sv")):
            if str(path.relative_to(ROOT)) == row["file"] or unit_of(path, units) != row["unit"]:
                continue
            numbers = [n + 1 for n, text in enumerate(path.read_text().splitlines()) if text.strip() == row["old"]]
            if numbers:
                found[str(path.relative_to(ROOT))] = numbers
        if len(found) == 1:
            (file, numbers), = found.items()
            line = numbers[min(occurrence(row, revision), len(numbers) - 1)]
            print(f"{row['id']} {row['file']}:{row['line']} moved to {file}:{line}")
            row["file"], row["line"] = file, str(line)
        elif found:
            print(f"{row['id']} {row['file']}:{row['line']} is in several files: {' '.join(sorted(found))}")
        else:
            print(f"{row['id']} {row['file']}:{row['line']} is gone")


def write(rows):
    with TABLE.open("w", newline="") as out:
        writer = csv.DictWriter(out, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tests", help="file with one 'unit test-name' pair per line")
    parser.add_argument("--relocate", action="store_true")
    parser.add_argument("--since", metavar="REV", default="HEAD",
                        help="with --relocate, the revision whose line numbers the table holds")
    parser.add_argument("--changed", metavar="REV", help="draw only from lines added or changed since REV")
    args = parser.parse_args()

    if args.relocate:
        rows = list(csv.DictReader(TABLE.open(), delimiter="\t"))
        relocate(rows, args.since)
        write(rows)
        return 0
    if not args.tests:
        parser.error("--tests is needed to draw")

    unit_test = dict(line.split() for line in Path(args.tests).read_text().splitlines() if line.strip())
    files = sorted(p for p in (ROOT / "rtl").glob("rd2d_*.sv")
                   if any(p.stem == u or p.stem.startswith(u + "_") for u in unit_test))
    only = changed_lines(args.changed, files) if args.changed else None
    control, data = candidates(files, only)
    rows = list(csv.DictReader(TABLE.open(), delimiter="\t")) if TABLE.exists() else []
    taken = {(r["file"], r["line"]) for r in rows}
    picks = [("control", e) for e in shuf(control, args.count // 2, args.seed)]
    picks += [("data", e) for e in shuf(data, args.count - args.count // 2, args.seed + 1)]
    next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    for kind, entry in picks:
        file, line = entry.rsplit(":", 1)
        if (file, line) in taken:
            continue
        old = (ROOT / file).read_text().splitlines()[int(line) - 1]
        new = mutate(old)
        if new is None:
            continue
        # the longest name wins, so that rd2d_flit_rx_release is not taken for rd2d_flit_rx
        unit = max((u for u in unit_test if Path(file).stem == u or Path(file).stem.startswith(u + "_")),
                   key=len)
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": file, "line": line, "kind": kind,
                     "old": old.strip(), "new": new.strip(), "test": unit_test[unit]})
        next_id += 1
    write(rows)


if __name__ == "__main__":
    sys.exit(main())

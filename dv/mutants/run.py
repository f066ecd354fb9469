#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/mutants.tsv to a copy of rtl/ and run its test.

These are deliberate test bugs. A mutant is killed when its test fails by a
check, an assertion or the testbench's cycle watchdog; a build error or a
wall-clock time-out is reported as such and never counts as a kill.
"""
import argparse
import csv
import os
import re
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ENABLED = ROOT / "dv" / "mutants" / "enabled.txt"


def test_line(name):
    for line in (ROOT / "dv" / "tests.txt").read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words and words[0] == name:
            return words
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--all", action="store_true", help="ignore dv/mutants/enabled.txt")
    args = parser.parse_args()

    enabled = set(ENABLED.read_text().split()) if ENABLED.exists() else set()
    rows = list(csv.DictReader(TABLE.open(), delimiter="\t"))
    killed = survived = broken = 0
    for row in rows:
        if args.ids and row["id"] not in args.ids:
            continue
        if not args.ids and not args.all and row["unit"] not in enabled:
            continue
        work = ROOT / "build" / "mutants" / row["id"]
        shutil.rmtree(work, ignore_errors=True)
        work.mkdir(parents=True)
        shutil.copytree(ROOT / "rtl", work / "rtl")
        for name in ("dv", "sw", "doc"):
            (work / name).symlink_to(ROOT / name)
        target = work / row["file"]
        lines = target.read_text().splitlines(keepends=True)
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            print(f"GONE     {row['id']} {row['file']}:{row['line']}")
            broken += 1
            continue
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        target.write_text("".join(lines))

        words = test_line(row["test"])
        if words is None:
            print(f"NO TEST  {row['id']} {row['test']}")
            broken += 1
            continue
        compile_cmd = shlex.split(os.environ["SIM_COMPILE"].format(filelist=words[1], top=words[2]))
        if subprocess.run(compile_cmd, cwd=work, capture_output=True).returncode != 0:
            print(f"NO BUILD {row['id']} {row['file']}:{row['line']}")
            broken += 1
            continue
        env = dict(os.environ, RD2D_ROOT=str(work))
        result = subprocess.run([sys.executable, str(ROOT / "dv" / "run_tests.py"), f"^{re.escape(row['test'])}$",
                                 "--out", "build/mutant-test", "--jobs", "1"],
                                cwd=work, env=env, capture_output=True, text=True)
        summary = result.stdout
        if "(timeout)" in summary:
            print(f"TIMEOUT  {row['id']} {row['test']}")
            survived += 1
        elif result.returncode != 0 and re.search(r"^FAIL\s", summary, re.M):
            print(f"KILLED   {row['id']} {row['test']}")
            killed += 1
        else:
            print(f"SURVIVED {row['id']} {row['test']}")
            survived += 1
    print(f"{killed} passed, {survived + broken} failed")
    return 1 if survived or broken else 0


if __name__ == "__main__":
    sys.exit(main())

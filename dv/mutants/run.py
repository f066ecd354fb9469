#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/mutants.tsv to a copy of rtl/ and run its test.

These are deliberate test bugs. A mutant is killed when its test fails by a
check, an assertion or the testbench's cycle watchdog; a build error or a
wall-clock time-out is reported as such and never counts as a kill.

A mutant with an equivalence script (dv/mutants/<id>.eqy) is proved equal to
the design by eqy instead of being run, and one with a miter (dv/mutants/<id>.sby)
by SymbiYosys. Both read the design from gold/ and the faulty copy from rtl/.
Anything but a finished proof fails the run, whether or not the mutant is
listed as a known issue. With --ci the rows with a proof are left out, so
continuous integration runs only the rows that a test must catch.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ENABLED = ROOT / "dv" / "mutants" / "enabled.txt"
PROOF_TIMEOUT = 1800


def test_line(name):
    for line in (ROOT / "dv" / "tests.txt").read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words and words[0] == name:
            return words
    return None


def known_issues():
    path = ROOT / "doc" / "known_issues.rst"
    if not path.exists():
        return set()
    return set(re.findall(r"^\s*[-*]\s+``(M\d+)``:", path.read_text(), re.M))


def proof_of(row):
    for suffix in (".eqy", ".sby"):
        path = ROOT / "dv" / "mutants" / f"{row['id']}{suffix}"
        if path.exists():
            return path
    return None


def run_mutant(row, jobs):
    """A proof takes every slot that is free when it starts, and a test run takes one."""
    with run_tests.SLOTS.hold(jobs if proof_of(row) else 1) as held:
        return apply_and_run(row, held)


def apply_and_run(row, jobs):
    work = ROOT / "build" / "mutants" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    for name in ("dv", "sw", "doc", "formal"):
        (work / name).symlink_to(ROOT / name)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "GONE", f"{row['file']}:{row['line']}"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    proof = proof_of(row)
    if proof is not None and proof.suffix == ".sby":
        return prove_by_miter(work, proof)
    if proof is not None:
        return prove_equivalent(work, proof, jobs)

    words = test_line(row["test"])
    if words is None:
        return "NO TEST", row["test"]
    compile_cmd = shlex.split(os.environ["SIM_COMPILE"].format(filelist=words[1], top=words[2]))
    env = dict(run_tests.child_environment(), RD2D_ROOT=str(work))
    if subprocess.run(compile_cmd, cwd=work, capture_output=True, env=env).returncode != 0:
        return "NO BUILD", f"{row['file']}:{row['line']}"
    result = subprocess.run([sys.executable, str(ROOT / "dv" / "run_tests.py"), f"^{re.escape(row['test'])}$",
                             "--out", "build/mutant-test", "--jobs", "1"],
                            cwd=work, env=env, capture_output=True, text=True)
    if "(timeout" in result.stdout:
        return "TIMEOUT", row["test"]
    if result.returncode != 0 and re.search(r"^FAIL\s", result.stdout, re.M):
        return "KILLED", row["test"]
    return "SURVIVED", row["test"]


def prove_equivalent(work, proof, jobs):
    (work / "gold").symlink_to(ROOT / "rtl")
    log = work / "eqy.log"
    try:
        with open(log, "w") as out:
            result = subprocess.run(["eqy", "-f", str(proof), "-d", "eqy", "-j", str(jobs)],
                                    cwd=work, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=PROOF_TIMEOUT, env=run_tests.child_environment())
    except FileNotFoundError:
        return "NOT PROVED", "eqy not found"
    except subprocess.TimeoutExpired:
        return "NOT PROVED", f"time-out after {PROOF_TIMEOUT} s, {log}"
    text = log.read_text(errors="replace")
    if result.returncode == 0 and re.search(r"^EQY .*Successfully proved designs equivalent", text, re.M):
        return "PROVED", proof.name
    return "NOT PROVED", f"exit {result.returncode}, {log}"


def prove_by_miter(work, proof):
    (work / "gold").symlink_to(ROOT / "rtl")
    log = work / "sby.log"
    try:
        with open(log, "w") as out:
            result = subprocess.run(["sby", "--sequential", "-f", str(proof), "--prefix", "miter"],
                                    cwd=work, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=PROOF_TIMEOUT, env=run_tests.child_environment())
    except FileNotFoundError:
        return "NOT PROVED", "sby not found"
    except subprocess.TimeoutExpired:
        return "NOT PROVED", f"time-out after {PROOF_TIMEOUT} s, {log}"
    text = log.read_text(errors="replace")
    if result.returncode == 0 and re.search(r"DONE \(PASS, rc=0\)", text):
        return "PROVED", proof.name
    if re.search(r"DONE \(FAIL, rc=2\)", text):
        return "NOT EQUIVALENT", f"counterexample in {work / 'miter'}, {log}"
    return "NOT PROVED", f"exit {result.returncode}, {log}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--all", action="store_true", help="ignore dv/mutants/enabled.txt")
    parser.add_argument("--ci", action="store_true",
                        help="only the rows that a test must catch, as in continuous integration")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    enabled = set(ENABLED.read_text().split()) if ENABLED.exists() else set()
    listed = known_issues()
    rows = [row for row in csv.DictReader(TABLE.open(), delimiter="\t")
            if ((row["id"] in args.ids) if args.ids else (args.all or row["unit"] in enabled))
            and not (args.ci and proof_of(row))]
    killed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_mutant(row, args.jobs), rows))
    for row, (verdict, detail) in zip(rows, results):
        if verdict in ("KILLED", "PROVED"):
            killed += 1
        elif verdict in ("NOT PROVED", "NOT EQUIVALENT"):
            failed += 1
        elif row["id"] in listed:
            known += 1
            verdict += " (known issue)"
        else:
            failed += 1
        print(f"{verdict:26} {row['id']} {detail}")
    print(f"known issues: {known} listed mutants not caught, reported above and not counted below")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Run the tests listed in dv/tests.txt and print one line per test and a total.

A test listed in doc/known_issues.rst as ``name`` runs and is reported, but
its failure does not fail the run.
"""
import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(os.environ.get("RD2D_ROOT", Path(__file__).resolve().parent.parent)).resolve()


COVERAGE_SECTION = "Failing in the coverage build"


def known_issues(coverage=False):
    """Listed tests and cover points by name. The items of the coverage-build section
    apply to the coverage run alone, so they never excuse a failure in the simulator."""
    path = ROOT / "doc" / "known_issues.rst"
    if not path.exists():
        return {}
    issues = {}
    section = ""
    lines = path.read_text().splitlines()
    for index, line in enumerate(lines):
        if index + 1 < len(lines) and re.match(r"^=+$", lines[index + 1]) and line.strip():
            section = line.strip()
        if section == COVERAGE_SECTION and not coverage:
            continue
        match = re.match(r"^\s*[-*]\s+``([\w.\-]+)``:\s*(.*)$", line)
        if match:
            issues[match.group(1)] = match.group(2)
    return issues


def parse_tests(selected, listing="dv/tests.txt"):
    tests = []
    for number, line in enumerate((ROOT / listing).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 4 or not words[3].isdigit():
            sys.exit(f"{listing}:{number}: expected 'name filelist top seed [args]'")
        name, filelist, top, seed = words[:4]
        if selected and not any(re.fullmatch(pattern, name) for pattern in selected):
            continue
        tests.append((name, filelist, top, int(seed), words[4:]))
    return tests


def build_dpi(outdir):
    sources = sorted((ROOT / "dv" / "c").glob("*.c"))
    library = outdir / "librd2d_dpi.so"
    if not sources:
        source = outdir / "empty.c"
        source.write_text("void rd2d_dpi_unused(void) {}\n")
        sources = [source]
    cmd = ["cc", "-shared", "-fPIC", "-O2", f"-I{ROOT / 'sw'}", "-o", str(library)]
    cmd += [str(s) for s in sources] + ["-lz"]
    subprocess.run(cmd, check=True, cwd=ROOT)
    return library


def error_in_log(log):
    """A run that stopped on an error message but still exited 0 is a failure too.

    Verilator puts the simulation time in brackets before its messages ("[700] %Error: ...").
    """
    return re.search(r"^\s*(\[\d+\]\s*)?(%?Error|%?Fatal|\*\* Error|FATAL|ERROR)\b",
                     log.read_text(errors="replace"), re.M)


def run_one(test, dpi, outdir, timeout):
    name, filelist, top, seed, extra = test
    plusargs, init = [], []
    for word in extra:
        if word.startswith("init="):
            init = shlex.split(os.environ["SIM_RANDOM_INIT"].format(seed=seed, module=word[5:]))
        else:
            plusargs.append(word)
    cmd = shlex.split(os.environ["SIM_RUN"].format(
        filelist=filelist, top=top, seed=seed, dpi=dpi, plusargs=" ".join(plusargs)))
    log = outdir / f"{name}.log"
    start = time.time()
    try:
        with open(log, "w") as out:
            result = subprocess.run(cmd + init, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    if code == 0 and error_in_log(log):
        code = "error in log"
    return name, code, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tests", nargs="*", help="regular expressions of test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--list", default="dv/tests.txt", help="test list, relative to the root")
    parser.add_argument("--seeds", help="comma-separated seeds, each run in place of the listed seed as NAME_sSEED")
    args = parser.parse_args()

    if shutil.which(os.environ.get("SIM_TOOL", "")) is None:
        print("simulator not found")
        print("0 passed, 1 failed")
        return 1
    outdir = ROOT / args.out
    outdir.mkdir(parents=True, exist_ok=True)
    dpi = build_dpi(outdir)
    tests = parse_tests(args.tests, args.list)
    if args.seeds:
        seeds = [int(seed) for seed in args.seeds.split(",")]
        tests = [(f"{name}_s{seed}", filelist, top, seed, extra)
                 for seed in seeds for name, filelist, top, _, extra in tests]
    issues = known_issues()
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_one, test, dpi, outdir, args.timeout) for test in tests]
        for job in concurrent.futures.as_completed(jobs):
            name, code, seconds, log = job.result()
            if code == 0:
                passed += 1
                verdict = "PASS"
            elif name in issues:
                known += 1
                verdict = "FAIL (known issue)"
            else:
                failed += 1
                verdict = "FAIL"
            print(f"{verdict:20} {name:40} {seconds:7.1f} s  {log.relative_to(ROOT)}"
                  + ("" if code == 0 else f"  ({code})"), flush=True)

    print(f"known issues: {known} listed tests failed, reported above and not counted below")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

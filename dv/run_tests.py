#!/usr/bin/env python3
"""Run the tests listed in dv/tests.txt and print one line per test and a total.

A test listed in doc/known_issues.rst as ``name`` runs and is reported. Its
failure does not fail the run only when every error that it prints, or its
time-out, holds one of the messages that its item names. With --ci only the
tests of continuous integration run.
"""
import argparse
import concurrent.futures
import contextlib
import os
import re
import resource
import select
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(os.environ.get("RD2D_ROOT", Path(__file__).resolve().parent.parent)).resolve()


COVERAGE_SECTION = "Failing in the coverage build"


def known_issues(coverage=False):
    """Listed tests and cover points by name, each with the messages that its item names as
    literals after the word "message". The items of the coverage-build section apply to the
    coverage run alone, so they never excuse a failure in the simulator."""
    path = ROOT / "doc" / "known_issues.rst"
    if not path.exists():
        return {}
    issues = {}
    section = ""
    name = None
    lines = path.read_text().splitlines()
    for index, line in enumerate(lines):
        if index + 1 < len(lines) and re.match(r"^=+$", lines[index + 1]) and line.strip():
            section = line.strip()
        match = re.match(r"^\s*[-*]\s+``([\w.\-]+)``:\s*(.*)$", line)
        if match:
            name = None
            if section == COVERAGE_SECTION and not coverage:
                continue
            name = match.group(1)
            issues[name] = match.group(2)
        elif name and line.startswith(" "):
            issues[name] += " " + line.strip()
        else:
            name = None
    return {name: re.findall(r"message\s+``([^`]+)``", text) for name, text in issues.items()}


ERROR_LINE = re.compile(r"^\s*(?:\[\d+\]\s*)?(?:%?Error|%?Fatal|\*\* Error|FATAL|ERROR)\b:?\s*(.*)$", re.M)


def excused(issues, name, code, log):
    """None when the failure is the one that the known issue names, else the first error that
    the item does not name. The closing count of a bench's errors is not an error of its own."""
    if name not in issues:
        return "not listed"
    messages = [text for text in ERROR_LINE.findall(log.read_text(errors="replace"))
                if not re.search(r":\s*\d+ errors?\s*$", text)]
    if str(code).startswith("timeout"):
        messages.append(str(code))
    if not messages:
        return f"no error message ({code})"
    for text in messages:
        if not any(fragment in text for fragment in issues[name]):
            return text.strip()
    return None


def verdict(issues, name, code, log):
    """The verdict of a finished test and the note printed after it: PASS, FAIL (known issue)
    when the known issue names every error, else FAIL."""
    if code == 0:
        return "PASS", ""
    other = excused(issues, name, code, log)
    if other is None:
        return "FAIL (known issue)", f"  ({code})"
    note = f"  listed, but failed on: {other[:200]}" if name in issues else ""
    return "FAIL", f"  ({code})" + note


def in_ci(filelist, comment, step):
    """Continuous integration simulates every unit test and the tests marked '# ci:', and runs
    the tests marked '# cov:' in the coverage build. A test marked '# ci cov:' runs in both."""
    marks = comment.split(":", 1)[0].split() if ":" in comment else []
    if step == "coverage":
        return "cov" in marks
    return filelist.startswith("dv/unit/") or "ci" in marks


def parse_tests(selected, listing="dv/tests.txt", ci=None):
    tests = []
    for number, line in enumerate((ROOT / listing).read_text().splitlines(), 1):
        line, _, comment = line.partition("#")
        line = line.strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 4 or not words[3].isdigit():
            sys.exit(f"{listing}:{number}: expected 'name filelist top seed [args]'")
        name, filelist, top, seed = words[:4]
        if ci and not in_ci(filelist, comment, ci):
            continue
        if selected and not any(re.fullmatch(pattern, name) for pattern in selected):
            continue
        tests.append((name, filelist, top, int(seed), words[4:]))
    return tests


class Slots:
    """Job slots shared with the make that started this run, so that steps running side by side
    keep to one budget. A job takes the slot that make gave this process while it is free, or
    else a token from make's jobserver. Outside make the pool size is the limit."""

    def __init__(self):
        self.lock = threading.Lock()
        self.own_free = True
        self.fifo = None
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match and os.path.exists(match.group(1)):
            self.fifo = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)

    def take(self, wait):
        """The own slot (None) or a token, or False when none is free and wait is not set."""
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return None
            try:
                return os.read(self.fifo, 1)
            except BlockingIOError:
                if not wait:
                    return False
                # the own slot frees without a wake-up on the fifo, so look again now and then
                select.select([self.fifo], [], [], 0.2)

    @contextlib.contextmanager
    def hold(self, wanted=1):
        """Hold one slot, and up to wanted if they are free, and give the number held."""
        if self.fifo is None:
            yield wanted
            return
        slots = [self.take(wait=True)]
        while len(slots) < wanted:
            slot = self.take(wait=False)
            if slot is False:
                break
            slots.append(slot)
        try:
            yield len(slots)
        finally:
            for slot in slots:
                if slot is None:
                    with self.lock:
                        self.own_free = True
                else:
                    os.write(self.fifo, slot)


SLOTS = Slots()


def child_environment():
    """The environment for a child that keeps within the slots its parent holds for it."""
    return {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS")}


def by_duration(tests):
    """Longest first, by the coverage build's times, so that a run does not end on one long
    test. A seed variant takes its test's time, and a test the table lacks counts as the longest."""
    durations = {}
    table = ROOT / "dv" / "coverage" / "durations.txt"
    for line in (table.read_text().splitlines() if table.exists() else []):
        words = line.split("#", 1)[0].split()
        if len(words) == 2:
            durations[words[0]] = float(words[1])
    longest = max(durations.values(), default=0.0) + 1
    return sorted(tests, key=lambda test: -durations.get(
        test[0], durations.get(re.sub(r"_s\d+$", "", test[0]), longest)))


def build_dpi(outdir):
    sources = sorted((ROOT / "dv" / "c").glob("*.c"))
    library = outdir / "librd2d_dpi.so"
    if not sources:
        source = outdir / "empty.c"
        source.write_text("void rd2d_dpi_unused(void) {}\n")
        sources = [source]
    cmd = ["cc", "-shared", "-fPIC", "-O2", f"-I{ROOT / 'sw'}", "-o", str(library)]
    cmd += [str(s) for s in sources] + ["-lz", "-lcrypto"]
    subprocess.run(cmd, check=True, cwd=ROOT)
    return library


def error_in_log(log):
    """A run that stopped on an error message but still exited 0 is a failure too.

    Verilator puts the simulation time in brackets before its messages ("[700] %Error: ...").
    """
    return ERROR_LINE.search(log.read_text(errors="replace"))


def run_one(test, dpi, outdir, cpu_limit, wall_limit):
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
    with SLOTS.hold():
        start = time.time()
        with open(log, "w") as out:
            process = subprocess.Popen(cmd + init, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                       env=child_environment())

        # The limit is on processor time, so a loaded machine does not fail a test that is only
        # slowed. The kernel stops the run with SIGXCPU at the limit. The wall-clock limit catches
        # a run that waits.
        try:
            resource.prlimit(process.pid, resource.RLIMIT_CPU, (cpu_limit, cpu_limit + 30))
        except ProcessLookupError:
            pass

        # waited on here rather than by subprocess, which drops the processor time
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            if time.time() - start > wall_limit:
                process.kill()
                pid, status, usage = os.wait4(process.pid, 0)
                code = f"timeout, {wall_limit} s"
                break
            time.sleep(0.2)
    cpu = usage.ru_utime + usage.ru_stime
    if code == -signal.SIGXCPU or (code == -signal.SIGKILL and cpu >= cpu_limit):
        code = f"timeout, {cpu_limit} s of processor time"
    if code == 0 and error_in_log(log):
        code = "error in log"
    return name, code, time.time() - start, cpu, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tests", nargs="*", help="regular expressions of test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900, help="processor seconds a test may take")
    parser.add_argument("--wall-timeout", type=int, default=7200, help="seconds a test may take")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--list", default="dv/tests.txt", help="test list, relative to the root")
    parser.add_argument("--seeds", help="comma-separated seeds, each run in place of the listed seed as NAME_sSEED")
    parser.add_argument("--ci", action="store_const", const="test", help="only the tests of continuous integration")
    args = parser.parse_args()

    if shutil.which(os.environ.get("SIM_TOOL", "")) is None:
        print("simulator not found")
        print("0 passed, 1 failed")
        return 1
    outdir = ROOT / args.out
    outdir.mkdir(parents=True, exist_ok=True)
    dpi = build_dpi(outdir)
    tests = by_duration(parse_tests(args.tests, args.list, ci=args.ci))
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
        jobs = [pool.submit(run_one, test, dpi, outdir, args.timeout, args.wall_timeout) for test in tests]
        for job in concurrent.futures.as_completed(jobs):
            name, code, seconds, cpu, log = job.result()
            result, note = verdict(issues, name, code, log)
            passed += result == "PASS"
            known += result == "FAIL (known issue)"
            failed += result == "FAIL"
            print(f"{result:20} {name:40} {seconds:7.1f} s {cpu:7.1f} s cpu  {log.relative_to(ROOT)}{note}",
                  flush=True)

    print(f"known issues: {known} listed tests failed, reported above and not counted below")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

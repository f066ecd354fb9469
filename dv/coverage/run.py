#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the test plan's cover points, measured with Verilator."""
import argparse
import collections
import concurrent.futures
import contextlib
import os
import re
import resource
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
HERE = Path(__file__).resolve().parent
COVER_FILE = "dv/coverage/rd2d_cov.sv"
TWO_DIE_BENCH = "dv/top/tb_top.sv"
TARGET = 90.0
DURATIONS = HERE / "durations.txt"
LEFT_TO_REGRESS = HERE / "left_to_regress.txt"
PLURAL = {"line": "lines", "branch": "branches", "cover point": "cover points"}

VERILATOR = [
    "verilator", "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-TIMESCALEMOD",
]


def make_flags(filelist):
    # -O2 runs a two-die test about nine times faster than -O0, and large_files.mk keeps it off the
    # one file whose compile would otherwise take most of the build. The bonded top splits into
    # dozens of files that each hold one function of some 18,000 lines, which take 10 to 16
    # minutes each at -O2, so its bench takes -O1. The mixed bench runs one short test, which
    # costs less at -O0 than its build does at -O1. The crypto send unit's bench had not
    # finished one file after 43 minutes at -O2, and builds in under five minutes at -O0.
    levels = {"tb_top_x128": "-O1", "tb_top_x128_x64": "-O0", "tb_crypt_tx": "-O0",
              "tb_crypt_tx_stack0": "-O0"}
    level = levels.get(Path(filelist).stem, "-O2")
    return ["-MAKEFLAGS", f"OPT_FAST={level} -f {HERE / 'large_files.mk'}"]


def flatten(filelist, sources, cfiles):
    for line in (ROOT / filelist).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            flatten(line[3:].strip(), sources, cfiles)
        elif line.endswith(".c"):
            cfiles.append(line)
        else:
            sources.append(line)


class Budget:
    """Compile jobs shared by the builds that run side by side outside make."""

    def __init__(self, size):
        self.size = size
        self.free = size
        self.ready = threading.Condition()

    @contextlib.contextmanager
    def hold(self, wanted):
        wanted = min(wanted, self.size)
        with self.ready:
            self.ready.wait_for(lambda: self.free >= wanted)
            self.free -= wanted
        try:
            yield wanted
        finally:
            with self.ready:
                self.free += wanted
                self.ready.notify_all()


def build(filelist, top, outdir, jobs, options, budget, reuse):
    name = Path(filelist).stem
    bench = outdir / "bench" / name
    bench.mkdir(parents=True, exist_ok=True)
    log = bench / "build.log"
    if reuse and (bench / "sim").exists():
        return filelist, 0, 0.0, 0.0, log
    sources, cfiles = [], []
    flatten(filelist, sources, cfiles)
    if TWO_DIE_BENCH in sources:
        sources.append(COVER_FILE)
    (bench / "files.f").write_text("\n".join(sources) + "\n")

    # C files are built apart, because Verilator would compile them as C++ and mangle the DPI names
    cfiles += [str(path.relative_to(ROOT)) for path in sorted((ROOT / "dv" / "c").glob("*.c"))]
    library = bench / "libdpi.so"
    # Under make the build's own make takes its further slots from the jobserver as they free.
    under_make = run_tests.SLOTS.fifo is not None
    start = time.time()
    with budget.hold(1 if under_make else jobs) as allowed, \
            run_tests.SLOTS.hold(1 if under_make else allowed) as held, open(log, "w") as out:
        code = subprocess.run(["cc", "-shared", "-fPIC", "-O2", "-Isw", "-o", str(library)] + cfiles
                              + ["-lz", "-lcrypto"], cwd=ROOT, stdout=out, stderr=subprocess.STDOUT).returncode
        cpu = 0.0
        if code == 0:
            process = subprocess.Popen(VERILATOR + make_flags(filelist) + [
                "--top-module", top, "-f", str(bench / "files.f"), "--Mdir", str(bench / "obj"),
                "-o", str(bench / "sim"), *([] if under_make else ["-j", str(held)]), *options,
                "-LDFLAGS", f"-Wl,-rpath,{bench} {library}"], cwd=ROOT, stdout=out,
                stderr=subprocess.STDOUT, env=None if under_make else run_tests.child_environment())
            _, status, usage = os.wait4(process.pid, 0)
            code = os.waitstatus_to_exitcode(status)
            cpu = usage.ru_utime + usage.ru_stime
    return filelist, code, time.time() - start, cpu, log


def run(test, outdir, cpu_limit, wall_limit):
    name, filelist, top, seed, extra = test
    bench = outdir / "bench" / Path(filelist).stem
    data = outdir / "data" / f"{name}.dat"
    data.unlink(missing_ok=True)
    args = [f"+verilator+seed+{seed}", f"+verilator+coverage+file+{data}", "+verilator+error+limit+100"]
    for word in extra:
        args.append("+verilator+rand+reset+2" if word.startswith("init=") else word)
    log = outdir / "log" / f"{name}.log"
    with run_tests.SLOTS.hold():
        return measure(name, data, args, bench, log, cpu_limit, wall_limit)


def measure(name, data, args, bench, log, cpu_limit, wall_limit):
    start = time.time()
    with open(log, "w") as out:
        process = subprocess.Popen([str(bench / "sim")] + args, cwd=ROOT, stdout=out,
                                   stderr=subprocess.STDOUT)

    # The limit is on processor time, so a loaded machine does not fail a test that is only slowed.
    # The kernel stops the run with SIGXCPU at the limit. The wall-clock limit catches a run that waits.
    try:
        resource.prlimit(process.pid, resource.RLIMIT_CPU, (cpu_limit, cpu_limit + 30))
    except ProcessLookupError:
        pass
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if time.time() - start > wall_limit:
            process.kill()
            pid, status, usage = os.wait4(process.pid, 0)
            break
        time.sleep(0.5)
    process.returncode = os.waitstatus_to_exitcode(status)
    wall = time.time() - start
    cpu = usage.ru_utime + usage.ru_stime

    code = process.returncode
    if code == -signal.SIGXCPU or (code == -signal.SIGKILL and cpu >= cpu_limit):
        code = f"timeout, {cpu_limit} s of processor time"
    elif wall > wall_limit:
        code = f"timeout, {wall_limit} s"
    if code == 0 and run_tests.error_in_log(log):
        code = "error in log"
    if code == 0 and not data.exists():
        code = "no coverage data"
    return name, code, wall, cpu, log


def load_durations():
    durations = {}
    if DURATIONS.exists():
        for line in DURATIONS.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if len(words) == 2:
                durations[words[0]] = float(words[1])
    return durations


def save_durations(durations):
    lines = [f"{name} {seconds:.0f}" for name, seconds in
             sorted(durations.items(), key=lambda item: (-item[1], item[0]))]
    DURATIONS.write_text("# processor seconds of each test in the coverage build, written by run.py --record\n"
                         + "\n".join(lines) + "\n")


def points(paths):
    """Merged hit counts by source point, over every instance of a module.

    A cover point is named by its module and its path below the bound instance, so the two
    dies and the builds merge.
    """
    merged = collections.Counter()
    for path in paths:
        for line in path.read_text(errors="replace").splitlines():
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            page = fields.get("page", "")
            if page.startswith(("v_line/", "v_branch/")):
                key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""), page,
                       fields.get("o", ""), fields.get("S", ""))
            else:
                # the page names the module with its parameters, which differ between the builds
                key = (fields.get("f", ""), int(fields.get("l", 0)), "", page.split("__")[0],
                       fields.get("h", "").split("u_cov.")[-1].replace("__DOT__", "."), "")
            merged[key] += int(match.group(2))
    return merged


def load_exclusions():
    """Excluded source lines by file, from rules of the form 'glob selector reason'."""
    rules = []
    for number, line in enumerate((HERE / "exclusions.txt").read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.match(r'^(\S+)\s+(assertions|function \w+|first "[^"]+" after "[^"]+")\s+(\S.*)$', line)
        if not match:
            sys.exit(f"dv/coverage/exclusions.txt:{number}: expected 'file selector reason'")
        rules.append((match.group(1), match.group(2)))

    excluded = collections.defaultdict(set)
    for pattern, selector in rules:
        files = sorted(ROOT.glob(pattern))
        if not files:
            sys.exit(f"dv/coverage/exclusions.txt: no file matches {pattern}")
        for path in files:
            lines = path.read_text().splitlines()
            name = str(path.relative_to(ROOT))
            if selector.startswith("first "):
                # the first line holding the text after the one line that holds the anchor
                text, anchor = re.findall(r'"([^"]+)"', selector)
                anchors = [index for index, line in enumerate(lines) if anchor in line]
                found = [index for index in range(anchors[0] + 1, len(lines))
                         if text in lines[index]] if len(anchors) == 1 else []
                if not found:
                    sys.exit(f"dv/coverage/exclusions.txt: {name} has {len(anchors)} lines holding "
                             f"{anchor!r}, and no line holding {text!r} after the one")
                excluded[name].add(found[0] + 1)
                continue
            if selector == "assertions":
                start, stop = r"^\s*`ifndef SYNTHESIS\b", r"^\s*`endif\b"
            else:
                start, stop = rf"^\s*function\b.*\b{selector[9:]}\s*\(", r"^\s*endfunction\b"
            inside = False
            for index, text in enumerate(lines, 1):
                if re.match(start, text):
                    inside = True
                if inside:
                    excluded[name].add(index)
                if inside and re.match(stop, text):
                    inside = False
    return excluded


def load_left_to_regress():
    """Benches that the continuous-integration subset does not build, and the cover points that
    only their tests hit, each with its reason."""
    benches, cover_points = {}, {}
    labels = set(re.findall(r"^\s*(\w+)\s*:", (ROOT / COVER_FILE).read_text(), re.M))
    for number, line in enumerate(LEFT_TO_REGRESS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        words = line.split(None, 2)
        where = f"dv/coverage/{LEFT_TO_REGRESS.name}:{number}"
        if len(words) < 3 or words[0] not in ("bench", "point"):
            sys.exit(f"{where}: expected 'bench FILELIST reason' or 'point NAME reason'")
        kind, name, reason = words
        if kind == "bench" and not (ROOT / name).exists():
            sys.exit(f"{where}: no file {name}")
        if kind == "point" and name not in labels:
            sys.exit(f"{where}: {COVER_FILE} has no cover point {name}")
        (benches if kind == "bench" else cover_points)[name] = reason.strip()
    return benches, cover_points


def changed_lines(revision):
    """Lines of rtl/ that differ from revision, by file; a new file counts whole."""
    diff = subprocess.run(["git", "diff", "--unified=0", "--no-renames", revision, "--", "rtl/"], cwd=ROOT,
                          check=True, capture_output=True, text=True).stdout
    changed = collections.defaultdict(set)
    name = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            name = line[6:] if line.startswith("+++ b/") else None
            continue
        match = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if match and name:
            first, count = int(match.group(1)), int(match.group(2) or 1)
            changed[name].update(range(first, first + count))
    return changed


def tally(lines, branches, excluded, selected=None):
    """Hit, total and excluded counts of lines and branches, and the missed ones, within the
    selected lines by file (every line when None)."""
    figures = {}
    missed = collections.defaultdict(list)
    for kind, table in (("line", lines), ("branch", branches)):
        total = hit = skipped = 0
        for key, count in sorted(table.items()):
            path, line = key[0], key[1]
            if selected is not None and line not in selected.get(path, ()):
                continue
            if line in excluded[path]:
                skipped += 1
                continue
            total += 1
            if count:
                hit += 1
            else:
                missed[kind].append(f"{path}:{line}" + (f" {key[3]}" if kind == "branch" else ""))
        figures[kind] = (hit, total, skipped)
    return figures, missed


def print_by_file(lines, branches, excluded, changed):
    """One row per file: lines and branches of the whole file, and of its changed lines."""
    def cell(hit, total):
        return f"{hit}/{total} {100.0 * hit / total:5.1f}%" if total else "-"

    names = sorted({key[0] for key in lines} | {key[0] for key in branches})
    if changed is not None:
        names = [name for name in names if name in changed]
    print(f"{'file':34} {'lines':>16} {'branches':>16}" + (f" {'changed lines':>16} {'changed branches':>16}"
                                                          if changed is not None else ""))
    for name in names:
        whole, _ = tally(lines, branches, excluded, {name: range(1, 1 << 20)})
        row = f"{name:34} {cell(*whole['line'][:2]):>16} {cell(*whole['branch'][:2]):>16}"
        if changed is not None:
            part, _ = tally(lines, branches, excluded, {name: changed[name]})
            row += f" {cell(*part['line'][:2]):>16} {cell(*part['branch'][:2]):>16}"
        print(row)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tests", nargs="*", help="regular expressions of test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="simulations at once")
    parser.add_argument("--build-jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800, help="processor seconds a test may take")
    parser.add_argument("--wall-timeout", type=int, default=7200, help="seconds a test may take")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--list", default="dv/tests.txt", help="test list, relative to the root")
    parser.add_argument("--report", action="store_true", help="report on the data of an earlier run")
    parser.add_argument("--all", action="store_true", help="run the tests of skipped_tests.txt too")
    parser.add_argument("--ci", action="store_const", const="coverage", help="only the tests marked '# cov:' or '# ci cov:', less the benches of left_to_regress.txt")
    parser.add_argument("--record", action="store_true",
                        help="write the processor times of the tests that ran to their end to dv/coverage/durations.txt")
    parser.add_argument("--reuse", action="store_true", help="keep the benches already built in --out")
    parser.add_argument("--changed", metavar="REV",
                        help="also give the figures of the rtl/ lines added or changed since REV")
    parser.add_argument("--by-file", action="store_true",
                        help="give the figures of each rtl/ file, and with --changed those of its changed lines")
    args = parser.parse_args()

    outdir = ROOT / args.out
    for folder in ("bench", "data", "log"):
        (outdir / folder).mkdir(parents=True, exist_ok=True)
    tests = run_tests.parse_tests(args.tests, args.list, ci=args.ci)
    issues = run_tests.known_issues(coverage=True)
    failed = 0

    # tests left out of the coverage run, each with its reason
    skipped = {}
    for line in (HERE / "skipped_tests.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, _, reason = line.strip().partition(" ")
            skipped[name] = reason
    for name in sorted(skipped):
        if not args.all and any(test[0] == name for test in tests):
            print(f"{'SKIPPED':20} {name}: {skipped[name]}")
    if not args.all:
        tests = [test for test in tests if test[0] not in skipped]

    # benches and cover points that the subset leaves to make regress
    left_benches, left_points = load_left_to_regress() if args.ci else ({}, {})
    for name, filelist, *_ in tests:
        if filelist in left_benches:
            print(f"{'LEFT TO REGRESS':20} {name}: {left_benches[filelist]}")
    tests = [test for test in tests if test[1] not in left_benches]

    # The two-die benches are built first, each on every build job and split finer, because a
    # few of their default groups take most of the time. The bonded one is the largest.
    benches = sorted({(filelist, top) for _, filelist, top, _, _ in tests},
                     key=lambda bench: (not bench[0].startswith("dv/top/"), "x128" not in bench[0], bench[0]))
    broken = set()
    if args.report:
        benches = []
    budget = Budget(args.build_jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.build_jobs) as pool:
        jobs = [pool.submit(build, filelist, top, outdir,
                            args.build_jobs if filelist.startswith("dv/top/") else 1,
                            ["--output-groups", "32"] if filelist.startswith("dv/top/") else [],
                            budget, args.reuse)
                for filelist, top in benches]
        for job in concurrent.futures.as_completed(jobs):
            filelist, code, seconds, cpu, log = job.result()
            if code != 0:
                broken.add(filelist)
            print(f"{'BUILT' if code == 0 else 'BUILD FAIL':20} {filelist:40} {seconds:7.1f} s {cpu:7.1f} s cpu  "
                  f"{log.relative_to(ROOT)}", flush=True)

    # Longest tests start first, so the run does not end on one long test. A test without a
    # recorded time counts as the longest, because new tests are mostly two-die ones.
    durations = load_durations()
    longest = max(durations.values(), default=0.0) + 1
    order = sorted(tests, key=lambda test: -durations.get(test[0], longest))

    passed = known = 0
    measured = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run, test, outdir, args.timeout, args.wall_timeout) for test in order
                if test[1] not in broken and not args.report]
        for job in concurrent.futures.as_completed(jobs):
            name, code, seconds, cpu, log = job.result()
            if not str(code).startswith("timeout"):
                measured[name] = cpu
            result, note = run_tests.verdict(issues, name, code, log)
            passed += result == "PASS"
            known += result == "FAIL (known issue)"
            failed += result == "FAIL"
            print(f"{result:20} {name:40} {seconds:7.1f} s {cpu:7.1f} s cpu  {log.relative_to(ROOT)}{note}",
                  flush=True)
    for name, filelist, *_ in tests:
        if filelist in broken:
            failed += 1
            print(f"{'FAIL (not built)':20} {name}")

    if args.record and measured:
        durations.update(measured)
        save_durations(durations)

    # merged database and annotated sources, for finding what was missed
    data_files = [outdir / "data" / f"{test[0]}.dat" for test in tests]
    data_files = [path for path in data_files if path.exists()]
    merged = points(data_files)
    if data_files:
        subprocess.run(["verilator_coverage", "--write", str(outdir / "merged.dat")]
                       + [str(path) for path in data_files], cwd=ROOT, check=False)
        subprocess.run(["verilator_coverage", "--annotate", str(outdir / "annotated"),
                        str(outdir / "merged.dat")], cwd=ROOT, check=False,
                       stdout=subprocess.DEVNULL)
    excluded = load_exclusions()

    # Lines are the source lines that a line point spans, so a long block weighs more than a short one.
    lines = collections.defaultdict(int)
    branches = {}
    for (path, line, column, page, comment, span), count in merged.items():
        if not path.startswith("rtl/"):
            continue
        if page.startswith("v_line/"):
            for part in (span or str(line)).split(","):
                first, _, last = part.partition("-")
                for number in range(int(first), int(last or first) + 1):
                    lines[(path, number)] += count
        elif page.startswith("v_branch/"):
            key = (path, line, column, comment)
            branches[key] = branches.get(key, 0) + count

    figures, missed = tally(lines, branches, excluded)
    if args.changed:
        changed_figures, changed_missed = tally(lines, branches, excluded, changed_lines(args.changed))
        missed.update(changed_missed)

    # cover points of the test plan; a missed one listed in the known issues or left to make
    # regress is reported, not counted
    cover_total = cover_hit = cover_known = 0
    cover_left = []
    for (path, line, column, page, comment, span), count in sorted(merged.items()):
        if path != COVER_FILE or page.startswith(("v_line/", "v_branch/")):
            continue
        cover_total += 1
        if count:
            cover_hit += 1
        elif comment in issues:
            cover_known += 1
            missed["cover point"].append(f"{path}:{line} {page} {comment} (known issue)")
        elif comment.rsplit(".", 1)[-1] in left_points:
            label = comment.rsplit(".", 1)[-1]
            cover_left.append(f"{label} ({left_points[label]})")
            missed["cover point"].append(f"{path}:{line} {page} {comment} (left to make regress)")
        else:
            missed["cover point"].append(f"{path}:{line} {page} {comment}")

    for kind, items in missed.items():
        scope = f" (lines changed since {args.changed})" if args.changed and kind != "cover point" else ""
        print(f"missed {PLURAL[kind]}{scope}: {len(items)}")
        for item in items:
            print(f"  {item}")
    if not args.report:
        print(f"tests under Verilator: {passed} passed, {failed} failed, "
              f"{known} failed and listed as known issues")
    short = failed > 0
    for kind, (hit, total, skipped) in figures.items():
        percent = 100.0 * hit / total if total else 0.0
        print(f"{kind} coverage: {hit}/{total} = {percent:.1f}% ({skipped} excluded), target {TARGET:.0f}%")
        short |= total == 0 or percent < TARGET
    if args.changed:
        for kind, (hit, total, skipped) in changed_figures.items():
            percent = 100.0 * hit / total if total else 0.0
            print(f"{kind} coverage of the lines changed since {args.changed}: {hit}/{total} = {percent:.1f}% "
                  f"({skipped} excluded), target {TARGET:.0f}%")
            short |= total == 0 or percent < TARGET
    if args.by_file:
        print_by_file(lines, branches, excluded, changed_lines(args.changed) if args.changed else None)
    print(f"cover points: {cover_hit}/{cover_total} hit, {cover_known} missed and listed as known issues")
    if args.ci:
        print(f"cover points left to make regress: {', '.join(cover_left) or 'none'}")
    short |= cover_total == 0 or cover_hit + cover_known + len(cover_left) < cover_total
    print("coverage " + ("short" if short else "met"))
    return 1 if short else 0


if __name__ == "__main__":
    sys.exit(main())

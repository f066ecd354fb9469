#!/usr/bin/env python3
"""Link-up time and eye-centre accuracy over seeded PHY models."""
import argparse
import concurrent.futures
import os
import re
import shutil
import sys

import run_tests

LINKUP_LIMIT = 90000
CENTRED_PCT = 99.0
TOP = "tb_top"

# filelist and test of each build
BUILDS = {
    "x64": ("dv/top/tb_top.f", "sweep_linkup"),
    "x128": ("dv/top/tb_top_x128.f", "bond_sweep_linkup"),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seeds", type=int, default=200)
    parser.add_argument("--first", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900, help="processor seconds a run may take")
    parser.add_argument("--wall-timeout", type=int, default=7200, help="seconds a run may take")
    parser.add_argument("--bonded", action="store_true", help="the bonded build (x128)")
    parser.add_argument("--out")
    args = parser.parse_args()

    build = "x128" if args.bonded else "x64"
    filelist, test = BUILDS[build]
    out = args.out or ("build/sweep_x128" if args.bonded else "build/sweep")
    result = re.compile(test + r": link-up die A (\d+) die B (\d+) link cycles, (\d+) of (\d+) lanes within")
    miss_line = re.compile(test + r": miss (.*)$", re.M)

    if shutil.which(os.environ.get("SIM_TOOL", "")) is None:
        print("simulator not found")
        return 1
    outdir = run_tests.ROOT / out
    outdir.mkdir(parents=True, exist_ok=True)
    dpi = run_tests.build_dpi(outdir)
    seeds = range(args.first, args.first + args.seeds)
    tests = [(f"seed_{seed}", filelist, TOP, seed, [f"+test={test}", "init=rd2d_top"]) for seed in seeds]

    results = {}
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_tests.run_one, test, dpi, outdir, args.timeout, args.wall_timeout) for test in tests]
        for job in concurrent.futures.as_completed(jobs):
            name, code, seconds, _, log = job.result()
            seed = int(name.split("_")[1])
            text = log.read_text(errors="replace")
            match = result.search(text)
            if code != 0 or not match:
                failed.append(seed)
            if not match:
                print(f"seed {seed:4}: no result ({code}), see {log.relative_to(run_tests.ROOT)}", flush=True)
                continue
            cycles_a, cycles_b, centred, lanes = (int(value) for value in match.groups())
            results[seed] = (max(cycles_a, cycles_b), centred, lanes)
            verdict = "" if code == 0 else f"  FAIL ({code}), see {log.relative_to(run_tests.ROOT)}"
            print(f"seed {seed:4}: link-up A {cycles_a} B {cycles_b} link cycles, "
                  f"{centred} of {lanes} lanes within one step{verdict}", flush=True)
            for miss in miss_line.findall(text):
                print(f"seed {seed:4}: miss {miss}", flush=True)

    lanes = sum(row[2] for row in results.values())
    centred = sum(row[1] for row in results.values())
    worst = max((row[0] for row in results.values()), default=0)
    percent = 100.0 * centred / lanes if lanes else 0.0
    print(f"{build} build, seeds run {len(results)} of {len(tests)}, failed or not reported {len(failed)}"
          + (f" ({', '.join(str(seed) for seed in sorted(failed))})" if failed else ""))
    print(f"link-up at most {worst} link cycles, requirement at most {LINKUP_LIMIT}")
    print(f"{centred} of {lanes} lanes ({percent:.3f}%) within one step of the true centre, "
          f"requirement at least {CENTRED_PCT:.0f}%")
    ok = not failed and len(results) == len(tests) and worst <= LINKUP_LIMIT and percent >= CENTRED_PCT
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())

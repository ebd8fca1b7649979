#!/usr/bin/env python3
"""Build and run the Verilator tests listed in dv/**/tests.txt."""
import argparse
import concurrent.futures as cf
import glob
import os
import re
import shlex
import subprocess
import sys
import threading

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed\s*$")
# Optimize only the code that runs every cycle. The constructors, which hold
# tens of thousands of coverage point registrations at the top level, take
# minutes per file at -O1 and seconds at the default -O0.
VFLAGS = ["--binary", "--assert", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
          "--x-assign", "unique", "--x-initial", "unique", "-MAKEFLAGS", "OPT_FAST=-O1",
          "-Irtl"]


def parse_lists():
    builds, tests = {}, []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "**", "tests.txt"), recursive=True)):
        for line in open(path):
            words = shlex.split(line, comments=True)
            if not words:
                continue
            if words[0] == "build":
                builds[words[1]] = (words[2], words[3], words[4:])
            elif words[0] == "test":
                tests.append((words[1], words[2], words[3:]))
            else:
                sys.exit(f"{path}: cannot parse: {line.strip()}")
    return builds, tests


def known_issues():
    path = os.path.join(ROOT, "dv", "known_issues.txt")
    known = {}
    if os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def build(name, spec, outdir, coverage=False):
    top, flist, extra = spec
    mdir = os.path.join(outdir, name)
    cover = ["--coverage-line", "--coverage-user"] if coverage else []
    # Compile the top-level builds on every core, one object per output file.
    # Grouping the output into as many files as build jobs, Verilator's default,
    # leaves a few huge files that take far longer than the rest together.
    jobs = int(os.environ.get("BPSW_BUILD_JOBS", 0)) or (os.cpu_count() or 2)
    jobs = jobs if name.startswith("top_") else 2
    cmd = ["verilator", *VFLAGS, *cover, "--top-module", top, "-f", flist, "--Mdir", mdir,
           "-o", "sim", "-j", "2", "--build-jobs", str(jobs), "--output-groups", "0", *extra]
    log = os.path.join(outdir, f"{name}.build.log")
    with open(log, "w") as f:
        rc = subprocess.call(cmd, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT)
    return rc == 0, log


def run(test, outdir, timeout, coverage=False):
    name, bname, args = test
    log = os.path.join(outdir, f"{name}.log")
    exe = os.path.join(outdir, bname, "sim")
    if coverage:
        args = [*args, f"+verilator+coverage+file+{os.path.join(outdir, 'coverage', name)}.dat"]
    try:
        with open(log, "w") as f:
            rc = subprocess.call([exe, *args], cwd=ROOT, stdout=f, stderr=subprocess.STDOUT,
                                 timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, "wall-clock time-out", log
    lines = [l for l in open(log, errors="replace").read().splitlines() if l.strip()]
    last = lines[-1] if lines else ""
    m = SUMMARY.match(last)
    if rc != 0:
        return False, f"exit status {rc}", log
    if not m:
        return False, f"no closing summary line (last line: {last[:80]!r})", log
    if int(m.group(2)) != 0 or int(m.group(1)) == 0:
        return False, last, log
    return True, last, log


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--filter", default="", help="regex on test names")
    ap.add_argument("--out", default=os.path.join(ROOT, "build", "sim"))
    ap.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    ap.add_argument("--timeout", type=int, default=1200)
    ap.add_argument("--coverage", action="store_true",
                    help="build with line and user coverage and keep one data file per test")
    opts = ap.parse_args()
    builds, tests = parse_lists()
    tests = [t for t in tests if re.search(opts.filter, t[0])]
    if not tests:
        sys.exit("no tests selected")
    os.makedirs(opts.out, exist_ok=True)
    if opts.coverage:
        os.makedirs(os.path.join(opts.out, "coverage"), exist_ok=True)
    known = known_issues()
    passed, failed, known_failed = [], [], []
    # Start the top-level builds first, because they take longest
    needed = sorted({t[1] for t in tests}, key=lambda name: (not name.startswith("top_"), name))

    def report(name, ok, why, log):
        if ok:
            passed.append(name)
            print(f"PASS {name}: {why}", flush=True)
        elif name in known:
            known_failed.append(name)
            print(f"KNOWN {name}: {why} (known issue: {known[name]})", flush=True)
        else:
            failed.append(name)
            print(f"FAIL {name}: {why}, see {os.path.relpath(log, ROOT)}", flush=True)

    # Start each build's tests as soon as that build is done, so short tests
    # run while the long builds compile
    with cf.ThreadPoolExecutor(opts.jobs) as build_pool, \
            cf.ThreadPoolExecutor(opts.jobs) as run_pool:
        builds_due = {}
        for bname in needed:
            if bname not in builds:
                print(f"build {bname} is not defined in any tests.txt", flush=True)
                for t in tests:
                    if t[1] == bname:
                        report(t[0], False, f"build {bname} is not defined", bname)
                continue
            print(f"building {bname}", flush=True)
            builds_due[build_pool.submit(build, bname, builds[bname], opts.out, opts.coverage)] = bname
        lock = threading.Lock()

        # A runner error fails its test rather than vanishing inside the callback
        def finished(name, fut):
            error = fut.exception()
            with lock:
                if error is None:
                    report(name, *fut.result())
                else:
                    report(name, False, f"runner error {error!r}", opts.out)

        runs_due = []
        for fut in cf.as_completed(builds_due):
            bname = builds_due[fut]
            ok, log = fut.result()
            with lock:
                print(f"built {bname}: {'ok' if ok else 'FAILED'}", flush=True)
            for t in tests:
                if t[1] != bname:
                    continue
                if ok:
                    job = run_pool.submit(run, t, opts.out, opts.timeout, opts.coverage)
                    job.add_done_callback(lambda done, name=t[0]: finished(name, done))
                    runs_due.append(job)
                else:
                    with lock:
                        report(t[0], False, f"build {bname} failed", log)
        cf.wait(runs_due)
    if known_failed:
        print(f"{len(known_failed)} failing tests are listed as known issues: {' '.join(sorted(known_failed))}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Build and run the Verilator tests listed in dv/**/tests.txt."""
import argparse
import concurrent.futures as cf
import glob
import hashlib
import heapq
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
RANDOM_STATE = "+verilator+rand+reset+2"
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed\s*$")
VFLAGS = ["--cc", "--exe", "--main", "--assert", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
          "--x-assign", "unique", "--x-initial", "unique", "-Irtl"]
# Optimize only the code that runs every cycle. The constructors, which hold
# tens of thousands of coverage point registrations at the top level, take
# minutes per file at -O1 and seconds at the default -O0.
MAKE_VARS = ["OPT_FAST=-O1"]
# Every build and test except the first build and its own tests runs at this
# nice level, so that it takes only the cores that the full-size top level
# leaves idle. At equal priority the single-threaded Verilator pass of that
# build got about a fifth of a core on a loaded machine.
SIDE_NICE = 10
# A test's time limit counts CPU seconds, which load does not stretch. The
# wall-clock limit, this many times longer, only stops a test that hangs
# without using the CPU.
WALL_FACTOR = 4
# Compile through ccache where it is installed, with one cache in the build
# folder, so that the Verilator runtime files that every build compiles with
# the same flags are compiled once, and a build repeated in another folder
# (such as a mutant copy's base build) takes every object from the cache.
# The sloppiness settings let it cache the compiles that read Verilator's
# precompiled headers.
CACHE_DIR = os.environ.get("BPSW_CCACHE_DIR") or os.path.join(ROOT, "build", "ccache")
CACHE_ENV = {"CCACHE_DIR": CACHE_DIR, "CCACHE_DEPEND": "1", "CCACHE_MAXSIZE": "4G",
             "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime"}
BUILD_STAMP = "bpsw_build.json"
DURATIONS = "durations.json"
# Run times kept in the repository, so that a clean clone also starts its longest tests first
SAVED_DURATIONS = os.path.join(ROOT, "dv", "test_durations.txt")


def cores():
    """Cores that this process may use, as nproc counts them, unless BPSW_JOBS gives a number."""
    given = int(os.environ.get("BPSW_JOBS", 0) or 0)
    if given > 0:
        return given
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 2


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
                # Start every simulation from random initial state
                if RANDOM_STATE not in words[3:]:
                    sys.exit(f"{path}: test {words[1]} does not pass {RANDOM_STATE}")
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


def build_threads(spec):
    """Threads that a build's simulations use: Verilator's --threads, else one."""
    extra = spec[2]
    for index, word in enumerate(extra):
        if word == "--threads" and index + 1 < len(extra):
            return max(1, int(extra[index + 1]))
        if word.startswith("--threads="):
            return max(1, int(word.split("=", 1)[1]))
    return 1


def saved_durations():
    found = {}
    if os.path.exists(SAVED_DURATIONS):
        for number, line in enumerate(open(SAVED_DURATIONS), 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) != 2 or not re.fullmatch(r"\d+(\.\d+)?", words[1]):
                sys.exit(f"{SAVED_DURATIONS}:{number}: cannot parse (want: test seconds)")
            found[words[0]] = float(words[1])
    return found


def save_durations(durations, tests):
    names = {t[0] for t in tests}
    with open(SAVED_DURATIONS, "w") as f:
        f.write("# Test run times in seconds, written by scripts/run_tests.py --save-durations.\n"
                "# The runner starts the longest tests first; times from the output folder take precedence.\n")
        for name in sorted(n for n in durations if n in names):
            f.write(f"{name} {durations[name]:.0f}\n")


def generated_files(mdir):
    """Content hash and times of the sources that Verilator wrote into an object folder."""
    found = {}
    if os.path.isdir(mdir):
        for entry in os.scandir(mdir):
            if entry.is_file() and entry.name.endswith((".cpp", ".h", ".mk")):
                with open(entry.path, "rb") as f:
                    digest = hashlib.sha1(f.read()).hexdigest()
                found[entry.name] = (digest, entry.stat().st_atime_ns, entry.stat().st_mtime_ns)
    return found


def niced(command, side):
    return ["nice", "-n", str(SIDE_NICE), *command] if side and shutil.which("nice") else command


def call_timed(command, timeout=None, **popen_args):
    """Exit status, None after a time-out, and user plus system seconds of a command and its children."""
    # Reap the child with wait4, because Popen's own wait drops its resource usage
    proc = subprocess.Popen(command, **popen_args)
    deadline = None if timeout is None else time.monotonic() + timeout
    timed_out = False
    while True:
        pid, status, usage = os.wait4(proc.pid, 0 if deadline is None or timed_out else os.WNOHANG)
        if pid:
            break
        if time.monotonic() > deadline:
            proc.kill()
            timed_out = True
        else:
            time.sleep(0.2)
    proc.returncode = os.waitstatus_to_exitcode(status)
    return (None if timed_out else proc.returncode), usage.ru_utime + usage.ru_stime


def build(name, spec, outdir, coverage=False, side=False):
    start = time.monotonic()
    top, flist, extra = spec
    mdir = os.path.join(outdir, name)
    cover = ["--coverage-line", "--coverage-user"] if coverage else []
    # Verilate and compile the top-level builds on every core, one object per
    # output file. Grouping the output into as many files as build jobs,
    # Verilator's default, leaves a few huge files that take far longer than
    # the rest together.
    jobs = int(os.environ.get("BPSW_BUILD_JOBS", 0)) or cores()
    jobs = jobs if name.startswith("top_") else 2
    options = [*VFLAGS, *cover, "--top-module", top, "-f", flist, "-o", "sim", "-j", str(jobs),
               "--output-groups", "0", *extra]
    log = os.path.join(outdir, f"{name}.build.log")
    verilate_cpu = compile_cpu = 0.0

    # Reuse the objects of an earlier build with the same options. Sources that
    # Verilator writes again unchanged get their old times back, so that make
    # compiles only the files that differ; any change of options starts afresh.
    stamp = {"options": options, "make": MAKE_VARS,
             "verilator": subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout}
    stamp_file = os.path.join(mdir, BUILD_STAMP)
    try:
        reuse = json.load(open(stamp_file)) == stamp
    except (OSError, ValueError):
        reuse = False
    if not reuse:
        shutil.rmtree(mdir, ignore_errors=True)
    before = generated_files(mdir)
    with open(log, "w") as f:
        f.write(f"{'reusing' if reuse else 'no'} earlier objects in {os.path.relpath(mdir, ROOT)}\n")
        f.flush()
        rc, verilate_cpu = call_timed(niced(["verilator", *options, "--Mdir", mdir], side), cwd=ROOT,
                                      stdout=f, stderr=subprocess.STDOUT)
        if rc == 0:
            kept = 0
            for fname, (digest, atime, mtime) in generated_files(mdir).items():
                if before.get(fname, ("",))[0] == digest:
                    os.utime(os.path.join(mdir, fname), ns=before[fname][1:])
                    kept += 1
            f.write(f"{kept} generated files unchanged\n")
            f.flush()
            cache, env = [], None
            if shutil.which("ccache"):
                cache, env = ["OBJCACHE=ccache"], dict(os.environ, **CACHE_ENV)
            rc, compile_cpu = call_timed(niced(["make", "-C", mdir, "-f", f"V{top}.mk", f"-j{jobs}",
                                                *MAKE_VARS, *cache], side), cwd=ROOT, stdout=f,
                                         stderr=subprocess.STDOUT, env=env)
    if rc == 0 and os.environ.get("BPSW_SLIM_BUILDS") == "1":
        # Keep only the executable where disk is short; the next build starts afresh
        for entry in os.scandir(mdir):
            if entry.name != "sim":
                if entry.is_dir(follow_symlinks=False):
                    shutil.rmtree(entry.path, ignore_errors=True)
                else:
                    os.remove(entry.path)
    elif rc == 0:
        with open(stamp_file, "w") as f:
            json.dump(stamp, f)
    elif os.path.exists(stamp_file):
        os.remove(stamp_file)
    return rc == 0, log, time.monotonic() - start, verilate_cpu, compile_cpu


def run(test, outdir, timeout, coverage=False, side=False):
    name, bname, args = test
    log = os.path.join(outdir, f"{name}.log")
    exe = os.path.join(outdir, bname, "sim")
    if coverage:
        args = [*args, f"+verilator+coverage+file+{os.path.join(outdir, 'coverage', name)}.dat"]
    # Flush every line, so that a test stopped by the time-out leaves its progress
    command = [exe, *args]
    if shutil.which("stdbuf"):
        command = ["stdbuf", "-oL", "-eL", *command]
    wall = timeout
    if shutil.which("prlimit"):
        command = ["prlimit", f"--cpu={timeout}:{timeout + 10}", *command]
        wall = WALL_FACTOR * timeout
    command = niced(command, side)
    with open(log, "w") as f:
        rc, cpu = call_timed(command, timeout=wall, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT)
    if rc is None:
        return False, f"wall-clock time-out ({wall} s)", log, cpu
    lines = [l for l in open(log, errors="replace").read().splitlines() if l.strip()]
    last = lines[-1] if lines else ""
    m = SUMMARY.match(last)
    if wall != timeout and rc == -signal.SIGXCPU:
        return False, f"CPU time-out ({timeout} s)", log, cpu
    if rc != 0:
        return False, f"exit status {rc}", log, cpu
    if not m:
        return False, f"no closing summary line (last line: {last[:80]!r})", log, cpu
    if int(m.group(2)) != 0 or int(m.group(1)) == 0:
        return False, last, log, cpu
    return True, last, log, cpu


def expected_seconds(test, builds, durations):
    """Run time from the last run in this folder, else a guess from the build and the cycle count."""
    name, bname, args = test
    if name in durations:
        return durations[name]
    cycles = next((int(a.split("=", 1)[1]) for a in args if re.fullmatch(r"\+cycles=\d+", a)), 20000)
    params = " ".join(builds.get(bname, ("", "", []))[2])
    if bname.startswith("top_"):
        scale = 0.02 if "PORTS_PER_LEAF=8" in params else 0.002
    else:
        scale = 0.001
    return cycles * scale


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--filter", default="", help="regex on test names")
    ap.add_argument("--out", default=os.path.join(ROOT, "build", "sim"))
    ap.add_argument("--jobs", type=int, help="builds and tests at a time (default: half the cores"
                    " for builds, every core for tests)")
    ap.add_argument("--timeout", type=int, default=1200,
                    help=f"CPU seconds a test may take; the wall-clock limit is {WALL_FACTOR} times"
                    " longer (without prlimit, the wall-clock limit is this)")
    ap.add_argument("--coverage", action="store_true",
                    help="build with line and user coverage and keep one data file per test")
    ap.add_argument("--plain-build", action="append", default=[], metavar="BUILD",
                    help="build this one without coverage instrumentation even with --coverage")
    ap.add_argument("--save-durations", action="store_true",
                    help="write the run times known after this run to dv/test_durations.txt")
    opts = ap.parse_args()
    build_jobs = opts.jobs or max(1, cores() // 2)
    run_jobs = opts.jobs or cores()
    builds, tests = parse_lists()
    all_tests = tests
    tests = [t for t in tests if re.search(opts.filter, t[0])]
    if not tests:
        sys.exit("no tests selected")
    unknown = [b for b in opts.plain_build if b not in builds]
    if unknown:
        sys.exit(f"--plain-build names builds that no tests.txt defines: {' '.join(unknown)}")
    os.makedirs(opts.out, exist_ok=True)
    if opts.coverage:
        os.makedirs(os.path.join(opts.out, "coverage"), exist_ok=True)
    known = known_issues()
    durations_file = os.path.join(opts.out, DURATIONS)
    durations = saved_durations()
    if os.path.exists(durations_file):
        try:
            durations.update(json.load(open(durations_file)))
        except ValueError:
            print(f"ignoring unreadable {os.path.relpath(durations_file, ROOT)}", flush=True)
    passed, failed, known_failed = [], [], []
    build_cpu, test_cpu = {}, {}
    lock = threading.Lock()
    start = time.monotonic()

    def report(name, ok, why, log=None, seconds=None, cpu=None):
        spent = f" ({seconds:.0f} s" if seconds is not None else ""
        spent += f", {cpu:.1f} s of processor time)" if cpu is not None else (")" if spent else "")
        with lock:
            if ok:
                passed.append(name)
                print(f"PASS {name}: {why}{spent}", flush=True)
            elif name in known:
                known_failed.append(name)
                print(f"KNOWN {name}: {why}{spent} (known issue: {known[name]})", flush=True)
            else:
                failed.append(name)
                where = f", see {os.path.relpath(log, ROOT)}" if log else ""
                print(f"FAIL {name}: {why}{spent}{where}", flush=True)

    # Start the builds whose tests run longest first: the top level, then the rest
    needed = {t[1] for t in tests}
    def build_weight(bname):
        return -sum(expected_seconds(t, builds, durations) for t in tests if t[1] == bname)
    needed = sorted(needed, key=lambda b: (not b.startswith("top_"), build_weight(b), b))

    # The first build and its tests run at normal priority and the rest fill
    # the cores that they leave idle. Tests wait in one queue, the first
    # build's ahead of the rest and each longest expected run first, so that a
    # long top-level test does not queue behind short unit tests when its build ends.
    lead = needed[0]
    queue = []
    queue_ready = threading.Condition(lock)
    builds_left = [0]

    # A test of a multithreaded build takes one run slot per thread. Tests
    # take their slots in queue order, so a wide one is not starved by narrow ones.
    slots_free = [run_jobs]
    slot_turn = threading.Lock()
    slot_change = threading.Condition(threading.Lock())

    def worker():
        while True:
            with queue_ready:
                while not queue and builds_left[0]:
                    queue_ready.wait()
                if not queue:
                    return
                _, _, _, test = heapq.heappop(queue)
            need = min(run_jobs, build_threads(builds[test[1]]))
            with slot_turn, slot_change:
                while slots_free[0] < need:
                    slot_change.wait()
                slots_free[0] -= need
            began = time.monotonic()
            cpu = None
            try:
                covered = opts.coverage and test[1] not in opts.plain_build
                ok, why, log, cpu = run(test, opts.out, opts.timeout, covered, test[1] != lead)
            except Exception as error:  # A runner error fails its test rather than vanishing
                ok, why, log = False, f"runner error {error!r}", None
            finally:
                with slot_change:
                    slots_free[0] += need
                    slot_change.notify_all()
            seconds = time.monotonic() - began
            with lock:
                durations[test[0]] = round(seconds, 1)
                if cpu is not None:
                    test_cpu[test[0]] = cpu
            report(test[0], ok, why, log, seconds, cpu)

    with cf.ThreadPoolExecutor(build_jobs) as build_pool:
        builds_due = {}
        for bname in needed:
            if bname not in builds:
                print(f"build {bname} is not defined in any tests.txt", flush=True)
                for t in tests:
                    if t[1] == bname:
                        report(t[0], False, f"build {bname} is not defined in any tests.txt")
                continue
            covered = opts.coverage and bname not in opts.plain_build
            note = "" if covered or not opts.coverage else " without coverage instrumentation"
            note += "" if bname == lead else f" at nice {SIDE_NICE}"
            print(f"building {bname}{note}", flush=True)
            builds_due[build_pool.submit(build, bname, builds[bname], opts.out, covered,
                                         bname != lead)] = bname
        builds_left[0] = len(builds_due)
        workers = [threading.Thread(target=worker) for _ in range(run_jobs)]
        for thread in workers:
            thread.start()

        for fut in cf.as_completed(builds_due):
            bname = builds_due[fut]
            try:
                ok, log, seconds, verilate_cpu, compile_cpu = fut.result()
                why = (f"{'ok' if ok else 'FAILED'} in {seconds:.0f} s, processor time {verilate_cpu:.0f} s"
                       f" to verilate and {compile_cpu:.0f} s to compile")
                build_cpu[bname] = verilate_cpu + compile_cpu
            except Exception as error:
                ok, log, why = False, None, f"FAILED, runner error {error!r}"
            with lock:
                print(f"built {bname}: {why}", flush=True)
            own = [t for t in tests if t[1] == bname]
            if not ok:
                for t in own:
                    report(t[0], False, f"build {bname} failed", log)
            with queue_ready:
                if ok:
                    for order, t in enumerate(own):
                        heapq.heappush(queue, (bname != lead, -expected_seconds(t, builds, durations),
                                               order, t))
                builds_left[0] -= 1
                queue_ready.notify_all()
        for thread in workers:
            thread.join()

    # Keep this run's times, so that the next run in this folder orders its tests by them
    try:
        with open(durations_file, "w") as f:
            json.dump(durations, f, indent=1, sort_keys=True)
    except OSError as error:
        print(f"could not write {durations_file}: {error}", flush=True)
    if opts.save_durations:
        save_durations(durations, all_tests)
        print(f"run times written to {os.path.relpath(SAVED_DURATIONS, ROOT)}", flush=True)
    print(f"all tests done in {time.monotonic() - start:.0f} s", flush=True)

    # Show the processor time of each build with its tests, the largest first
    by_build = {}
    for bname, cpu in build_cpu.items():
        by_build.setdefault(bname, [0.0, 0.0, 0])[0] = cpu
    for tname, bname, _ in tests:
        if tname in test_cpu:
            entry = by_build.setdefault(bname, [0.0, 0.0, 0])
            entry[1] += test_cpu[tname]
            entry[2] += 1
    for bname, (bcpu, tcpu, count) in sorted(by_build.items(), key=lambda item: -sum(item[1][:2])):
        print(f"processor time of {bname}: {bcpu:.0f} s to build, {tcpu:.0f} s in {count} tests", flush=True)
    print(f"processor time: {sum(build_cpu.values()):.0f} s in {len(build_cpu)} builds,"
          f" {sum(test_cpu.values()):.0f} s in {len(test_cpu)} tests", flush=True)
    if known_failed:
        print(f"{len(known_failed)} failing tests are listed as known issues: {' '.join(sorted(known_failed))}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

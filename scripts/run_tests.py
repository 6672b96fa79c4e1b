#!/usr/bin/env python3
"""Build and run the simulation tests listed in dv/*/tests.txt, and dv/*/regress.txt on request, with Verilator."""

import argparse
import glob
import os
import re
import shutil
import shlex
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "sim")
SECONDS_FILE = os.path.join(ROOT, "dv", "test_seconds.txt")
COVERAGE_DATA = os.path.join(ROOT, "build", "coverage", "data")

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-TIMESCALEMOD",
    "--x-assign", "unique", "--x-initial", "unique",
    "-O2", "--output-groups", "8",
]
OPTIMIZED_MAKEFLAGS = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
QUICK_MAKEFLAGS = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Line and branch points, counted over the RTL only by the configuration file, and cover properties
COVERAGE_FLAGS = {
    "lines": ["--coverage-line", "--coverage-user", os.path.join(ROOT, "dv", "coverage", "coverage.vlt")],
    "points": ["--coverage-user"],
}
COVER_POINTS = os.path.join(ROOT, "dv", "coverage", "chp_cover_points.sv")
CORE_FILE = "rtl/top/chp_core.sv"

# Testbenches built with line and branch points. Every other testbench counts cover points only,
# because line points double the build of a top-level testbench and make its tests run up to twice as
# long, and the unit testbenches left out here reached no line or branch that these do not reach.
LINE_COVERAGE = {
    "tb_acq", "tb_acq_shallow", "tb_chp_fe", "tb_chp_fe_dual", "tb_chp_fifo", "tb_chp_timebase",
    "tb_corr_array", "tb_corr_dual", "tb_dma", "tb_fec", "tb_fft", "tb_idu", "tb_loop", "tb_loop_fp",
    "tb_regs", "tb_seq", "tb_seq_regs",
}

# Testbenches compiled at -O0 throughout. -O0 builds two to four times faster but runs a test five
# to ten times slower, so it pays only where the tests are short beside the build.
QUICK_BUILDS = {
    "tb_acq_shallow", "tb_chp_fe_dual", "tb_chp_fifo", "tb_chp_ram", "tb_fft", "tb_idu_cordic",
    "tb_idu_single", "tb_ref_viterbi", "tb_regs", "tb_regs_single", "tb_seq", "tb_seq_regs",
}

# First line of a test's log that makes its verdict a failure: an error line of a testbench, whose
# counter then fails the test at its end, a verdict of failure, or a Verilator error or fatal
FIRST_ERROR = re.compile(r"^\s*(\[[^\]]*\]\s*)?(ERROR\b|TEST FAILED|%Error|%Fatal)")

# Cost of a test or build missing from the seconds table
DEFAULT_SECONDS = 60.0


# Tests of make test from dv/*/tests.txt, and with regress those of dv/*/regress.txt as well
def read_tests(selected, exact=False, regress=False):
    tests = []
    paths = glob.glob(os.path.join(ROOT, "dv", "*", "tests.txt"))
    if regress:
        paths += glob.glob(os.path.join(ROOT, "dv", "*", "regress.txt"))
    for path in sorted(paths):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                fields = shlex.split(line)
                if len(fields) < 4:
                    sys.exit(f"{path}:{number}: expected name, file list, top and seed")
                name, filelist, top, seed = fields[:4]
                if exact and selected and name not in selected:
                    continue
                if not exact and selected and not any(name.startswith(s) for s in selected):
                    continue
                tests.append(dict(name=name, filelist=filelist, top=top, seed=int(seed), args=fields[4:]))
    return tests


def read_known_issues():
    known = {}
    path = os.path.join(ROOT, "dv", "known_issues.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def read_seconds():
    seconds = {}
    if os.path.exists(SECONDS_FILE):
        with open(SECONDS_FILE) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if len(fields) == 2:
                    seconds[fields[0]] = float(fields[1])
    return seconds


# Run a command to its end or the time limit, returning its exit code (or "timeout") and CPU seconds.
# With stop_at_error, a command whose log shows an error line is stopped there with the code "error".
def execute(cmd, log, timeout=None, env=None, stop_at_error=False):
    deadline = None if timeout is None else time.time() + timeout
    stopped = None
    with open(log, "w") as handle, open(log, errors="replace") as reader:
        process = subprocess.Popen(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, env=env)
        partial = ""
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if stop_at_error:
                # Read whole lines only, keeping a line still being written for the next pass
                lines = (partial + reader.read()).split("\n")
                partial = lines.pop()
                if any(FIRST_ERROR.match(line) for line in lines):
                    stopped = "error"
            if deadline is not None and time.time() > deadline:
                stopped = "timeout"
            if stopped:
                process.kill()
                _, status, usage = os.wait4(process.pid, 0)
                break
            time.sleep(0.1)
    # Tell the process object that it was reaped here, through wait4 for its CPU time
    process.returncode = os.waitstatus_to_exitcode(status)
    return stopped or process.returncode, usage.ru_utime + usage.ru_stime


def build_env():
    env = dict(os.environ)
    if shutil.which("ccache"):
        # Hash paths inside the tree relative to it, so that mutant copies hit the cache of the tree
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
        env["CCACHE_BASEDIR"] = ROOT
    return env


# A mutant run builds with the same flags as the whole suite, so that it finds its objects in the cache
def quick_build(key, seconds=None):
    return key[1] in QUICK_BUILDS


# True when a file list, or one it includes, names the file
def lists_file(filelist, target):
    with open(os.path.join(ROOT, filelist)) as handle:
        for line in handle:
            fields = line.split("//", 1)[0].split()
            if fields[:1] == ["-f"] and len(fields) > 1 and lists_file(fields[1], target):
                return True
            if fields == [target]:
                return True
    return False


# Coverage kind of a testbench: "lines" (line, branch and cover points) or "points" (cover points)
def coverage_kind(key, seconds=None):
    return "lines" if key[1] in LINE_COVERAGE else "points"


def build(key, threads, quick=False, coverage=None):
    filelist, top = key
    out = os.path.join(BUILD, top)
    makeflags = QUICK_MAKEFLAGS if quick else OPTIMIZED_MAKEFLAGS
    cmd = ["verilator", *VERILATOR_FLAGS, "-MAKEFLAGS", makeflags, "-j", str(threads)]

    # Bind the cover points only where the core is built, because they watch its interfaces
    if coverage:
        cmd += COVERAGE_FLAGS[coverage]
    cmd += ["-f", os.path.join(ROOT, filelist)]
    if coverage and lists_file(filelist, CORE_FILE):
        cmd.append(COVER_POINTS)
    cmd += ["--top-module", top, "-Mdir", out, "-o", top]
    log = os.path.join(out, "build.log")
    try:
        os.makedirs(out, exist_ok=True)
        code, cpu = execute(cmd, log, env=build_env())
    except OSError as error:
        return False, f"{log} ({error})", 0.0
    return code == 0, log, cpu


def run(test, timeout, coverage=False, stop_at_error=False):
    binary = os.path.join(BUILD, test["top"], test["top"])
    log = os.path.join(BUILD, test["top"], f"{test['name']}.log")
    cmd = [binary, f"+verilator+seed+{test['seed']}", "+verilator+rand+reset+2", *test["args"]]

    # Give every test its own coverage file, and remove an old one so that a crash leaves none
    if coverage:
        data = os.path.join(COVERAGE_DATA, f"{test['name']}.dat")
        os.makedirs(COVERAGE_DATA, exist_ok=True)
        if os.path.exists(data):
            os.remove(data)
        cmd.append(f"+verilator+coverage+file+{data}")

    # Flush the log line by line, so that a test stopped at the time limit still shows how far it got
    if shutil.which("stdbuf"):
        cmd = ["stdbuf", "-oL", "-eL", *cmd]
    try:
        code, cpu = execute(cmd, log, timeout=timeout, stop_at_error=stop_at_error)
    except OSError as error:
        return False, f"could not start ({error})", log, 0.0
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    return passed, code, log, cpu


class Scheduler:
    """Builds and tests in one pool, the longest chain of work first."""

    def __init__(self, tests, jobs, timeout, known, seconds, coverage=False, quick=False, stop_at_error=False):
        self.jobs = jobs
        self.coverage = coverage
        self.quick = quick
        self.stop_at_error = stop_at_error
        self.timeout = timeout
        self.known = known
        self.seconds = seconds
        self.lock = threading.Condition()
        self.keys = sorted({(t["filelist"], t["top"]) for t in tests})
        self.tests_of = {key: [t for t in tests if (t["filelist"], t["top"]) == key] for key in self.keys}
        self.ready = []
        self.pending_builds = list(self.keys)
        self.running = 0
        self.passed = self.failed = self.known_failed = 0
        self.cpu = {"build": 0.0, "test": 0.0}

    def cost(self, name):
        return self.seconds.get(name, DEFAULT_SECONDS)

    def build_priority(self, key):
        return self.cost("build:" + key[1]) + max(self.cost(t["name"]) for t in self.tests_of[key])

    # Take the ready item with the longest chain behind it, builds and tests alike
    def next_item(self):
        candidates = [(self.cost(t["name"]), "test", t) for t in self.ready]
        candidates += [(self.build_priority(k), "build", k) for k in self.pending_builds]
        if not candidates:
            return None
        _, kind, item = max(candidates, key=lambda c: c[0])
        if kind == "test":
            self.ready.remove(item)
        else:
            self.pending_builds.remove(item)
        return kind, item

    def build_threads(self):
        # Give a build the cores that no other work can use yet
        waiting = len(self.ready) + len(self.pending_builds)
        return max(1, min(4, self.jobs - self.running - waiting))

    def do_build(self, key, threads):
        covered = coverage_kind(key, self.seconds) if self.coverage else None
        ok, log, cpu = build(key, threads, self.quick or quick_build(key, self.seconds), covered)
        with self.lock:
            self.cpu["build"] += cpu
            write_seconds({"build:" + key[1]: cpu})
            note = {"lines": " with coverage", "points": " with cover points only"}.get(covered, "")
            print(f"  build {key[1]}{note}: {'ok' if ok else 'FAILED, see ' + log} {cpu:.0f}s", flush=True)
            if ok:
                for t in self.tests_of[key]:
                    t["coverage"] = bool(covered)
                self.ready.extend(self.tests_of[key])
            else:
                for t in self.tests_of[key]:
                    print(f"FAIL {t['name']} (testbench did not build)", flush=True)
                    self.failed += 1

    def do_test(self, t):
        # Report a test that could not be started or read as a failure of that test alone
        try:
            ok, code, log, cpu = run(t, self.timeout, t.get("coverage", False), self.stop_at_error)
        except Exception as error:
            with self.lock:
                self.failed += 1
                print(f"FAIL {t['name']} (runner error: {error})", flush=True)
            return
        with self.lock:
            self.cpu["test"] += cpu
            write_seconds({t["name"]: self.timeout if code == "timeout" else cpu})
            if ok:
                self.passed += 1
                note = "  (listed as a known issue, now passing)" if t["name"] in self.known else ""
                print(f"PASS {t['name']} {cpu:.0f}s{note}", flush=True)
            elif t["name"] in self.known:
                self.known_failed += 1
                print(f"KNOWN {t['name']} exit {code}: {self.known[t['name']]} ({log})", flush=True)
            else:
                self.failed += 1
                note = ", stopped at its first error line" if code == "error" else ""
                print(f"FAIL {t['name']} exit {code}{note} {cpu:.0f}s ({log})", flush=True)

    def worker(self):
        while True:
            with self.lock:
                while True:
                    item = self.next_item()
                    if item or (not self.pending_builds and self.running == 0):
                        break
                    self.lock.wait()
                if item is None:
                    self.lock.notify_all()
                    return
                threads = self.build_threads() if item[0] == "build" else 1
                self.running += 1
            try:
                if item[0] == "build":
                    self.do_build(item[1], threads)
                else:
                    self.do_test(item[1])
            finally:
                with self.lock:
                    self.running -= 1
                    self.lock.notify_all()

    def run(self):
        print(f"building {len(self.keys)} testbenches and running "
              f"{sum(len(v) for v in self.tests_of.values())} tests, {self.jobs} at a time", flush=True)
        workers = [threading.Thread(target=self.worker) for _ in range(self.jobs)]
        for w in workers:
            w.start()
        for w in workers:
            w.join()


# Merge CPU seconds into build/sim/test_seconds.txt as they come, in the format of dv/test_seconds.txt
def write_seconds(measured):
    path = os.path.join(BUILD, "test_seconds.txt")
    seconds = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if len(fields) == 2:
                    seconds[fields[0]] = fields[1]
    seconds.update({name: f"{value:.0f}" for name, value in measured.items()})
    os.makedirs(BUILD, exist_ok=True)
    with open(path, "w") as handle:
        handle.write("# CPU seconds of each testbench build and test, a test stopped at the time limit as the limit,\n")
        handle.write("# written by scripts/run_tests.py\n")
        for name in sorted(seconds):
            handle.write(f"{name} {seconds[name]}\n")
    return path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tests", nargs="*", help="name prefixes to run")
    parser.add_argument("--exact", action="store_true", help="take the names as whole test names")
    parser.add_argument("--regress", action="store_true",
                        help="add the regression tests of dv/*/regress.txt to those of dv/*/tests.txt")
    # Count the cores this process may run on, so that a run under taskset keeps to them
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and cover-property coverage, one data file a test")
    parser.add_argument("--quick", action="store_true",
                        help="compile every selected testbench at -O0, for a run that rebuilds its whole model")
    parser.add_argument("--stop-at-first-error", action="store_true",
                        help="stop a test at the first line that reports an error and count it as failed")
    # Stop only a hung test here, because every test has its own cycle watchdog and the longest take
    # about 14 minutes of CPU on a fast machine
    parser.add_argument("--timeout", type=int, default=3600)
    options = parser.parse_args()

    tests = read_tests(options.tests, options.exact, options.regress)
    if not tests:
        if not options.regress and read_tests(options.tests, options.exact, regress=True):
            sys.exit("no tests selected; the names are regression tests, so add --regress")
        sys.exit("no tests selected")

    # Start a whole run with no coverage files of older runs
    if options.coverage and not options.tests:
        shutil.rmtree(COVERAGE_DATA, ignore_errors=True)

    scheduler = Scheduler(tests, max(1, options.jobs), options.timeout, read_known_issues(), read_seconds(),
                          options.coverage, options.quick, options.stop_at_first_error)
    scheduler.run()

    # Count a test that never reported, for example after a runner fault, as failed
    unreported = len(tests) - scheduler.passed - scheduler.failed - scheduler.known_failed
    if unreported:
        print(f"FAIL {unreported} tests did not report a result", flush=True)
        scheduler.failed += unreported

    print(f"CPU seconds: builds {scheduler.cpu['build']:.0f}, tests {scheduler.cpu['test']:.0f} "
          f"(each in {os.path.join(BUILD, 'test_seconds.txt')})")
    if scheduler.known_failed:
        print(f"{scheduler.known_failed} listed known issues failed as expected (dv/known_issues.txt)")
    print(f"{scheduler.passed} passed, {scheduler.failed} failed")
    return 1 if scheduler.failed else 0


if __name__ == "__main__":
    sys.exit(main())

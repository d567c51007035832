#!/usr/bin/env python3
import argparse
import glob
import itertools
import os
import queue
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
LISTS = "dv/tests/*.list"
SWEEP_LISTS = "dv/tests/sweep/*.list"
KNOWN = "dv/tests/known_failures.txt"
RESULTS = "results.tsv"
SIMS = ("event", "verilator")
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "-MAKEFLAGS", "-f " + os.path.join(ROOT, "dv/verilator.mk"), "--x-assign", "unique",
             "--x-initial", "unique", "--build-jobs", "1", "--coverage-line", "--coverage-user"]

# Builds of these testbenches take longest, so they start first
LONG_BUILDS = ("tb_stack", "tb_seq")

# Each run has its own process group, so a time-out or an interrupt ends its children too
RUNNING = set()


# TEST LISTS

def read_list(path, select):
    tests = []
    for number, line in enumerate(open(path), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        sims = [word[1:] for word in words if word.startswith("@")]
        words = [word for word in words if not word.startswith("@")]
        extra = words[4:]
        params = [word for word in extra if not word.startswith("+")]
        if len(words) < 4 or any("=" not in word for word in params) or len(sims) > 1 or \
                any(sim not in SIMS for sim in sims):
            raise SystemExit("%s:%d: expected 'name top seed filelist [PARAM=VALUE ...] [+plusarg ...] "
                             "[@event | @verilator]'" % (os.path.relpath(path, ROOT), number))
        if select and not any(word in words[0] for word in select):
            continue
        tests.append(dict(name=words[0], top=words[1], seed=words[2], filelist=words[3], params=params,
                          plusargs=[word for word in extra if word.startswith("+")], sims=sims or SIMS))
    return tests


def read_tests(patterns, select):
    paths = sorted({path for pattern in patterns for path in glob.glob(os.path.join(ROOT, pattern))})
    tests = [test for path in paths for test in read_list(path, select)]
    names = [test["name"] for test in tests]
    twice = sorted({name for name in names if names.count(name) > 1})
    if twice:
        raise SystemExit("test names listed twice: %s" % " ".join(twice))
    return tests


# A known failure holds for one simulator, so a test that passes in the other
# must keep passing there
def read_known():
    tests = {test["name"]: test for test in read_tests([LISTS, SWEEP_LISTS], [])}
    known = {}
    for number, line in enumerate(open(os.path.join(ROOT, KNOWN)), 1):
        words = line.split(None, 2)
        if not words or words[0].startswith("#"):
            continue
        where = "%s:%d" % (KNOWN, number)
        if len(words) < 3 or words[1] not in SIMS:
            raise SystemExit("%s: expected 'name %s reason'" % (where, " | ".join(SIMS)))
        name, sim, reason = words[0], words[1], words[2].strip()
        if name not in tests:
            raise SystemExit("%s: no test %s in %s or %s" % (where, name, LISTS, SWEEP_LISTS))
        if sim not in tests[name]["sims"]:
            raise SystemExit("%s: %s does not run in the %s simulator" % (where, name, sim))
        if (name, sim) in known:
            raise SystemExit("%s: %s %s listed twice" % (where, name, sim))
        known[(name, sim)] = reason
    return known


# RUNS

def run(cmd, log, timeout, cwd=ROOT):
    """Return the exit code, None on a time-out, and (wall, CPU) seconds of the run and its children"""
    start = time.time()
    with open(log, "w") as out:
        out.write(" ".join(cmd) + "\n")
        out.flush()
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        RUNNING.add(proc.pid)
        expired = threading.Event()
        timer = threading.Timer(timeout, lambda: expired.set() or os.killpg(proc.pid, signal.SIGKILL))
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
        RUNNING.discard(proc.pid)
        proc.returncode = code = None if expired.is_set() else os.waitstatus_to_exitcode(status)
        if code is None:
            out.write("\nTIMEOUT after %d s\n" % timeout)
    return code, (time.time() - start, usage.ru_utime + usage.ru_stime)


def verdict(code, log):
    if code is None:
        return "TIMEOUT"
    text = open(log, errors="replace").read()
    return "PASS" if code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text else "FAIL"


# The simulator compiles and runs in one call, so a failed run is compiled
# again alone to tell a build error from a failing test
def event_sim(test, build, timeout, root=ROOT):
    log = os.path.join(build, test["name"] + ".event.log")
    sources = ["-f", "rtl/kvr_top.f", "-f", test["filelist"], "--top", test["top"]] + \
        ["-G" + param for param in test["params"]]
    cmd = shlex.split(os.environ["SIM_CMD"]) + sources + ["--seed", test["seed"], "+seed=" + test["seed"]] + \
        test["plusargs"]
    code, secs = run(cmd, log, timeout, root)
    status = verdict(code, log)
    if status == "FAIL":
        compile_log = os.path.join(build, test["name"] + ".event.compile.log")
        code, cost = run(shlex.split(os.environ["SIM_LINT_CMD"]) + sources, compile_log, timeout, root)
        secs = (secs[0] + cost[0], secs[1] + cost[1])
        if code != 0:
            status, log = "BUILD", compile_log
    return [(test, "event", status, secs, log)]


def build_key(test):
    # Plusargs are read at run time, so tests that differ only in them share a build
    return "_".join([test["top"], os.path.basename(test["filelist"])[:-2]] +
                    [param.replace("=", "") for param in test["params"]])


def verilator_build(test, build, timeout, root=ROOT):
    mdir = os.path.join(build, "vl_" + build_key(test))
    cmd = VERILATOR + ["-Mdir", mdir, "--top-module", test["top"], "-f", "rtl/kvr_top.f",
                       "-f", test["filelist"]] + ["-G" + param for param in test["params"]]
    code, cost = run(cmd, mdir + ".log", timeout, root)
    return mdir, "PASS" if code == 0 else "FAIL", cost


# One coverage file per passing run
def verilator_sim(test, mdir, build, timeout, root=ROOT):
    dat = os.path.join(build, test["name"] + ".dat")
    log = os.path.join(build, test["name"] + ".vl.log")
    if os.path.exists(dat):
        os.remove(dat)
    code, cost = run([os.path.join(mdir, "V" + test["top"]), "+verilator+seed+" + test["seed"],
                      "+verilator+rand+reset+2", "+seed=" + test["seed"],
                      "+verilator+coverage+file+" + dat] + test["plusargs"], log, timeout, root)
    status = verdict(code, log)
    if status != "PASS" and os.path.exists(dat):
        os.remove(dat)
    return [(test, "verilator", status, cost, log)]


def verilator_sims(tests, build, timeout, root=ROOT):
    mdir, status, cost = verilator_build(tests[0], build, timeout, root)
    if status != "PASS":
        return [(test, "verilator", "BUILD", cost, mdir + ".log") for test in tests]
    return [row for test in tests for row in verilator_sim(test, mdir, build, timeout, root)]


class Pool:
    """Worker threads that take the lowest rank first, and may be given work as results come in"""

    def __init__(self, jobs):
        self.todo = queue.PriorityQueue()
        self.done = queue.Queue()
        self.order = itertools.count()
        self.pending = 0
        for _ in range(jobs):
            threading.Thread(target=self.work, daemon=True).start()

    def submit(self, rank, function, *args):
        self.pending += 1
        self.todo.put((rank, next(self.order), function, args))

    def work(self):
        while True:
            _, _, function, args = self.todo.get()
            try:
                self.done.put((function, args, function(*args)))
            except Exception as error:  # noqa: BLE001, raised again in the main thread
                self.done.put((function, args, error))

    def results(self):
        while self.pending:
            self.pending -= 1
            function, args, result = self.done.get()
            if isinstance(result, Exception):
                raise result
            yield function, args, result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="append", help="list file pattern, %s unless given" % LISTS)
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--sim", choices=["both", "event", "verilator"], default="both")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("select", nargs="*")
    args = parser.parse_args()
    start = time.time()
    build = os.path.join(ROOT, args.build)
    os.makedirs(build, exist_ok=True)
    results = os.path.join(build, RESULTS)
    if os.path.exists(results):
        os.remove(results)

    tests = read_tests(args.list or [LISTS], args.select)
    if not tests:
        print("no test selected")
        return 1
    for variable in ("SIM_CMD", "SIM_LINT_CMD"):
        if not os.environ.get(variable) or not shutil.which(shlex.split(os.environ[variable])[0]):
            print("no simulator: %s is set by tools/flow.mk" % variable)
            return 1
    if not shutil.which("verilator"):
        print("verilator not found")
        return 1
    known = read_known()

    # Builds first, longest first, and each build's runs as soon as it is done
    builds = {}
    for test in tests:
        if "verilator" in test["sims"] and args.sim != "event":
            builds.setdefault(build_key(test), []).append(test)
    pool = Pool(args.jobs)
    for group in builds.values():
        pool.submit((1, group[0]["top"] not in LONG_BUILDS), verilator_build, group[0], build, args.timeout)
    for test in tests:
        if "event" in test["sims"] and args.sim != "verilator":
            pool.submit((2,), event_sim, test, build, args.timeout)

    rows = []
    cleared = []
    for function, work, result in pool.results():
        if function == verilator_build:
            mdir, status, cost = result
            group = builds[build_key(work[0])]
            result = [(dict(name=build_key(work[0])), "build", status, cost, mdir + ".log")]
            for test in group:
                if status == "PASS":
                    pool.submit((0,), verilator_sim, test, mdir, build, args.timeout)
                else:
                    result.append((test, "verilator", "BUILD", (0.0, 0.0), mdir + ".log"))
        for test, sim, status, (secs, cpu), log in result:
            if (test["name"], sim) in known:
                if status in ("FAIL", "TIMEOUT"):
                    status = "KNOWN"
                elif status == "PASS":
                    cleared.append("%s %s" % (test["name"], sim))
            rows.append((test["name"], sim, status, "%.1f" % secs, "%.1f" % cpu, os.path.relpath(log, ROOT)))
            print("%-7s %-9s %-40s %6.1f s %6.1f cpu  %s" % (status, sim, test["name"], secs, cpu,
                                                           "" if status == "PASS" else rows[-1][5]), flush=True)

    with open(results, "w") as out:
        out.write("test\tsimulator\tstatus\tseconds\tcpu\tlog\n")
        out.writelines("\t".join(row) + "\n" for row in sorted(rows))

    # CPU seconds of every build and run, with their children
    cpu = {sim: sum(float(row[4]) for row in rows if row[1] == sim) for sim in ("build",) + SIMS}
    print("cpu: builds %.0f s, verilator %.0f s, event %.0f s, total %.1f min over %.1f min of wall time" % (
        cpu["build"], cpu["verilator"], cpu["event"], sum(cpu.values()) / 60, (time.time() - start) / 60))
    runs = [row for row in rows if row[1] != "build"]
    count = {status: sum(1 for row in runs if row[2] == status) for status in ("PASS", "KNOWN")}
    if count["KNOWN"]:
        print("known failures, listed in %s: %d" % (KNOWN, count["KNOWN"]))
    if cleared:
        print("listed in %s but passed, so the line can go: %s" % (KNOWN, ", ".join(sorted(cleared))))
    failed = len(runs) - count["PASS"] - count["KNOWN"]
    print("tests: %d passed, %d failed" % (count["PASS"], failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except KeyboardInterrupt:
        for pid in list(RUNNING):
            os.killpg(pid, signal.SIGKILL)
        raise

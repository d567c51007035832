#!/usr/bin/env python3
"""Run the test list in the event simulator and in Verilator, in parallel."""
import argparse
import glob
import concurrent.futures
import os
import shlex
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PASS_MARK = "TEST PASSED"


def read_list(path, select):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            name, top, seed, filelist = words[:4]
            if select and not any(s in name for s in select):
                continue
            tests.append(dict(name=name, top=top, seed=seed, filelist=filelist,
                              params=words[4:]))
    return tests


def run(cmd, log, timeout):
    start = time.time()
    with open(log, "w") as out:
        out.write(" ".join(cmd) + "\n")
        out.flush()
        try:
            proc = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            out.write("\nTIMEOUT after %d s\n" % timeout)
            code = -1
    return code, time.time() - start


def read_known(path):
    known = {}
    if os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def passed(code, log):
    text = open(log, errors="replace").read()
    return code == 0 and PASS_MARK in text and "TEST FAILED" not in text


def event_sim(test, build, timeout):
    log = os.path.join(build, test["name"] + ".event.log")
    cmd = shlex.split(os.environ.get("SIM_CMD", "")) + [
        "-f", "rtl/kvr_top.f", "-f", test["filelist"], "--top", test["top"],
        "--seed", test["seed"], "+seed=" + test["seed"]]
    cmd += ["-G" + p for p in test["params"]]
    if not os.environ.get("SIM_CMD"):
        return False, log, 0.0
    code, secs = run(cmd, log, timeout)
    return passed(code, log), log, secs


BUILD_LOCKS = {}
BUILD_RESULTS = {}
LOCKS_GUARD = threading.Lock()


def verilator_sim(test, build, timeout):
    key = "_".join([test["top"], os.path.basename(test["filelist"]).replace(".f", "")] +
                   [p.replace("=", "") for p in test["params"]])
    mdir = os.path.join(build, "vl_" + key)
    log = os.path.join(build, key + ".vl.log")
    with LOCKS_GUARD:
        lock = BUILD_LOCKS.setdefault(key, threading.Lock())
    with lock:
        if key not in BUILD_RESULTS:
            BUILD_RESULTS[key] = verilator_build(test, mdir, log, timeout)
    code, secs = BUILD_RESULTS[key]
    if code != 0:
        return False, log, secs
    exe = os.path.join(mdir, "V" + test["top"])
    runlog = os.path.join(build, test["name"] + ".vlrun.log")
    code, secs2 = run([exe, "+verilator+seed+" + test["seed"], "+verilator+rand+reset+2",
                       "+seed=" + test["seed"]], runlog, timeout)
    return passed(code, runlog), runlog, secs2


def verilator_build(test, mdir, log, timeout):
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
           "-Wno-style", "-CFLAGS", "-O1", "--x-assign", "unique", "--x-initial", "unique",
           "--build-jobs", "4", "-Mdir", mdir, "--top-module", test["top"],
           "-f", "rtl/kvr_top.f", "-f", test["filelist"]]
    cmd += ["-G" + p for p in test["params"]]
    return run(cmd, log, timeout)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="append")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--sim", choices=["both", "event", "verilator"], default="both")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("select", nargs="*")
    args = parser.parse_args()
    build = os.path.join(ROOT, args.build)
    os.makedirs(build, exist_ok=True)
    lists = args.list or sorted(glob.glob(os.path.join(ROOT, "dv/tests/*.list")))
    tests = []
    for path in lists:
        tests += read_list(os.path.join(ROOT, path), args.select)
    known = read_known(os.path.join(ROOT, "dv/tests/known_failures.txt"))
    if not tests:
        print("no test selected")
        return 1
    jobs = []
    for test in tests:
        if args.sim in ("both", "event"):
            jobs.append(("event", test))
        if args.sim in ("both", "verilator"):
            jobs.append(("verilator", test))
    good = bad = expected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(event_sim if kind == "event" else verilator_sim, test, build,
                               args.timeout): (kind, test) for kind, test in jobs}
        for future in concurrent.futures.as_completed(futures):
            kind, test = futures[future]
            ok, log, secs = future.result()
            status = "PASS" if ok else "FAIL"
            if not ok and test["name"] in known:
                status = "KNOWN"
                expected += 1
            else:
                good += ok
                bad += not ok
            print("%-6s %-10s %-40s %6.1f s  %s" % (status, kind,
                                                   test["name"], secs,
                                                   "" if ok else os.path.relpath(log, ROOT)),
                  flush=True)
    if expected:
        print("known failures, listed in dv/tests/known_failures.txt: %d" % expected)
    print("tests: %d passed, %d failed" % (good, bad))
    return 0 if bad == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

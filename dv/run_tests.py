#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import os
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
LISTS = "dv/tests/*.list"
KNOWN = "dv/tests/known_failures.txt"
RESULTS = "results.tsv"
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "-CFLAGS", "-O1", "--x-assign", "unique", "--x-initial", "unique", "--build-jobs", "1",
             "--coverage-line", "--coverage-user"]


# TEST LISTS

def read_list(path, select):
    tests = []
    for number, line in enumerate(open(path), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        extra = words[4:]
        params = [word for word in extra if not word.startswith("+")]
        if len(words) < 4 or any("=" not in word for word in params):
            raise SystemExit("%s:%d: expected 'name top seed filelist [PARAM=VALUE ...] [+plusarg ...]'"
                             % (os.path.relpath(path, ROOT), number))
        if select and not any(word in words[0] for word in select):
            continue
        tests.append(dict(name=words[0], top=words[1], seed=words[2], filelist=words[3], params=params,
                          plusargs=[word for word in extra if word.startswith("+")]))
    return tests


def read_tests(patterns, select):
    paths = sorted({path for pattern in patterns for path in glob.glob(os.path.join(ROOT, pattern))})
    tests = [test for path in paths for test in read_list(path, select)]
    names = [test["name"] for test in tests]
    twice = sorted({name for name in names if names.count(name) > 1})
    if twice:
        raise SystemExit("test names listed twice: %s" % " ".join(twice))
    return tests


def read_known():
    known = {}
    for line in open(os.path.join(ROOT, KNOWN)):
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


# RUNS

def run(cmd, log, timeout, cwd=ROOT):
    start = time.time()
    with open(log, "w") as out:
        out.write(" ".join(cmd) + "\n")
        out.flush()
        try:
            code = subprocess.run(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write("\nTIMEOUT after %d s\n" % timeout)
            code = None
    return code, time.time() - start


def verdict(code, log):
    if code is None:
        return "TIMEOUT"
    text = open(log, errors="replace").read()
    return "PASS" if code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text else "FAIL"


def event_sim(test, build, timeout, root=ROOT):
    log = os.path.join(build, test["name"] + ".event.log")
    cmd = shlex.split(os.environ["SIM_CMD"]) + [
        "-f", "rtl/kvr_top.f", "-f", test["filelist"], "--top", test["top"],
        "--seed", test["seed"], "+seed=" + test["seed"]]
    cmd += ["-G" + param for param in test["params"]] + test["plusargs"]
    code, secs = run(cmd, log, timeout, root)
    return [(test, "event", verdict(code, log), secs, log)]


def build_key(test):
    # Plusargs are read at run time, so tests that differ only in them share a build
    return "_".join([test["top"], os.path.basename(test["filelist"])[:-2]] +
                    [param.replace("=", "") for param in test["params"]])


def verilator_sims(tests, build, timeout, root=ROOT):
    mdir = os.path.join(build, "vl_" + build_key(tests[0]))
    cmd = VERILATOR + ["-Mdir", mdir, "--top-module", tests[0]["top"], "-f", "rtl/kvr_top.f",
                       "-f", tests[0]["filelist"]] + ["-G" + param for param in tests[0]["params"]]
    code, secs = run(cmd, mdir + ".log", timeout, root)
    if code != 0:
        return [(test, "verilator", "BUILD", secs, mdir + ".log") for test in tests]

    # One coverage file per passing run
    results = []
    for test in tests:
        dat = os.path.join(build, test["name"] + ".dat")
        log = os.path.join(build, test["name"] + ".vl.log")
        if os.path.exists(dat):
            os.remove(dat)
        code, secs = run([os.path.join(mdir, "V" + test["top"]), "+verilator+seed+" + test["seed"],
                          "+verilator+rand+reset+2", "+seed=" + test["seed"],
                          "+verilator+coverage+file+" + dat] + test["plusargs"], log, timeout, root)
        status = verdict(code, log)
        if status != "PASS" and os.path.exists(dat):
            os.remove(dat)
        results.append((test, "verilator", status, secs, log))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="append", help="list file pattern, %s unless given" % LISTS)
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--sim", choices=["both", "event", "verilator"], default="both")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("select", nargs="*")
    args = parser.parse_args()
    build = os.path.join(ROOT, args.build)
    os.makedirs(build, exist_ok=True)
    results = os.path.join(build, RESULTS)
    if os.path.exists(results):
        os.remove(results)

    tests = read_tests(args.list or [LISTS], args.select)
    if not tests:
        print("no test selected")
        return 1
    if not os.environ.get("SIM_CMD") or not shutil.which(shlex.split(os.environ["SIM_CMD"])[0]):
        print("no simulator: SIM_CMD is set by tools/flow.mk")
        return 1
    if not shutil.which("verilator"):
        print("verilator not found")
        return 1
    known = read_known()

    # Verilator builds first, because they take longest
    builds = {}
    for test in tests:
        builds.setdefault(build_key(test), []).append(test)
    rows = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        if args.sim != "event":
            futures += [pool.submit(verilator_sims, group, build, args.timeout) for group in builds.values()]
        if args.sim != "verilator":
            futures += [pool.submit(event_sim, test, build, args.timeout) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            for test, sim, status, secs, log in future.result():
                if status in ("FAIL", "TIMEOUT") and test["name"] in known:
                    status = "KNOWN"
                rows.append((test["name"], sim, status, "%.1f" % secs, os.path.relpath(log, ROOT)))
                print("%-7s %-9s %-40s %6.1f s  %s" % (status, sim, test["name"], secs,
                                                      "" if status == "PASS" else rows[-1][4]), flush=True)

    with open(results, "w") as out:
        out.write("test\tsimulator\tstatus\tseconds\tlog\n")
        out.writelines("\t".join(row) + "\n" for row in sorted(rows))
    count = {status: sum(1 for row in rows if row[2] == status) for status in ("PASS", "KNOWN")}
    if count["KNOWN"]:
        print("known failures, listed in %s: %d" % (KNOWN, count["KNOWN"]))
    print("tests: %d passed, %d failed" % (count["PASS"], len(rows) - count["PASS"] - count["KNOWN"]))
    return 0 if len(rows) == count["PASS"] + count["KNOWN"] else 1


if __name__ == "__main__":
    sys.exit(main())

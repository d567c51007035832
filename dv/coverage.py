#!/usr/bin/env python3
import argparse
import collections
import csv
import glob
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
GOAL = 90.0  # percent of lines and of branches
EXCLUSIONS = "dv/coverage_exclusions.txt"
CHECKERS = "dv/checkers/*.sv"
DAT_HEADER = "# SystemC::Coverage-3"


class CoverageError(Exception):
    pass


# TEST RESULTS

def test_data(tests, results):
    if not os.path.exists(results):
        raise CoverageError("%s is missing, so make test has not run" % os.path.relpath(results, ROOT))
    status = {}
    for row in list(csv.DictReader(open(results), delimiter="\t")):
        if row["simulator"] == "verilator":
            status[row["test"]] = row["status"]

    # Only a passing run counts, because a failing one may reach logic wrongly
    data, errors, known = [], [], []
    for test in (test for test in tests if "verilator" in test["sims"]):
        name = test["name"]
        dat = os.path.join(os.path.dirname(results), name + ".dat")
        if name not in status:
            errors.append("%s: not in %s" % (name, os.path.relpath(results, ROOT)))
        elif status[name] == "KNOWN":
            known.append(name)
        elif status[name] != "PASS":
            errors.append("%s: %s in the test run, not counted" % (name, status[name]))
        elif not os.path.exists(dat):
            errors.append("%s: passed but wrote no coverage data" % name)
        else:
            data.append(dat)
    print("coverage data from %d passing tests, %d known failures not counted%s" % (
        len(data), len(known), "".join(" " + name for name in known)))
    return data, errors


# COVERAGE DATA

def merge(data, build):
    merged = os.path.join(build, "coverage.dat")
    info = os.path.join(build, "coverage.info")
    annotated = os.path.join(build, "annotated")
    for args in (["--write", merged], ["--write-info", info]):
        code = subprocess.run(["verilator_coverage"] + args + data, cwd=ROOT).returncode
        if code != 0:
            raise CoverageError("verilator_coverage %s failed with code %d" % (args[0], code))
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged],
                   cwd=ROOT, stdout=subprocess.DEVNULL, check=True)
    return merged


def expand(span):
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        header = handle.readline().rstrip("\n")
        if header != DAT_HEADER:
            raise CoverageError("%s: unexpected header %r" % (path, header))
        for number, text in enumerate(handle, 2):
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                raise CoverageError("%s:%d: unparsed line %r" % (path, number, text[:80]))
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            for name in ("f", "l", "t"):
                if name not in fields:
                    raise CoverageError("%s:%d: point without %r" % (path, number, name))
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def rtl_coverage(points):
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    branches = collections.defaultdict(lambda: collections.defaultdict(int))
    for point in points:
        path = point["f"]
        if not re.match(r"^rtl/[^/]+\.v$", path):
            continue
        if point["t"] == "line":
            for line in expand(point.get("S") or point["l"]):
                lines[path][line] += point["count"]
        elif point["t"] == "branch":
            # Instances and builds of one module share a branch by place and arm
            branches[path][(int(point["l"]), point.get("n", ""), point.get("o", ""))] += point["count"]
        elif point["t"] != "user":
            raise CoverageError("%s:%s: unknown coverage type %r" % (path, point["l"], point["t"]))
    return lines, branches


# EXCLUSIONS

def read_exclusions(path):
    exclusions = []
    if not os.path.exists(path):
        raise CoverageError("%s is missing" % os.path.relpath(path, ROOT))
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 2)
        where = "%s:%d" % (os.path.relpath(path, ROOT), number)
        if len(words) < 3 or not re.match(r"^\d+(-\d+)?$", words[1]):
            raise CoverageError("%s: expected 'file line[-line] reason'" % where)
        if not os.path.exists(os.path.join(ROOT, words[0])):
            raise CoverageError("%s: no file %s" % (where, words[0]))
        exclusions.append(dict(file=words[0], lines=expand(words[1]), span=words[1],
                               reason=words[2], where=where))
    return exclusions


def apply_exclusions(lines, branches, exclusions):
    errors = []
    for rule in exclusions:
        hit = [line for line in rule["lines"] if line in lines.get(rule["file"], {})]
        arms = [key for key in branches.get(rule["file"], {}) if key[0] in rule["lines"]]
        if not hit and not arms:
            errors.append("%s: %s %s matches no coverage point" % (rule["where"], rule["file"],
                                                                   rule["span"]))

        # An exclusion that was reached has a wrong reason or a moved line
        reached = [line for line in hit if lines[rule["file"]][line]]
        reached += [key[0] for key in arms if branches[rule["file"]][key]]
        if reached:
            errors.append("%s: %s line %s excluded but reached" % (rule["where"], rule["file"],
                                                                   min(reached)))
        for line in hit:
            del lines[rule["file"]][line]
        for key in arms:
            del branches[rule["file"]][key]
    return errors


# COVER POINTS

def source_covers():
    covers = []
    for path in sorted(glob.glob(os.path.join(ROOT, CHECKERS))):
        relative = os.path.relpath(path, ROOT)
        text = open(path).read().split("\n")
        for index, line in enumerate(text):
            if not re.search(r"\bcover\s+property\b", line.split("//", 1)[0]):
                continue
            label = re.match(r"^\s*(\w+)\s*:\s*(cover\b|$)", line)
            if not label and index and re.match(r"^\s*\w+\s*:\s*$", text[index - 1]):
                label = re.match(r"^\s*(\w+)", text[index - 1])
            if label:
                name = label.group(1)
            else:
                name = re.sub(r"^.*?cover\s+property\s*\(\s*(@\(.*?\)\s*)?(disable\s+iff\s*\(.*?\)\)?\s*)?",
                              "", line).strip().rstrip(";").strip()[:-1].strip()
            covers.append(dict(file=relative, line=index + 1, name=name))
    return covers


def cover_hits(covers, points):
    users = collections.defaultdict(lambda: collections.defaultdict(int))
    for point in points:
        if point["t"] == "user":
            users[(point["f"], int(point["l"]))][point.get("o", "")] += point["count"]

    # One point per generate instance, so that a phase never reached shows up
    results = []
    for cover in covers:
        found = users.get((cover["file"], cover["line"]), {})
        if not found:
            results.append(dict(cover, built=False, hits=0))
        for instance, hits in sorted(found.items()):
            name = cover["name"]
            if instance not in (cover["name"], "cover", ""):
                name += " " + instance.replace("__BRA__", "[").replace("__KET__", "]")
            results.append(dict(cover, name=name, built=True, hits=hits))
    return results


# REPORT

def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return spans


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def column(hit, total):
    return "%7d %7d %6.1f%%" % (total, hit, percent(hit, total)) if total else "%7d %7s %7s" % (0, "-", "-")


def report(lines, branches, files, build):
    print("\n%-24s %7s %7s %7s  %7s %7s %7s" % ("file", "lines", "hit", "%", "branches", "hit", "%"))
    totals = [0, 0, 0, 0]
    gaps = []
    for path in files:
        line_total = len(lines.get(path, {}))
        line_hit = sum(1 for count in lines.get(path, {}).values() if count)
        arm_total = len(branches.get(path, {}))
        arm_hit = sum(1 for count in branches.get(path, {}).values() if count)
        totals = [a + b for a, b in zip(totals, (line_total, line_hit, arm_total, arm_hit))]
        print("%-24s %s  %s" % (os.path.basename(path), column(line_hit, line_total),
                                column(arm_hit, arm_total)))
        missed = [line for line, count in lines.get(path, {}).items() if not count]
        missed += [key[0] for key, count in branches.get(path, {}).items() if not count]
        for first, last in ranges(set(missed)):
            gaps.append((path, first, last))
    print("%-24s %s  %s" % ("total", column(totals[1], totals[0]), column(totals[3], totals[2])))

    # Uncovered lines and branch arms, whole list to a file
    listing = os.path.join(build, "uncovered.txt")
    with open(listing, "w") as out:
        for path, first, last in gaps:
            out.write("%s:%d%s\n" % (path, first, "" if first == last else "-%d" % last))
    print("uncovered lines and branches: %s, annotated sources: %s" % (
        os.path.relpath(listing, ROOT), os.path.relpath(os.path.join(build, "annotated"), ROOT)))
    return percent(totals[1], totals[0]), percent(totals[3], totals[2])


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point coverage of make test's runs")
    parser.add_argument("--list", action="append")
    parser.add_argument("--tests", default="build/test", help="the test runner's build folder")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("select", nargs="*")
    args = parser.parse_args()
    build = os.path.join(ROOT, args.build)
    os.makedirs(build, exist_ok=True)

    checks = dict.fromkeys(("runs", "line", "branch", "cover points"), False)
    errors = []
    try:
        if not shutil.which("verilator_coverage"):
            raise CoverageError("verilator_coverage not found")
        tests = run_tests.read_tests(args.list or [run_tests.LISTS], args.select)
        if not tests:
            raise CoverageError("no test selected")
        exclusions = read_exclusions(os.path.join(ROOT, EXCLUSIONS))
        data, errors = test_data(tests, os.path.join(ROOT, args.tests, run_tests.RESULTS))
        if not data:
            raise CoverageError("no coverage data")

        # Merged data, RTL only
        points = read_points(merge(data, build))
        lines, branches = rtl_coverage(points)
        files = sorted(os.path.relpath(path, ROOT) for path in glob.glob(os.path.join(ROOT, "rtl/*.v")))
        for path in files:
            if path not in lines and path not in branches:
                if re.search(r"\balways\b|\binitial\b", open(os.path.join(ROOT, path)).read()):
                    errors.append("%s: no coverage point, module built by no test" % path)
        errors += apply_exclusions(lines, branches, exclusions)
        checks["runs"] = not errors

        line_pct, branch_pct = report(lines, branches, files, build)
        print("exclusions: %d from %s" % (len(exclusions), EXCLUSIONS))
        for rule in exclusions:
            print("  %s:%s %s" % (rule["file"], rule["span"], rule["reason"]))
        checks["line"] = line_pct >= GOAL
        checks["branch"] = branch_pct >= GOAL
        print("line coverage %.1f%%, branch coverage %.1f%%, goal %.0f%% each" % (
            line_pct, branch_pct, GOAL))

        # Cover points of the checkers
        covers = cover_hits(source_covers(), points)
        if not covers:
            raise CoverageError("no cover property found in %s" % CHECKERS)
        print("\n%8s  %-34s %s" % ("hits", "cover point", "property"))
        for cover in covers:
            hits = "%d" % cover["hits"] if cover["built"] else "unbuilt"
            print("%8s  %-34s %s" % (hits, "%s:%d" % (os.path.basename(cover["file"]), cover["line"]),
                                     cover["name"]))
        print("cover points hit: %d of %d" % (sum(1 for c in covers if c["hits"]), len(covers)))
        checks["cover points"] = all(cover["hits"] for cover in covers)
    except (CoverageError, OSError, KeyError, subprocess.CalledProcessError) as error:
        errors.append(str(error))
        checks["runs"] = False

    for error in errors:
        print("error: %s" % error)
    failed = [name for name, ok in checks.items() if not ok]
    if failed:
        print("failed: %s" % ", ".join(failed))
    print("coverage: %d passed, %d failed" % (len(checks) - len(failed), len(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import glob
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TABLE = os.path.join(ROOT, "dv/mutants/table.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# A file belongs to the unit its name starts with (kvr_enum_join.v is enum).
# The top level and the wrappers shared by several units form the unit top.
UNIT_TESTS = {
    "dpwm": "tb_dpwm_p4_d4",
    "vloop": "tb_vloop_tlm_1",
    "link": "tb_link_d4",
    "enum": "enum_common4",
    "lock": "tb_lock_seed1",
    "share": "tb_share_seed1",
    "seq": "seq_random",
    "regs": "tb_regs_s1",
    "prot": "tb_prot_p4_s1",
    "top": "tb_die_flow",
}
SHARED_FILES = {
    "kvr_top": "top",
    "kvr_sync": "top",
    "kvr_rst_sync": "top",
    "kvr_div": "top",
    "kvr_regfile": "top",
    "kvr_event_count": "regs",
}

# A file whose job the unit's test does not reach names its own test
FILE_TESTS = {
    "rtl/kvr_enum_join.v": "enum_join_follower",
    "rtl/kvr_enum_run.v": "enum_drop3",
    "rtl/kvr_enum_hear.v": "enum_pull_cut",
    "rtl/kvr_enum_fault.v": "stack_fault_oc",
    "rtl/kvr_lock_comp.v": "tb_lock_comp_m16",
    "rtl/kvr_lock_follow.v": "tb_lock_follow_200ppm",
    "rtl/kvr_lock_fallback.v": "tb_lock_merge_2dies",
    "rtl/kvr_lock_data.v": "tb_lock_heartbeat_low_400ppm",
    "rtl/kvr_lock_mark.v": "tb_lock_mark",
    "rtl/kvr_seq_search.v": "seq_order_vectors",
    "rtl/kvr_seq_cost.v": "seq_order_vectors",
    "rtl/kvr_seq_result.v": "seq_order_commit",
    "rtl/kvr_seq_shed.v": "seq_order_active",
    "rtl/kvr_seq_table.v": "seq_join",
    "rtl/kvr_seq_median.v": "seq_join",
    "rtl/kvr_seq_walk.v": "seq_skip",
    "rtl/kvr_share_shed.v": "tb_share_shed_random",
}

# Units of the requirements, each of which keeps at least --min-rows rows
GROUPS = {"regs": "regs and prot", "prot": "regs and prot"}


def unit_of(path):
    name = os.path.splitext(os.path.basename(path))[0]
    if name in SHARED_FILES:
        return SHARED_FILES[name]
    word = name.split("_")[1] if name.startswith("kvr_") and "_" in name else ""
    return word if word in UNIT_TESTS else None


def unit_files(unit):
    paths = sorted(glob.glob(os.path.join(ROOT, "rtl", "kvr_*.v")))
    return [os.path.relpath(path, ROOT) for path in paths if unit_of(path) == unit]


def test_of(unit, path):
    return FILE_TESTS.get(path, UNIT_TESTS[unit])


# fixed operator list, tried in order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"~", ""),
    (r">>>", ">>"),
    (r"\bif \(", "if (!"),
]

# reset branches and constant loads say little about the tests, so they are not drawn
CONSTANT_LOAD = re.compile(r"<=\s*(\{+[^;]*\{1'b[01]\}\}+|[0-9]*'[bdh][0-9a-fA-F_]+|[A-Z_0-9]+)\s*;")
CONTROL = re.compile(r"\bif\b|\bcase\b|==|!=|&&|\|\||_valid|_req|_done|state|1'b[01];")
# Loop headers are not drawn either, because a bound moved by one reads past a
# vector, which the event simulator leaves as X and a build can refuse
SKIP = re.compile(r"^\s*(//|`|input|output|wire\s|reg\s|localparam|parameter|module|endmodule|"
                  r"end\b|begin\b|else\s*begin|\.|\)|\(|assign\s+\w+\s*=\s*\w+;|for\s*\()")


def candidates(units):
    lines = []
    for unit in units:
        for path in unit_files(unit):
            full = os.path.join(ROOT, path)
            for number, text in enumerate(open(full), 1):
                body = text.split("//", 1)[0].rstrip()
                if not body.strip() or SKIP.match(body) or "<=" not in body and "=" not in body \
                        and "if" not in body:
                    continue
                if "rst_n" in body or CONSTANT_LOAD.search(body):
                    continue
                if any(re.search(pattern, body) for pattern, _ in OPERATORS):
                    kind = "control" if CONTROL.search(body) else "data"
                    lines.append((unit, kind, path, number, body))
    return lines


def mutate(body):
    for pattern, replacement in OPERATORS:
        # a nonblocking assignment is no comparison, so skip its first '<='
        search_from = body.find("<=") + 2 if "<=" in body and pattern == r" < " else 0
        match = re.search(pattern, body[search_from:])
        if match:
            start = search_from + match.start()
            return body[:start] + replacement + body[start + match.end() - match.start():]
    return None


def shuf(items, count, seed):
    # shuf reads its random bytes from a SHA-256 stream of the seed, because a
    # repeated seed string gave orders that kept neighbouring lines together
    text = "\n".join("%d" % i for i in range(len(items)))
    source = "/tmp/kvr_mutant_seed_%s" % seed
    with open(source, "wb") as handle:
        for block in range(1 << 14):
            handle.write(hashlib.sha256(("%s:%d" % (seed, block)).encode()).digest())
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                         input=text, capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def pick(pool, count, seed, taken):
    """Up to count lines of the pool by shuf, skipping lines no operator changes."""
    picked = []
    for item in shuf(pool, len(pool), seed):
        if len(picked) == count:
            break
        if (item[2], item[3]) not in taken and mutate(item[4]) is not None:
            picked.append(item)
            taken.add((item[2], item[3]))
    return picked


def draw(args):
    rows = read_table()
    unknown = [unit for unit in args.units if unit not in UNIT_TESTS]
    if unknown:
        raise SystemExit("no unit named %s" % " ".join(unknown))
    loose = [path for path in glob.glob(os.path.join(ROOT, "rtl", "kvr_*.v")) if unit_of(path) is None]
    if loose:
        raise SystemExit("no unit for %s" % " ".join(sorted(os.path.relpath(p, ROOT) for p in loose)))
    # a row's line number can be stale, so its text marks the line as taken too
    taken = {(r["file"], int(r["line"])) for r in rows}
    texts = {(r["file"], fold(r["old"])) for r in rows}
    pool = [c for c in candidates(args.units)
            if (c[2], c[3]) not in taken and (c[2], fold(c[4])) not in texts]
    control_target = (args.count + 1) // 2
    picked = []

    # units below the floor first, control lines before data lines
    have = {}
    for row in rows:
        group = GROUPS.get(row["unit"], row["unit"])
        have[group] = have.get(group, 0) + 1
    for unit in args.units:
        group = GROUPS.get(unit, unit)
        members = [u for u in args.units if GROUPS.get(u, u) == group]
        if unit != members[0] or group == "top":
            continue
        short = max(0, args.min_rows - have.get(group, 0))
        control = [c for c in pool if GROUPS.get(c[0], c[0]) == group and c[1] == "control"]
        data = [c for c in pool if GROUPS.get(c[0], c[0]) == group and c[1] == "data"]
        for lines, want in ((control, (short + 1) // 2), (data, short), (control, short)):
            got = pick(lines, min(want, short), args.seed, taken)
            picked += got
            short -= len(got)

    # the rest of the count across every unit, half of all new rows in control logic
    control_left = max(0, control_target - sum(1 for p in picked if p[1] == "control"))
    left = max(0, args.count - len(picked))
    picked += pick([c for c in pool if c[1] == "control"], min(control_left, left), args.seed, taken)
    left = max(0, args.count - len(picked))
    picked += pick([c for c in pool if c[1] == "data"], left, args.seed, taken)

    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    added = []
    for unit, kind, path, number, body in picked:
        added.append(dict(id="M%02d" % next_id, unit=unit, kind=kind, file=path, line=number,
                          old=body.strip(), new=mutate(body).strip(), test=test_of(unit, path)))
        next_id += 1
    if args.dry_run:
        for row in added:
            print("\t".join(str(row[field]) for field in FIELDS))
    else:
        write_table(rows + added)
    counts = {}
    for row in rows + added:
        group = GROUPS.get(row["unit"], row["unit"])
        counts[group] = counts.get(group, 0) + 1
    print("%s%d rows added, %d in control logic; rows a unit: %s" % (
        "dry run, table unchanged: " if args.dry_run else "", len(added),
        sum(1 for row in added if row["kind"] == "control"),
        ", ".join("%s %d" % item for item in sorted(counts.items()))))


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [r for r in csv.DictReader((l for l in handle if not l.startswith("#")),
                                          delimiter="\t")]


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs, applied to copies of rtl/ only.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def fold(text):
    return " ".join(text.split())


def locate(row, lines):
    # A row pins a line, but the RTL moves under it, so a unique copy of its text elsewhere in the file stands in
    index = int(row["line"]) - 1
    if index < len(lines) and fold(row["old"]) in fold(lines[index]):
        return index
    found = [number for number, text in enumerate(lines) if fold(row["old"]) in fold(text)]
    return found[0] if len(found) == 1 else None


def apply(row, text):
    if row["old"] in text:
        return text.replace(row["old"], row["new"], 1)
    indent = text[:len(text) - len(text.lstrip())]
    return indent + fold(text).replace(fold(row["old"]), fold(row["new"]), 1)


def run_one(row, build, tests, timeout):
    start = time.time()
    result = try_mutant(row, build, tests, timeout)
    return row, result, time.time() - start


def try_mutant(row, build, tests, timeout):
    work = os.path.join(build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    for folder in ("dv", "formal"):
        os.symlink(os.path.join(ROOT, folder), os.path.join(work, folder))
    target = os.path.join(work, row["file"])
    lines = open(target).read().split("\n")
    index = locate(row, lines)
    if index is None:
        return "line gone"
    lines[index] = apply(row, lines[index])
    open(target, "w").write("\n".join(lines))
    if row["test"] not in tests:
        return "no test"

    # A failure counts as a kill only where the mutant compiles, and a wall-clock time-out never does
    if row["id"] in read_reasons("verilator_rows.txt"):
        test, _, status, _, _ = run_tests.verilator_sims([tests[row["test"]]], work, timeout, root=work)[0]
        return {"PASS": None, "TIMEOUT": "time-out", "BUILD": "build error"}.get(status, "killed") or \
            prove_equivalent(row, work)
    _, _, status, _, _ = run_tests.event_sim(tests[row["test"]], work, timeout, root=work)[0]
    if status == "PASS":
        return prove_equivalent(row, work)
    return {"TIMEOUT": "time-out", "BUILD": "build error"}.get(status, "killed")


def prove_equivalent(row, work):
    template = os.path.join(ROOT, "dv/mutants/equiv", row["id"] + ".eqy")
    if not os.path.exists(template):
        return "survived"
    job = os.path.join(work, "equiv")
    os.makedirs(job, exist_ok=True)
    text = open(template).read().format(include=os.path.join(ROOT, "rtl/include"),
                                        gold=os.path.join(ROOT, row["file"]),
                                        gate=os.path.join(work, row["file"]))
    with open(os.path.join(job, "job.eqy"), "w") as handle:
        handle.write(text)
    env = dict(os.environ, TMPDIR="/tmp")
    proc = subprocess.run(["eqy", "-f", "job.eqy"], cwd=job, capture_output=True, text=True,
                          env=env, timeout=900)
    return "equivalent" if proc.returncode == 0 and "DONE (PASS" in proc.stdout else "survived"


def read_reasons(name):
    path = os.path.join(ROOT, "dv/mutants", name)
    reasons = {}
    if os.path.exists(path):
        for line in open(path):
            if line.strip() and not line.startswith("#"):
                row, _, reason = line.strip().partition(" ")
                if not reason.strip():
                    raise SystemExit("%s: %s has no reason" % (name, row))
                reasons[row] = reason.strip()
    return reasons


def read_waivers():
    path = os.path.join(ROOT, "dv/mutants/waivers.txt")
    waivers = {}
    if os.path.exists(path):
        for line in open(path):
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.strip().partition(" ")
                if not reason.strip():
                    raise SystemExit("waiver %s has no reason" % name)
                waivers[name] = reason.strip()
    if len(waivers) > 2:
        raise SystemExit("more than two waived mutants")
    return waivers


def table_committed():
    proc = subprocess.run(["git", "status", "--porcelain", "--", TABLE], cwd=ROOT, capture_output=True, text=True)
    tracked = subprocess.run(["git", "ls-files", "--error-unmatch", TABLE], cwd=ROOT, capture_output=True)
    return proc.returncode == 0 and not proc.stdout.strip() and tracked.returncode == 0


def relocate(args):
    rows = read_table()
    gone = 0
    for row in rows:
        lines = open(os.path.join(ROOT, row["file"])).read().split("\n")
        index = locate(row, lines)
        if index is None:
            print("%s line gone: %s:%s %s" % (row["id"], row["file"], row["line"], row["old"]))
            gone += 1
        elif index + 1 != int(row["line"]):
            print("%s moved: %s:%s to %d" % (row["id"], row["file"], row["line"], index + 1))
            row["line"] = str(index + 1)
    write_table(rows)
    return 1 if gone else 0


def run(args):
    waivers = read_waivers()
    rows = [r for r in read_table() if r["unit"] in args.units and
            (not args.only or r["id"] in args.only)]
    if not rows:
        print("no mutant for units %s" % " ".join(args.units))
        return 1
    if not table_committed():
        print("%s has changes that are not committed, and mutants run only from a committed table"
              % os.path.relpath(TABLE, ROOT))
        return 1
    if not os.environ.get("SIM_CMD") or not os.environ.get("SIM_LINT_CMD"):
        print("no simulator: SIM_CMD and SIM_LINT_CMD are set by tools/flow.mk")
        return 1
    tests = {test["name"]: test for test in run_tests.read_tests([run_tests.LISTS], [])}
    build = os.path.join(ROOT, args.build)
    os.makedirs(build, exist_ok=True)
    killed = other = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, result, secs in pool.map(lambda r: run_one(r, build, tests, args.timeout), rows):
            if result == "survived" and row["id"] in waivers:
                result = "waived"
            print("%s %-6s %-11s %6.1f s  %s:%s  %s" % (row["id"], row["unit"], result, secs, row["file"],
                                                       row["line"], row["test"]), flush=True)
            if result in ("killed", "waived", "equivalent"):
                killed += 1
            else:
                other += 1
    print("mutants: %d passed, %d failed" % (killed, other))
    return 0 if other == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", default="4255")
    p_draw.add_argument("--min-rows", type=int, default=0, help="rows each unit of the requirements keeps")
    p_draw.add_argument("--dry-run", action="store_true", help="print the rows, leave the table alone")
    p_draw.add_argument("units", nargs="+")
    sub.add_parser("relocate")
    p_run = sub.add_parser("run")
    p_run.add_argument("--build", default="build/mutants")
    p_run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    p_run.add_argument("--timeout", type=int, default=900)
    p_run.add_argument("--only", nargs="*")
    p_run.add_argument("units", nargs="+")
    args = parser.parse_args()
    return dict(draw=draw, relocate=relocate, run=run)[args.command](args)


if __name__ == "__main__":
    sys.exit(main())

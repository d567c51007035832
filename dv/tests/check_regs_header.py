#!/usr/bin/env python3
"""Check the C register header against the register map include of the RTL."""
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
REGMAP = os.path.join(ROOT, "rtl", "include", "kvr_regmap.vh")
HEADER = os.path.join(ROOT, "sw", "kvr_regs.h")

LOCALPARAM = re.compile(r"^\s*localparam\s*(\[[^\]]*\])?\s*(\w+)\s*=\s*([^;]+);")
SIZED = re.compile(r"^(\d+)?'([hdb])([0-9a-fA-F_]+)$")
DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)(?:\s+(.*?))?\s*$")
BIT_FIELD = re.compile(r"_(ENABLE|INDEX_VALID|LEADER|LOCKED|FALLBACK|REGULATING|ALL_ON|SKIP|PERM_VALID)$")


def verilog_value(text):
    text = text.strip()
    sized = SIZED.match(text)
    if sized:
        base = {"h": 16, "d": 10, "b": 2}[sized.group(2)]
        return int(sized.group(3).replace("_", ""), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError("not a literal: %s" % text)


def c_value(text):
    text = re.sub(r"/\*.*?\*/", "", text).strip()
    while text.startswith("(") and text.endswith(")"):
        text = text[1:-1].strip()
    text = re.sub(r"[uUlL]+$", "", text)
    return int(text, 0)


def read_regmap(path):
    params = {}
    problems = []
    for number, line in enumerate(open(path), 1):
        match = LOCALPARAM.match(line)
        if not match:
            continue
        try:
            params[match.group(2)] = verilog_value(match.group(3))
        except ValueError as err:
            problems.append("%s:%d: %s" % (os.path.basename(path), number, err))
    return params, problems


def read_header(path):
    defines = {}
    problems = []
    for number, line in enumerate(open(path), 1):
        match = DEFINE.match(line)
        if not match or not match.group(2):
            continue
        try:
            defines[match.group(1)] = c_value(match.group(2))
        except ValueError:
            problems.append("%s:%d: cannot read %s" % (os.path.basename(path), number, match.group(1)))
    return defines, problems


def expected_mask(name, params):
    base = name[:-len("_MASK")]
    if base + "_LSB" in params and base + "_W" in params:
        return ((1 << params[base + "_W"]) - 1) << params[base + "_LSB"]
    if base + "_BIT" in params:
        return 1 << params[base + "_BIT"]
    if base in params and BIT_FIELD.search(base):
        return 1 << params[base]
    return None


def register_fields(params):
    """Field masks of each register, by the longest register name that prefixes the field."""
    registers = sorted((name[len("KVR_REG_"):] for name in params if name.startswith("KVR_REG_")),
                       key=len, reverse=True)
    fields = {}
    for name in params:
        if name.endswith(("_WMASK", "_RESET", "_W")) or name.startswith("KVR_REG_"):
            continue
        base = re.sub(r"_(LSB|BIT)$", "", name)
        mask = expected_mask(base + "_MASK", params)
        if mask is None:
            continue
        for register in registers:
            if base.startswith("KVR_%s_" % register):
                fields.setdefault(register, []).append((base, mask))
                break
    return fields


def check_layout(params):
    """Offsets are distinct words, fields do not overlap, and writable bits are exactly the fields."""
    messages = []
    checks = 0
    offsets = {}
    for name, value in params.items():
        if name.startswith("KVR_REG_"):
            checks += 1
            if value % 4:
                messages.append("%s is not word aligned" % name)
            if value in offsets:
                messages.append("%s and %s share offset 0x%03x" % (offsets[value], name, value))
            offsets[value] = name
    for register, masks in sorted(register_fields(params).items()):
        checks += 1
        union = 0
        for name, mask in masks:
            if union & mask:
                messages.append("%s overlaps another field of %s" % (name, register))
            union |= mask
        wmask = params.get("KVR_%s_WMASK" % register)
        if wmask is not None and wmask != union:
            messages.append("%s write mask 0x%08x, its fields cover 0x%08x" % (register, wmask, union))
    return checks, messages


def compile_header(path):
    compiler = shutil.which("cc") or shutil.which("gcc")
    if compiler is None:
        return "no C compiler found"
    with tempfile.TemporaryDirectory() as work:
        source = os.path.join(work, "use.c")
        with open(source, "w") as handle:
            handle.write('#include "kvr_regs.h"\nunsigned int kvr_offset = KVR_REG_FAULT;\n')
        result = subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-fsyntax-only",
                                 "-I", os.path.dirname(path), source],
                                capture_output=True, text=True)
        if result.returncode != 0:
            return result.stderr.strip()
    return None


def main():
    passed = failed = 0
    messages = []
    for path in (REGMAP, HEADER):
        if not os.path.exists(path):
            print("missing %s" % os.path.relpath(path, ROOT))
            print("0 passed, 1 failed")
            return 1
    params, problems = read_regmap(REGMAP)
    defines, header_problems = read_header(HEADER)
    problems += header_problems
    failed += len(problems)
    messages += problems
    if not params:
        messages.append("no localparam read from the register map")
        failed += 1

    # every map constant is in the header with its value
    for name, value in sorted(params.items()):
        if name not in defines:
            failed += 1
            messages.append("%s missing from the header" % name)
        elif defines[name] != value:
            failed += 1
            messages.append("%s is 0x%x in the header, 0x%x in the map" % (name, defines[name], value))
        else:
            passed += 1

    # every other header constant is a field mask that the map defines
    for name, value in sorted(defines.items()):
        if name in params:
            continue
        mask = expected_mask(name, params) if name.endswith("_MASK") else None
        if mask is None:
            failed += 1
            messages.append("%s has no counterpart in the map" % name)
        elif mask != value:
            failed += 1
            messages.append("%s is 0x%x, the map gives 0x%x" % (name, value, mask))
        else:
            passed += 1

    # reset values carry no bit that a write could not set
    for name, value in sorted(params.items()):
        if name.endswith("_RESET"):
            wmask = params.get(name[:-len("_RESET")] + "_WMASK")
            if wmask is None:
                failed += 1
                messages.append("%s has no write mask" % name)
            elif value & ~wmask:
                failed += 1
                messages.append("%s sets bits outside its write mask" % name)
            else:
                passed += 1

    checks, layout_messages = check_layout(params)
    failed += len(layout_messages)
    passed += checks - len(layout_messages)
    messages += layout_messages

    error = compile_header(HEADER)
    if error:
        failed += 1
        messages.append("header does not compile: %s" % error)
    else:
        passed += 1

    for message in messages:
        print("FAIL " + message)
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

import re
import sys
from pathlib import Path

SUMMARY_KEYS = (
    "top",
    "period",
    "worst_slack",
    "total_negative_slack",
    "cells",
    "registers",
    "untimed_data_endpoints",
    "untimed_async_endpoints",
)
PORT_KEYS = ("unread_inputs", "constant_outputs")
UNIT_HEADER = ["unit", "cells", "registers", "area", "worst_slack", "endpoint"]

ESTIMATE_MET = re.compile(r"the clock of ([\d.]+) ps is met with (-?[\d.]+) ps to spare")
ESTIMATE_MISSED = re.compile(r"the clock of ([\d.]+) ps is missed by ([\d.]+) ps")
SPEED_HEADROOM = re.compile(r"a build for speed would have some (\d+) ps to spare")
ENDPOINT_LINE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?$")
STARTPOINT_LINE = re.compile(r"^Startpoint (\S+), ")
PATH_CELL_LINE = re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+\s+[v^]\s+\d+\s+\S+\s+\S+\s+(\S+) -> ")
SLACK_LINE = re.compile(r"^\s+(-?[\d.]+)\s+slack \((met|violated)\)$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path}: missing or empty")
    return path.read_text(errors="replace")


def number(text, where):
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"{where}: '{text}' is not a number") from None


def unit_of(name, top):
    return name.split("/", 1)[0] if "/" in name else top


def unit_of_pin(name, top):
    """Ports have no slash; a pin's last part names the pin of its cell."""
    return unit_of(name.rsplit("/", 1)[0], top) if "/" in name else top


def parse_log(path):
    text = read_text(path)
    errors = [line for line in text.splitlines() if line.startswith("ERROR")]
    if errors:
        raise ReportError(f"{path}: {errors[0]}")

    estimates = [line for line in text.splitlines() if "[FLOW-040]" in line]
    if len(estimates) != 1:
        raise ReportError(f"{path}: expected one layout estimate line, found {len(estimates)}")
    met = ESTIMATE_MET.search(estimates[0])
    missed = ESTIMATE_MISSED.search(estimates[0])
    if met:
        estimate = number(met.group(2), path)
        estimate_period = number(met.group(1), path)
    elif missed:
        estimate = -number(missed.group(2), path)
        estimate_period = number(missed.group(1), path)
    else:
        raise ReportError(f"{path}: layout estimate not understood: {estimates[0]}")

    # A constraint that failed, a register without a clock or a port without a
    # delay leaves paths untimed, so every message of the constraints reader fails.
    sdc_messages = [line for line in text.splitlines() if "[SDC-" in line]
    warnings = [line for line in text.splitlines() if line.startswith("Warning")]
    notes = [line for line in text.splitlines() if "[PROOF-001]" in line]
    headroom = [line for line in text.splitlines() if "[FLOW-041]" in line]
    speed = SPEED_HEADROOM.search(headroom[0]) if headroom else None
    if speed:
        notes.append(f"a build for speed would have about {speed.group(1)} ps to spare (estimate without loads)")
    return estimate, estimate_period, sdc_messages, warnings, notes


def parse_summary(path):
    summary = {}
    for line in read_text(path).splitlines():
        fields = line.split("\t")
        if len(fields) != 2 or (fields[0] not in PORT_KEYS and not fields[1]):
            raise ReportError(f"{path}: line not understood: {line}")
        summary[fields[0]] = fields[1]
    missing = [key for key in SUMMARY_KEYS + PORT_KEYS if key not in summary]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    for key in SUMMARY_KEYS[1:]:
        summary[key] = number(summary[key], f"{path} {key}")
    if summary["worst_slack"] >= 1e29:
        raise ReportError(f"{path}: no path of the design is timed")
    return summary


def parse_units(path):
    lines = read_text(path).splitlines()
    if lines[0].split("\t") != UNIT_HEADER:
        raise ReportError(f"{path}: unexpected header")
    units = []
    for line in lines[1:]:
        fields = line.split("\t")
        if len(fields) != len(UNIT_HEADER):
            raise ReportError(f"{path}: line not understood: {line}")
        unit, cells, registers, area, slack, endpoint = fields
        units.append(
            {
                "unit": unit,
                "cells": int(number(cells, path)),
                "registers": int(number(registers, path)),
                "area": number(area, path),
                "slack": None if slack == "-" else number(slack, path),
                "endpoint": endpoint,
            }
        )
    if not units:
        raise ReportError(f"{path}: no units")
    return units


def parse_paths(path, top):
    """Full path reports: endpoint, startpoint, slack and the units that the path crosses."""
    paths = []
    current = None
    for line in read_text(path).splitlines():
        endpoint = ENDPOINT_LINE.match(line)
        if endpoint:
            current = {"end": endpoint.group(1), "start": None, "slack": None, "units": []}
            paths.append(current)
            continue
        if current is None:
            continue
        start = STARTPOINT_LINE.match(line)
        if start:
            current["start"] = start.group(1)
            current["units"].append(unit_of_pin(start.group(1), top))
            continue
        cell = PATH_CELL_LINE.match(line)
        if cell:
            unit = unit_of_pin(cell.group(1), top)
            if unit != current["units"][-1]:
                current["units"].append(unit)
            continue
        slack = SLACK_LINE.match(line)
        if slack:
            current["slack"] = number(slack.group(1), path)
    if not paths:
        raise ReportError(f"{path}: no paths")
    for item in paths:
        if item["start"] is None or item["slack"] is None:
            raise ReportError(f"{path}: path to {item['end']} not understood")
        end_unit = unit_of_pin(item["end"], top)
        if end_unit != item["units"][-1]:
            item["units"].append(end_unit)
    return paths


def parse_endpoints(path):
    endpoints = []
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        match = ENDPOINT_LINE.match(line)
        if not match or match.group(3) is None:
            raise ReportError(f"{path}: line not understood: {line}")
        endpoints.append((match.group(1), number(match.group(2), path), match.group(3)))
    return endpoints


def short(name):
    return re.sub(r"\$_[A-Z0-9_]+_", "", name)


def main():
    if len(sys.argv) != 2:
        print("usage: synth_check.py BUILD_DIR", file=sys.stderr)
        return 2
    folder = Path(sys.argv[1])
    lines = []
    failures = []
    try:
        estimate, estimate_period, sdc_messages, warnings, notes = parse_log(folder / "synth.log")
        summary = parse_summary(folder / "summary.tsv")
        top = summary["top"]
        units = parse_units(folder / "units.tsv")
        worst_paths = parse_paths(folder / "paths.rpt", top)
        unit_paths = {unit_of_pin(item["end"], top): item for item in parse_paths(folder / "unit_paths.rpt", top)}
        endpoints = parse_endpoints(folder / "endpoints.rpt")
        untimed_path = folder / "untimed.txt"
        if not untimed_path.is_file():
            raise ReportError(f"{untimed_path}: missing")
        untimed = untimed_path.read_text().split()
        for name in (f"{top}.v", "results.rpt", "cells.rpt", "estimate.rpt", "design_rules.rpt"):
            read_text(folder / name)
    except (ReportError, OSError) as error:
        print(f"synthesis check FAILED: {error}")
        return 1

    # CROSS-CHECKS
    if abs(estimate_period - summary["period"]) > 0.5:
        failures.append("the layout estimate was made for another clock period")
    if sum(unit["cells"] for unit in units) != summary["cells"]:
        failures.append("per-unit cell counts do not add up to the total")
    if abs(worst_paths[0]["slack"] - summary["worst_slack"]) > 0.1:
        failures.append("worst path report disagrees with the worst slack")
    for unit in units:
        if unit["slack"] is not None and unit["unit"] not in unit_paths:
            failures.append(f"no path report for unit {unit['unit']}")

    # TIMING
    lines.append(f"top {top}, clock period {summary['period']:.0f} ps")
    lines.append(f"worst setup slack, layout estimate     {estimate:8.1f} ps")
    lines.append(
        f"worst setup slack, netlist timing     {summary['worst_slack']:8.1f} ps"
        f"  (total negative {summary['total_negative_slack']:.1f} ps)"
    )
    lines.append(
        f"cells {summary['cells']:.0f}, registers {summary['registers']:.0f}, "
        f"area {sum(unit['area'] for unit in units):.1f} um2"
    )
    lines.append(
        f"untimed endpoints: {summary['untimed_data_endpoints']:.0f} data and output pins, "
        f"{summary['untimed_async_endpoints']:.0f} set or clear pins (untimed.txt)"
    )
    lines.extend(notes)
    lines.append(f"inputs that nothing reads: {summary['unread_inputs'] or 'none'}")
    lines.append(f"outputs without logic behind them: {summary['constant_outputs'] or 'none'}")
    if estimate < 0:
        failures.append(f"layout estimate misses the clock by {-estimate:.1f} ps")
    if summary["worst_slack"] < 0:
        failures.append(f"netlist timing misses the clock by {-summary['worst_slack']:.1f} ps")
    untimed_ports = [name for name in untimed if "/" not in name]
    if untimed_ports:
        failures.append("ports without timing: " + " ".join(untimed_ports))
    if sdc_messages:
        failures.append("constraints reader: " + "; ".join(sdc_messages))

    # UNITS
    lines.append("")
    lines.append(f"{'unit':<16}{'cells':>7}{'regs':>7}{'area':>9}{'slack':>9}  worst path")
    for unit in sorted(units, key=lambda item: -item["cells"]):
        slack = "-" if unit["slack"] is None else f"{unit['slack']:.1f}"
        path = unit_paths.get(unit["unit"])
        route = "-"
        if path:
            route = f"{short(path['start'])} -> {short(path['end'])}"
        lines.append(
            f"{unit['unit']:<16}{unit['cells']:>7}{unit['registers']:>7}{unit['area']:>9.1f}{slack:>9}  {route}"
        )

    # WORST PATHS
    lines.append("")
    lines.append("worst endpoints, one for each register or port bus (slack ps, start -> end, units crossed)")
    by_end = {item["end"]: item for item in worst_paths}
    buses = {}
    for end, slack, start in endpoints:
        buses.setdefault(re.sub(r"\[\d+\]", "", short(end)), (end, slack, start))
    for end, slack, start in list(buses.values())[:10]:
        if end in by_end:
            crossed = " > ".join(by_end[end]["units"])
        else:
            ends = [unit_of_pin(start, top), unit_of_pin(end, top)]
            crossed = ends[0] if ends[0] == ends[1] else " > ".join(ends)
        lines.append(f"{slack:8.1f}  {short(start)} -> {short(end)}  [{crossed}]")

    if warnings:
        lines.append("")
        lines.append(f"{len(warnings)} warnings in synth.log")
        lines.extend(warnings[:20])

    lines.append("")
    if failures:
        lines.extend(f"FAILED: {failure}" for failure in failures)
    else:
        lines.append("synthesis check passed")
    text = "\n".join(lines) + "\n"
    (folder / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

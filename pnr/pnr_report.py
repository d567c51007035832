#!/usr/bin/env python3
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError("missing report " + path)
    with open(path, errors="replace") as handle:
        return handle.read()


def number(text, what):
    try:
        return float(text)
    except ValueError:
        raise ReportError("%s: '%s' is not a number" % (what, text))


def integer(text, what):
    if not text.isdigit():
        raise ReportError("%s: '%s' is not a count" % (what, text))
    return int(text)


# SIGNOFF REPORT
def read_signoff(path):
    slack = {}
    nets = None
    cells = None
    ports = None
    rules = None
    unrouted = []
    for line in read(path).splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "slack" and len(words) >= 4:
            corner, check = words[1], words[2]
            if words[3] == "none":
                raise ReportError("%s: no timed path at corner %s for %s" % (path, corner, check))
            slack[(corner, check)] = (number(words[3], path), words[4] if len(words) > 4 else "-")
        elif words[0] == "nets" and len(words) == 7 and words[1::2] == ["signal", "routed", "unrouted"]:
            nets = tuple(integer(word, path) for word in words[2::2])
        elif words[0] == "unrouted" and len(words) == 2:
            unrouted.append(words[1])
        elif words[0] == "ports" and len(words) == 9 and \
                words[1::2] == ["outputs", "load_min", "inputs", "slew_min"]:
            ports = (integer(words[2], path), number(words[4], path), integer(words[6], path), number(words[8], path))
        elif words[0] == "ports" and words[1:] == ["none"]:
            raise ReportError("%s: no input or output ports" % path)
        elif words[0] == "rules" and len(words) == 7 and words[1::2] == ["slew", "capacitance", "fanout"]:
            rules = tuple(integer(word, path) for word in words[2::2])
        elif words[0] == "cells" and len(words) == 4 and words[2] == "area":
            cells = (integer(words[1], path), number(words[3], path))
        else:
            raise ReportError("%s: line not understood: %s" % (path, line))
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError("%s: no %s slack at corner %s" % (path, check, corner))
    if nets is None or cells is None:
        raise ReportError("%s: net or cell count missing" % path)
    if ports is None or rules is None:
        raise ReportError("%s: port or design rule section missing" % path)
    return slack, nets, cells, ports, rules, unrouted


# FINAL TIMING REPORT OF THE FLOW
FINISH_FIGURES = {
    "report_tns": r"^tns max (\S+)$",
    "report_wns": r"^wns max (\S+)$",
    "report_worst_slack": r"^worst slack max (\S+)$",
    "setup_violation_count": r"^setup violation count (\d+)$",
    "hold_violation_count": r"^hold violation count (\d+)$",
    "max_slew_violation_count": r"^max slew violation count (\d+)$",
    "max_fanout_violation_count": r"^max fanout violation count (\d+)$",
    "max_cap_violation_count": r"^max cap violation count (\d+)$",
}


def read_finish(path):
    sections = {}
    name = None
    for line in read(path).splitlines():
        match = re.match(r"^finish (.+)$", line)
        if match:
            name = match.group(1).strip()
            sections[name] = []
        elif name is not None and line.strip() and not line.startswith(("=====", "-----")):
            sections[name].append(line.strip())
    figures = {}
    for section, pattern in FINISH_FIGURES.items():
        if section not in sections:
            raise ReportError("%s: section %s missing" % (path, section))
        found = [re.match(pattern, line) for line in sections[section]]
        found = [match for match in found if match]
        if len(found) != 1:
            raise ReportError("%s: section %s not understood" % (path, section))
        figures[section] = number(found[0].group(1), path + " " + section)
    return figures


# ROUTER DRC
def read_drc(report_path, metrics_path):
    text = read(report_path)
    lines = [line for line in text.splitlines() if line.strip()]
    report_count = sum(1 for line in lines if line.startswith("violation type:"))
    if lines and report_count == 0:
        raise ReportError("%s: no violation entries in a report that is not empty" % report_path)
    try:
        metrics = json.loads(read(metrics_path))
        metric_count = int(metrics["detailedroute__route__drc_errors"])
        routed = int(metrics["detailedroute__route__net"])
    except (ValueError, KeyError) as error:
        raise ReportError("%s: router figures not understood (%s)" % (metrics_path, error))
    if metric_count != report_count:
        raise ReportError("router DRC count %d differs from the %d entries of %s" %
                          (metric_count, report_count, report_path))
    return report_count, routed


# SYNTHESIS
def read_synth(path):
    figures = {}
    for line in read(path).splitlines():
        key, _, value = line.partition("\t")
        figures[key] = value
    for key in ("cells", "registers"):
        if not figures.get(key, "").isdigit():
            raise ReportError("%s: %s missing" % (path, key))
    return int(figures["cells"]), int(figures["registers"])


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: pnr_report.py BUILD_DIR")
    build = sys.argv[1]
    reports = os.path.join(build, "reports", "asap7", "kvr_top", "base")
    logs = os.path.join(build, "logs", "asap7", "kvr_top", "base")
    try:
        synth_cells, synth_registers = read_synth(os.path.join(build, "synth", "summary.tsv"))
        slack, nets, cells, ports, rules, unrouted = read_signoff(os.path.join(build, "signoff.rpt"))
        finish = read_finish(os.path.join(reports, "6_finish.rpt"))
        drc, router_nets = read_drc(os.path.join(reports, "5_route_drc.rpt"),
                                    os.path.join(logs, "5_2_route.json"))
    except ReportError as error:
        print("pnr: FAILED, %s" % error)
        return 1

    signal_nets, routed_nets, unrouted_count = nets
    lines = [
        "synthesis: %d cells, %d registers" % (synth_cells, synth_registers),
        "layout: %d cells without fill, %.1f um2" % cells,
        "nets: %d signal nets, %d routed, %d unrouted (router: %d nets)" %
        (signal_nets, routed_nets, unrouted_count, router_nets),
        "router DRC violations: %d" % drc,
        "flow final report: worst slack %.2f ps, setup TNS %.2f ps, %d setup and %d hold endpoints failing" %
        (finish["report_worst_slack"], finish["report_tns"], finish["setup_violation_count"],
         finish["hold_violation_count"]),
        "design rule violations in the flow's final report: slew %d, capacitance %d, fanout %d" %
        (finish["max_slew_violation_count"], finish["max_cap_violation_count"],
         finish["max_fanout_violation_count"]),
        "design rule violations after extraction: slew %d, capacitance %d, fanout %d" % rules,
        "ports: %d outputs, smallest load %.2f fF; %d inputs, smallest transition %.2f ps" % ports,
    ]
    for corner in CORNERS:
        for check in CHECKS:
            value, endpoint = slack[(corner, check)]
            lines.append("%s %-5s worst slack %8.2f ps  %s" % (corner, check, value, endpoint))
    lines += ["unrouted net " + name for name in unrouted]

    failures = []
    if unrouted_count or routed_nets != signal_nets:
        failures.append("%d nets unrouted" % unrouted_count)
    if drc:
        failures.append("%d router DRC violations" % drc)
    for (corner, check), (value, _) in sorted(slack.items()):
        if value < 0:
            failures.append("%s slack %.2f ps at %s" % (check, value, corner))
    if finish["setup_violation_count"] or finish["hold_violation_count"] or finish["report_tns"] < 0:
        failures.append("failing endpoints in the flow's final report")
    if any(rules):
        failures.append("design rule violations after extraction")
    if ports[1] <= 0 or ports[3] <= 0:
        failures.append("a port timed without the constraints' load or driver")
    lines.append("pnr: " + ("FAILED, " + "; ".join(failures) if failures else "PASS"))

    with open(os.path.join(build, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

ENDPOINT = re.compile(r"^(\S+)(?: \([^)]*\))?\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
AREA = re.compile(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$")


class ReportError(Exception):
    pass


def read_sections(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        if line.startswith("section "):
            name = line[len("section "):].strip()
            sections[name] = []
        elif name is not None and line.strip():
            sections[name].append(line.rstrip())
    if "end" not in sections:
        raise ReportError(f"{path} ends early")
    return sections


def section(sections, name):
    if name not in sections:
        raise ReportError(f"section '{name}' is missing")
    return sections[name]


def endpoint_slacks(lines, name, allow_none):
    slacks = []
    for line in lines:
        match = ENDPOINT.match(line)
        if match:
            slacks.append(float(match.group(4)))
        elif line.strip() == "No paths found.":
            if not allow_none:
                raise ReportError(f"section '{name}' times no path")
        elif not re.match(r"^(max|min)_delay/(setup|hold) group |^\s*Required\s+Actual|^Endpoint\s|^-+$", line):
            raise ReportError(f"section '{name}': cannot read '{line}'")
    if not slacks and not allow_none:
        raise ReportError(f"section '{name}' lists no endpoint")
    return slacks


def drc_count(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type:"))


def keyed_values(lines, name, keys):
    values = {}
    for line in lines:
        key, _, value = line.rpartition(" ")
        if key in keys and key not in values and (keys[key] is str or value.isdigit()):
            values[key] = keys[key](value)
        else:
            raise ReportError(f"section '{name}': cannot read '{line}'")
    missing = [key for key in keys if key not in values]
    if missing:
        raise ReportError(f"section '{name}' lacks {', '.join(missing)}")
    return values


def routed_nets(reports):
    path = reports / "6_routed_nets.rpt"
    sections = read_sections(path)
    keys = {"layout": str, "signal nets": int, "fewer than two pins": int, "joined by abutment": int, "unrouted": int}
    values = keyed_values(section(sections, "routed nets"), "routed nets", keys)
    names = section(sections, "unrouted")
    if values["layout"] != "6_final.def":
        raise ReportError(f"{path} checked {values['layout']}, not the final layout")
    if values["signal nets"] == 0:
        raise ReportError(f"{path} counts no signal net")
    if len(names) != values["unrouted"]:
        raise ReportError(f"{path} counts {values['unrouted']} unrouted nets but names {len(names)}")
    return values


def wiring_faults(reports):
    path = reports / "6_wiring.rpt"
    values = keyed_values(section(read_sections(path), "wiring"), "wiring", {"layout": str, "faults": int})
    if values["layout"] != "6_final.odb":
        raise ReportError(f"{path} checked {values['layout']}, not the final layout")
    return values["faults"]


CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def figures(reports):
    sections = read_sections(reports / "6_corner_figures.rpt")
    result = {}
    for corner in CORNERS:
        for check in CHECKS:
            worst_name = f"{check} worst {corner}"
            failing_name = f"{check} failing {corner}"
            worst = endpoint_slacks(section(sections, worst_name), worst_name, False)
            failing = endpoint_slacks(section(sections, failing_name), failing_name, True)
            result[f"{check}_{corner}_wns"] = min(worst)
            result[f"{check}_{corner}_tns"] = sum(slack for slack in failing if slack < 0)
            result[f"{check}_{corner}_failing"] = sum(1 for slack in failing if slack < 0)

    area_lines = section(sections, "area")
    counts = {}
    area = None
    for line in area_lines:
        match = AREA.match(line)
        if match:
            area = (float(match.group(1)), float(match.group(2)))
            continue
        words = line.split()
        if len(words) == 2 and words[0] in ("cells", "macros") and words[1].isdigit():
            counts[words[0]] = int(words[1])
        else:
            raise ReportError(f"section 'area': cannot read '{line}'")
    if area is None or "cells" not in counts or "macros" not in counts:
        raise ReportError("section 'area' lacks the cell count, area or utilization")
    nets = routed_nets(reports)

    result.update({
        "drc": drc_count(reports / "5_route_drc.rpt"),
        "signal_nets": nets["signal nets"],
        "unrouted": nets["unrouted"],
        "wiring": wiring_faults(reports),
        "cells": counts["cells"],
        "macros": counts["macros"],
        "area": area[0],
        "utilization": area[1],
    })
    return result


def main():
    parser = argparse.ArgumentParser(description="Print the timing, routing and area figures of a layout.")
    parser.add_argument("reports", type=Path, help="report folder of the layout flow")
    parser.add_argument("--require-met", action="store_true",
                        help="exit 1 on negative setup or hold slack, a router DRC violation, "
                             "an unrouted net or a wiring fault")
    options = parser.parse_args()

    try:
        result = figures(options.reports)
    except ReportError as error:
        print(f"layout figures: {error}", file=sys.stderr)
        return 2

    for corner in CORNERS:
        for check in CHECKS:
            key = f"{check}_{corner}"
            wns = f"{check} WNS at {corner}"
            tns = f"{check} TNS at {corner}"
            print(f"{wns:<20} {result[key + '_wns']:10.2f} ps")
            print(f"{tns:<20} {result[key + '_tns']:10.2f} ps ({result[key + '_failing']} failing endpoints)")
    print(f"router DRC count     {result['drc']:10d}")
    print(f"unrouted nets        {result['unrouted']:10d} (of {result['signal_nets']} signal nets)")
    print(f"wiring faults        {result['wiring']:10d} (opens and other faults in the metal of a net)")
    print(f"cells                {result['cells']:10d} ({result['macros']} macros)")
    print(f"area                 {result['area']:10.0f} um^2")
    print(f"utilization          {result['utilization']:10.0f} %")

    timing_missed = any(result[f"{check}_{corner}_wns"] < 0 or result[f"{check}_{corner}_failing"] > 0
                        for corner in CORNERS for check in CHECKS)
    missed = (timing_missed or result["drc"] > 0
              or result["unrouted"] > 0 or result["wiring"] > 0)
    if options.require_met and missed:
        print("layout figures: timing or routing not met", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

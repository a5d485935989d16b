#!/usr/bin/env python3
"""Check the layout report of one unit."""
import re
import sys
from pathlib import Path

SECTIONS = {
    "Stamp": ["stamp", "commit", "reference_pin", "latency_WC", "latency_BC"],
    "Constraints": ["clock_WC", "period_WC", "clock_port_WC", "clock_BC", "period_BC",
                    "clock_port_BC", "ports", "no_min_delay", "no_max_delay", "unconstrained"],
    "Cells": ["cells", "macros", "area_um2"],
    "Slack": ["parasitics", "setup_WC", "hold_WC", "setup_BC", "hold_BC",
              "recovery_WC", "removal_WC", "recovery_BC", "removal_BC"],
    "Routing": ["nets", "unrouted"],
}


def main(report_path, route_log_path, tree_stamp):
    errors = []
    values = {}
    section = None
    seen = set()

    # Read the report section by section
    with open(report_path) as report:
        for raw in report:
            line = raw.strip()
            if not line:
                continue
            heading = re.fullmatch(r"== (\w+)", line)
            if heading:
                section = heading.group(1)
                seen.add(section)
                continue
            if section is None or section == "End":
                continue
            fields = line.split()
            if section not in SECTIONS or len(fields) != 2 or fields[0] not in SECTIONS[section]:
                errors.append(f"unparsed line in {section}: {line}")
                continue
            values[fields[0]] = fields[1]

    # Require every section and field
    for name, keys in SECTIONS.items():
        if name not in seen:
            errors.append(f"missing section {name}")
        for key in keys:
            if key not in values:
                errors.append(f"missing field {key}")
    if "End" not in seen:
        errors.append("report ends early")

    # Take the last violation count of the detailed router
    drc = None
    with open(route_log_path) as log:
        for line in log:
            match = re.search(r"Number of violations = (\d+)", line)
            if match:
                drc = int(match.group(1))
    if drc is None:
        errors.append("no violation count in the detailed route log")
    values["drc"] = drc

    # Require the layout to be made from this tree
    if "stamp" in values and values["stamp"] != tree_stamp:
        errors.append(f"stamp {values['stamp']} is not the tree's {tree_stamp}")
    for key in ("latency_WC", "latency_BC"):
        try:
            if not float(values.get(key, "1")) > 0:
                errors.append(f"clock latency {key} {values[key]} ps is not positive")
        except ValueError:
            errors.append(f"unparsed clock latency {key} {values[key]}")

    # Require the clock of the constraints at both corners
    constraints = Path(__file__).with_name("constraints.sdc").read_text()
    stated = {}
    for key, pattern in (("clock", r"^create_clock -name (\S+) "),
                         ("period", r"^set clock_period ([\d.]+)$"),
                         ("clock_port", r"^set clock_port (\S+)$")):
        match = re.search(pattern, constraints, re.M)
        if match:
            stated[key] = match[1]
        else:
            errors.append(f"no {key} found in the constraints")
    for corner in ("WC", "BC"):
        for key, stated_value in stated.items():
            field = f"{key}_{corner}"
            if field not in values:
                continue
            try:
                same = (abs(float(values[field]) - float(stated_value)) < 0.05 if key == "period"
                        else values[field] == stated_value)
            except ValueError:
                same = False
            if not same:
                errors.append(f"{field} {values[field]} is not the {stated_value} of the constraints")

    # Require both delays on every port and no unconstrained endpoint
    for key, text in (("no_min_delay", "ports without a minimum delay"),
                      ("no_max_delay", "ports without a maximum delay"),
                      ("unconstrained", "unconstrained endpoints")):
        if values.get(key, "none") != "none":
            names = values[key].split(",")
            errors.append(f"{text} ({len(names)}): {' '.join(names)}")

    # Judge the figures
    for key in SECTIONS["Slack"][1:]:
        try:
            slack = float(values.get(key, "0"))
            if slack < 0:
                errors.append(f"negative slack {key} {values[key]} ps")
            elif not slack < 1e9:
                errors.append(f"no timed path for {key} ({values[key]} ps)")
        except ValueError:
            errors.append(f"unparsed slack {key} {values[key]}")
    if values.get("unrouted") not in (None, "0"):
        errors.append(f"{values['unrouted']} unrouted nets")
    if drc:
        errors.append(f"{drc} DRC violations")

    print(" ".join(f"{key}={value}" for key, value in values.items()))
    for error in errors:
        print(f"FAIL: {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    if len(sys.argv) != 4:
        sys.exit("usage: pnr_check.py REPORT ROUTE_LOG STAMP")
    sys.exit(main(sys.argv[1], sys.argv[2], sys.argv[3]))

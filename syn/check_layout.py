#!/usr/bin/env python3
"""Fail a layout on a missing report or section, an unrouted net, a DRC violation or a negative slack."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def read_sections(path):
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        if line.startswith("==== "):
            name = line[5:].strip()
            sections[name] = {}
        elif name and line.strip():
            key, _, value = line.strip().partition(" ")
            sections[name][key] = value.strip()
    return sections


def number(text):
    if text is None or not re.fullmatch(r"-?[0-9.]+(e[-+]?[0-9]+)?", text):
        return None
    return float(text)


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check_layout.py LAYOUT_DIR TOP")
    root = Path(sys.argv[1])
    top = sys.argv[2]
    logs = root / "logs/asap7" / top / "base"
    reports = root / "reports/asap7" / top / "base"
    failures = []
    rows = []

    # REPORTS
    paths = {
        "route": logs / "5_2_route.json",
        "final": logs / "6_report.json",
        "corners": reports / "corners.rpt",
        "netlist": root / "results/asap7" / top / "base/6_final.v",
    }
    missing = [str(path) for path in paths.values() if not path.is_file()]
    if missing:
        for path in missing:
            print(f"missing report {path}")
        sys.exit(1)

    route = json.loads(paths["route"].read_text())
    final = json.loads(paths["final"].read_text())
    corners = read_sections(paths["corners"])

    # ROUTER
    drc = route.get("detailedroute__route__drc_errors")
    rows.append(("router DRC", drc))
    if drc is None or drc != 0:
        failures.append("router DRC violations")

    errors = final.get("finish__flow__errors__count")
    rows.append(("flow errors", errors))
    if errors is None or errors != 0:
        failures.append("flow errors")

    unrouted = number(corners.get("ROUTING", {}).get("unrouted"))
    rows.append(("unrouted nets", unrouted))
    if unrouted is None or unrouted != 0:
        failures.append("unrouted nets")

    # SLACK
    # A design with no path of a kind reports none, which is no pass.
    for corner in CORNERS:
        section = corners.get(f"CORNER {corner}")
        if section is None:
            failures.append(f"no section for corner {corner}")
            continue
        for check in ("setup", "hold"):
            slack = number(section.get(check))
            rows.append((f"{check} {corner}", section.get(check)))
            if slack is None or slack < 0:
                failures.append(f"{check} slack at {corner}")

    gmii = [name for name in corners if name.startswith("GMII HOLD ")]
    if gmii and len(gmii) != len(CORNERS):
        failures.append("GMII hold not reported at every corner")
    for name in gmii:
        slack = number(corners[name].get("hold"))
        rows.append((name.lower(), corners[name].get("hold")))
        if slack is None or slack < 0:
            failures.append(name.lower())

    area = final.get("finish__design__instance__area")
    cells = final.get("finish__design__instance__count__stdcell")
    rows.append(("area um2", area))
    rows.append(("std cells", cells))
    if area is None:
        failures.append("no area")

    for name, value in rows:
        print(f"{top:16} {name:16} {value}")
    for failure in failures:
        print(f"{top}: {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()

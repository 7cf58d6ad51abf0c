#!/usr/bin/env python3
"""Fail a layout on a missing report or section, an unrouted net, a DRC violation, a negative slack or a
timestamp crossing outside its shift budget."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# Launch latency plus data delay less capture latency of each SFD and transmit start
# toggle, either way (specification, Ingress timestamp error)
STAMP_SHIFT_PS = 150.0
STAMP_TOGGLES = {
    "bnt_node": (
        "u_rx_mac_a.u_sfd_sync",
        "u_rx_mac_b.u_sfd_sync",
        "u_tx_mac_a.u_sync_start",
        "u_tx_mac_b.u_sync_start",
    ),
    "bnt_rx_mac": ("u_sfd_sync",),
    "bnt_tx_mac": ("u_sync_start",),
}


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

    # TIMESTAMP CROSSINGS
    # Each line holds the earliest and the latest shift of one toggle.
    for corner in CORNERS:
        section = corners.get(f"TIMESTAMP SHIFT {corner}")
        if section is None:
            failures.append(f"no timestamp shift section for corner {corner}")
            continue
        for toggle in STAMP_TOGGLES.get(top, ()):
            if toggle not in section:
                failures.append(f"no timestamp shift of {toggle} at {corner}")
        for toggle, text in section.items():
            values = [number(value) for value in text.split()]
            rows.append((f"shift {corner} {toggle}", text))
            if len(values) != 2 or None in values:
                failures.append(f"timestamp shift of {toggle} at {corner} not read")
            elif values[0] > values[1]:
                failures.append(f"timestamp shift of {toggle} at {corner} has its earliest above its latest")
            elif values[0] < -STAMP_SHIFT_PS or values[1] > STAMP_SHIFT_PS:
                failures.append(f"timestamp shift of {toggle} at {corner} outside {STAMP_SHIFT_PS:g} ps either way")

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

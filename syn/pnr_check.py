#!/usr/bin/env python3
"""usage: pnr_check.py FLOW_DIR UNIT

Reads one unit's OpenROAD flow metrics and fails on negative setup or hold
slack, a detailed-route DRC violation, a net left unrouted or a missing
report section. The flow's slacks are the worst over its corners (WC and BC).
"""
import json
import pathlib
import re
import sys


def metrics(path):
    if not path.is_file():
        sys.exit(f"pnr_check: missing report {path.name}")
    # the flow writes some keys twice, the later value wins
    values = {}
    for key, value in re.findall(r'"([^"]+)":\s*([^,\n}]+)', path.read_text()):
        values[key] = value.strip().strip('"')
    return values


def number(values, key, report):
    if key not in values:
        sys.exit(f"pnr_check: {report} has no {key}")
    return float(values[key])


def main():
    flow, unit = pathlib.Path(sys.argv[1]), sys.argv[2]
    logs = flow / "logs" / "asap7" / unit / "base"
    global_route = metrics(logs / "5_1_grt.json")
    route = metrics(logs / "5_2_route.json")
    finish = metrics(logs / "6_report.json")

    failures = []
    drc = number(route, "detailedroute__route__drc_errors", "5_2_route.json")
    if drc != 0:
        failures.append(f"{drc:.0f} DRC violations after detailed route")
    nets = number(global_route, "globalroute__route__net", "5_1_grt.json")
    routed = number(route, "detailedroute__route__net", "5_2_route.json")
    if routed != nets:
        failures.append(f"{routed:.0f} of {nets:.0f} nets routed")
    for kind in ("setup", "hold"):
        count = number(finish, f"finish__timing__drv__{kind}_violation_count", "6_report.json")
        if count != 0:
            failures.append(f"{count:.0f} {kind} violations")

    slacks = {k: float(v) for k, v in finish.items()
              if re.fullmatch(r"finish__timing__(setup|hold)__ws(__corner:\w+)?", k)}
    for kind in ("setup", "hold"):
        if f"finish__timing__{kind}__ws" not in slacks:
            sys.exit(f"pnr_check: 6_report.json has no finish {kind} slack")
    for key, slack in sorted(slacks.items()):
        if slack < 0:
            failures.append(f"{key} {slack:.1f} ps")

    cells = number(finish, "finish__design__instance__count__stdcell", "6_report.json")
    area = number(finish, "finish__design__instance__area__stdcell", "6_report.json")
    corners = ", ".join(f"{k.split('__', 2)[2]} {v:.1f} ps" for k, v in sorted(slacks.items()))
    print(f"pnr: {unit}: {cells:.0f} cells, {area:.1f} um2, {routed:.0f} nets routed, "
          f"{corners}, {drc:.0f} DRC violations")
    for failure in failures:
        print(f"pnr: {unit}: FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

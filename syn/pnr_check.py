#!/usr/bin/env python3
"""usage: pnr_check.py FLOW_DIR UNIT

Reads one unit's OpenROAD flow reports and fails on negative setup or hold slack,
a detailed-route DRC violation, a net that the router left unrouted or open, a port
delay that some step's constraints no longer time from the unit's reference clock pin,
or a missing report section. The flow's slacks are the worst over its corners (WC and BC).
"""
import json
import pathlib
import re
import subprocess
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


def seconds(text):
    total = 0.0
    for part in text.split(":"):
        total = total * 60 + float(part)
    return total


def run_cost(logs):
    elapsed = 0.0
    peak = 0
    steps = 0
    for log in sorted(logs.glob("*.log")):
        for match in re.finditer(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB",
                                 log.read_text(errors="replace")):
            elapsed += seconds(match.group(1))
            peak = max(peak, int(match.group(2)))
            steps += 1
    if steps == 0:
        sys.exit("pnr_check: no step log gives its run time")
    return elapsed, peak


# design_is_routed prints at most 1,000 of its own warnings, so the nets are counted here
ROUTED_QUERY = """
read_db {odb}
set unrouted 0
foreach net [[ord::get_db_block] getNets] {{
  if {{[$net isSpecial]}} {{ continue }}
  set pins [expr {{[$net getBTermCount] + [llength [$net getITerms]]}}]
  if {{$pins > 1 && [$net getWire] eq "NULL" && ![$net isConnectedByAbutment]}} {{
    incr unrouted
    puts "pnr_check: unrouted net [$net getName]"
  }}
}}
puts "pnr_check: design_is_routed [design_is_routed] unrouted nets $unrouted"
"""


def unrouted_nets(flow, unit, logs):
    # open nets, as the detailed router's connectivity check names them
    route_log = logs / "5_2_route.log"
    if not route_log.is_file():
        sys.exit(f"pnr_check: missing log {route_log.name}")
    text = route_log.read_text(errors="replace")
    if "Complete detail routing." not in text:
        sys.exit(f"pnr_check: {route_log.name} does not show the detailed route finishing")
    open_nets = set(re.findall(r"(\S+) \d+ pin not visited", text))

    # nets of two or more pins without a wire in the final database
    odb = flow / "results" / "asap7" / unit / "base" / "6_final.odb"
    if not odb.is_file():
        sys.exit(f"pnr_check: missing database {odb.name}")
    script = flow / "pnr_check_routed.tcl"
    script.write_text(ROUTED_QUERY.format(odb=odb))
    result = subprocess.run(["openroad", "-no_init", "-no_splash", "-exit", str(script)],
                            capture_output=True, text=True)
    answer = re.search(r"^pnr_check: design_is_routed ([01]) unrouted nets (\d+)$", result.stdout, re.M)
    if result.returncode != 0 or not answer:
        sys.exit(f"pnr_check: the routed-net query of {odb.name} failed\n{result.stdout[-2000:]}")
    unrouted = set(re.findall(r"^pnr_check: unrouted net (\S+)$", result.stdout, re.M))
    if len(unrouted) != int(answer.group(2)) or (answer.group(1) == "1") != (not unrouted):
        sys.exit("pnr_check: the routed-net query disagrees with the flow's design_is_routed")
    return len(open_nets | unrouted)


def reference_pin(results):
    """The clock pin that every port delay is timed from, the same in each step's constraints."""
    pins, counts = set(), set()
    for name in ("1_synth.sdc", "2_1_floorplan.sdc", "4_cts.sdc", "5_1_grt.sdc", "6_final.sdc"):
        path = results / name
        if not path.is_file():
            sys.exit(f"pnr_check: missing constraints {name}")
        delays = re.findall(r"^set_(?:input|output)_delay .*$", path.read_text(), re.M)
        for line in delays:
            match = re.search(r" -reference_pin \[get_pins \{([^}]+)\}\] ", line)
            pins.add(match.group(1) if match else None)
        counts.add(len(delays))
    if len(pins) != 1 or None in pins or len(counts) != 1 or 0 in counts:
        return None
    return pins.pop()


# the hook of the final report prints the clock arrival at the reference pin and the
# range of the tree's latency at each corner
def clock_latency(logs, pin):
    report = logs / "6_report.log"
    if not report.is_file():
        sys.exit(f"pnr_check: missing log {report.name}")
    sections = re.findall(r"^cpf_clock_latency (\w+)$(.*?)^cpf_clock_latency end$",
                          report.read_text(errors="replace"), re.M | re.S)
    if not sections:
        sys.exit(f"pnr_check: {report.name} has no clock latency section")
    figures = []
    for corner, text in sections:
        tree = re.search(r"^rise -> rise$.*?^\s*(-?[\d.]+)\s+(-?[\d.]+) latency$", text, re.M | re.S)
        here = re.search(r"^\(clk \^\) r (-?[\d.]+):(-?[\d.]+) ", text, re.M)
        if not tree or not here:
            sys.exit(f"pnr_check: {report.name} has an unparsed clock latency section at {corner}")
        figures.append(f"{corner} {float(here.group(1)):.1f} to {float(here.group(2)):.1f} ps "
                       f"(flops {float(tree.group(1)):.1f} to {float(tree.group(2)):.1f} ps)")
    return f"port clock at {pin}: " + ", ".join(figures)


def main():
    flow, unit = pathlib.Path(sys.argv[1]), sys.argv[2]
    logs = flow / "logs" / "asap7" / unit / "base"
    route = metrics(logs / "5_2_route.json")
    finish = metrics(logs / "6_report.json")

    failures = []
    drc = number(route, "detailedroute__route__drc_errors", "5_2_route.json")
    if drc != 0:
        failures.append(f"{drc:.0f} DRC violations after detailed route")
    pin = reference_pin(flow / "results" / "asap7" / unit / "base")
    if pin is None:
        failures.append("the port delays of some step are not all timed from one reference clock pin")
    unrouted = unrouted_nets(flow, unit, logs)
    if unrouted:
        failures.append(f"{unrouted} nets unrouted or open after detailed route")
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
    utilization = number(finish, "finish__design__instance__utilization", "6_report.json")
    nets = number(route, "detailedroute__route__net", "5_2_route.json")
    elapsed, peak = run_cost(logs)
    corners = ", ".join(f"{k.split('__', 2)[2]} {v:.1f} ps" for k, v in sorted(slacks.items()))
    print(f"pnr: {unit}: {cells:.0f} cells, {area:.1f} um2, utilization {utilization:.1%}, "
          f"{nets:.0f} nets, {unrouted} unrouted or open, {corners}, {drc:.0f} DRC violations, "
          f"{elapsed / 60:.0f} min, peak memory {peak / 1048576:.1f} GB")
    if pin is not None:
        print(f"pnr: {unit}: {clock_latency(logs, pin)}")
    for failure in failures:
        print(f"pnr: {unit}: FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

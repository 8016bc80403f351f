#!/usr/bin/env python3
"""usage: unit_boundary.py SYNTH_WORK_DIR TABLE

Times the hierarchical netlist of make synth with OpenSTA and writes the input and
output delays of every unit's port buses to TABLE, which syn/constraint.sdc reads,
so a unit laid out alone meets the timing that the whole design gives it.

An input bus takes as max delay the latest arrival at any of its bits at the slow
corner, and an output bus the period less the earliest required time of any of its
bits. Both add 5% of the period for wires. The min delays are the earliest arrival
at an input bus and the negated latest hold requirement at an output bus, at the
fast corner. A bus that no timed path crosses keeps the top's own delays. A unit
whose boundary slack before placement is negative is listed as short and needs
its boundary re-timed.
"""
import math
import pathlib
import re
import subprocess
import sys

PERIOD = 1876.0
# Every boundary path crosses a wire between two units that the netlist before
# placement lacks, and the far unit's logic also slows once it is placed. Each side
# therefore takes 5% of the period on top of what synthesis measured, so a path
# between two units keeps a tenth of the period for its wires.
WIRE_MARGIN = 0.05 * PERIOD
# The top's own rule, for a bus that no timed path of the whole design crosses.
UNTIMED_MAX = 0.25 * PERIOD
UNTIMED_MIN = 0.05 * PERIOD
SKIPPED_PORTS = {"clk", "rst_n"}

# the flow's cell libraries of each corner
LIBRARIES = ("AO_RVT_{}_nldm_211120.lib.gz", "INVBUF_RVT_{}_nldm_220122.lib.gz",
             "OA_RVT_{}_nldm_211120.lib.gz", "SIMPLE_RVT_{}_nldm_211120.lib.gz",
             "SEQ_RVT_{}_nldm_220123.lib")

STA = r"""
foreach lib {@LIBS@} {
  read_liberty $lib
}
read_verilog @NETLIST@
link_design cpf_top
read_sdc @SDC@
# resets are unbuffered before placement, so only data pins are timed here
set_false_path -to [get_pins -hierarchical */SETN]
set_false_path -to [get_pins -hierarchical */RESETN]
report_checks -path_delay @CHECK@ -format end > /dev/null

proc finite {value} {
  expr {[string is double -strict $value] && abs($value) < 1e20}
}

# worst arrival at a pin, and the worst required time of the paths through it
proc pin_times {pin} {
  set arrival none
  set required none
  foreach rf {rise fall} {
    if {"@CHECK@" eq "max"} {
      set a [get_property $pin arrival_max_$rf]
      set s [get_property $pin slack_max_$rf]
      if {[finite $a] && ($arrival eq "none" || $a > $arrival)} { set arrival $a }
      if {[finite $a] && [finite $s] && ($required eq "none" || $a + $s < $required)} {
        set required [expr {$a + $s}]
      }
    } else {
      set a [get_property $pin arrival_min_$rf]
      set s [get_property $pin slack_min_$rf]
      if {[finite $a] && ($arrival eq "none" || $a < $arrival)} { set arrival $a }
      if {[finite $a] && [finite $s] && ($required eq "none" || $a - $s > $required)} {
        set required [expr {$a - $s}]
      }
    }
  }
  return [list $arrival $required]
}

proc worse {old new} {
  if {$old eq "none"} { return $new }
  if {$new eq "none"} { return $old }
  if {"@CHECK@" eq "max"} { return [expr {max($old, $new)}] }
  return [expr {min($old, $new)}]
}

proc tighter {old new} {
  if {$old eq "none"} { return $new }
  if {$new eq "none"} { return $old }
  if {"@CHECK@" eq "max"} { return [expr {min($old, $new)}] }
  return [expr {max($old, $new)}]
}

# A boundary pin is hierarchical, so it is timed at the leaf pins of its net: the
# arrival at the unit's own cells and the required time at the cells and ports that
# the other side of the pin drives (inside the unit for an input, outside for an output).
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical]} { continue }
  set instance [get_full_name $cell]
  puts "unit $instance [get_property $cell ref_name]"
  set unit_pins [$cell pin_iterator]
  while {[$unit_pins has_next]} {
    set pin [$unit_pins next]
    set direction [get_property $pin direction]
    set arrival none
    set required none
    set net [get_nets -quiet -of_objects $pin]
    if {$net ne ""} {
      set leaves [$net connected_pin_iterator]
      while {[$leaves has_next]} {
        set leaf [$leaves next]
        if {[get_property $leaf is_hierarchical]} { continue }
        set name [get_full_name $leaf]
        set inside [expr {[string first "$instance/" $name] == 0}]
        set leaf_direction [get_property $leaf direction]
        lassign [pin_times $leaf] a r
        if {$direction eq "input" && $inside && $leaf_direction eq "input"} {
          set arrival [worse $arrival $a]
          set required [tighter $required $r]
        } elseif {$direction eq "output" && $inside && $leaf_direction eq "output"} {
          set arrival [worse $arrival $a]
        } elseif {$direction eq "output" && !$inside && $leaf_direction ne "internal"} {
          if {[string first "/" $name] >= 0 ? $leaf_direction eq "input" : $leaf_direction eq "output"} {
            set required [tighter $required $r]
          }
        }
      }
      $leaves finish
    }
    puts "pin $instance [get_full_name $pin] $direction $arrival $required"
  }
  $unit_pins finish
}
puts "end"
"""


def run_sta(work, check, corner):
    folder = pathlib.Path(FLOW_HOME) / "platforms/asap7/lib/NLDM"
    libs = [folder / ("asap7sc7p5t_" + name.format(corner)) for name in LIBRARIES]
    for lib in libs:
        if not lib.is_file():
            sys.exit(f"unit_boundary: {lib} is missing")
    results = work / "results/asap7/cpf_top/base"
    script = work / f"boundary_{check}.tcl"
    log = work / f"boundary_{check}.log"
    text = STA
    for key, value in (("LIBS", " ".join(map(str, libs))), ("NETLIST", results / "1_2_yosys.v"),
                       ("SDC", results / "1_synth.sdc"), ("CHECK", check)):
        text = text.replace(f"@{key}@", str(value))
    script.write_text(text)
    with open(log, "w") as out:
        status = subprocess.run(["sta", "-no_splash", "-exit", str(script)], stdout=out,
                                stderr=subprocess.STDOUT).returncode
    text = log.read_text()
    if status != 0 or not text.rstrip().endswith("end"):
        sys.exit(f"unit_boundary: sta failed at the {corner} corner (log {log})")

    units = {}
    pins = {}
    for line in text.splitlines():
        fields = line.split()
        if line.startswith("unit "):
            match = re.search(r"cpf_\w+", fields[2])
            if not match:
                sys.exit(f"unit_boundary: no unit module in {line!r}")
            units[fields[1]] = match.group(0)
        elif line.startswith("pin "):
            if len(fields) != 6:
                sys.exit(f"unit_boundary: unparsed line {line!r}")
            instance, pin, direction, arrival, required = fields[1:]
            port = pin[len(instance) + 1:]
            pins[(instance, port)] = (direction, number(arrival), number(required))
    if not units or not pins:
        sys.exit(f"unit_boundary: no unit pins in {log}")
    return units, pins


def number(text):
    return None if text == "none" else float(text)


def bus(port):
    return re.sub(r"\[\d+\]$", "", port)


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__.strip())
    work, table = pathlib.Path(sys.argv[1]).resolve(), pathlib.Path(sys.argv[2])
    for name in ("1_2_yosys.v", "1_synth.sdc"):
        if not (work / "results/asap7/cpf_top/base" / name).is_file():
            sys.exit(f"unit_boundary: {work} has no {name} of make synth")

    units, slow = run_sta(work, "max", "SS")
    _, fast = run_sta(work, "min", "FF")
    if slow.keys() != fast.keys():
        sys.exit("unit_boundary: the two corners disagree on the unit pins")

    groups = {}
    for (instance, port), (direction, arrival, required) in slow.items():
        if bus(port) in SKIPPED_PORTS:
            continue
        _, early, hold = fast[(instance, port)]
        group = groups.setdefault((units[instance], bus(port)), {
            "direction": direction, "arrival": [], "required": [], "early": [], "hold": []})
        for key, value in (("arrival", arrival), ("required", required), ("early", early),
                           ("hold", hold)):
            if value is not None:
                group[key].append(value)

    rows = []
    for (unit, port), group in sorted(groups.items()):
        timed = group["arrival"] and group["required"] and group["early"]
        if group["direction"] == "input":
            if timed:
                delay_max = max(group["arrival"]) + WIRE_MARGIN
                delay_min = min(group["early"])
                slack = min(group["required"]) - delay_max
        else:
            if timed:
                delay_max = PERIOD - min(group["required"]) + WIRE_MARGIN
                delay_min = -max(group["hold"]) if group["hold"] else UNTIMED_MIN
                slack = PERIOD - delay_max - max(group["arrival"])
        if not timed:
            delay_max, delay_min, slack = UNTIMED_MAX, UNTIMED_MIN, None
        rows.append((unit, port, group["direction"], math.ceil(delay_max), math.floor(delay_min),
                     "untimed" if slack is None else f"{slack:.0f}"))

    with open(table, "w") as out:
        out.write("# generated by syn/unit_boundary.py from the netlist of make synth, do not edit\n")
        out.write("# unit\tport\tdirection\tmax delay (ps)\tmin delay (ps)\tslack before placement (ps)\n")
        for row in rows:
            out.write("\t".join(str(field) for field in row) + "\n")

    print(f"unit_boundary: {len(rows)} port buses of {len(set(units.values()))} units written to {table}")
    for unit in sorted(set(units.values())):
        own = [row for row in rows if row[0] == unit]
        short = [row for row in own if row[5] != "untimed" and float(row[5]) < 0]
        untimed = [row for row in own if row[5] == "untimed"]
        worst = min((float(row[5]) for row in own if row[5] != "untimed"), default=None)
        line = f"unit_boundary: {unit}: {len(own)} buses"
        if worst is not None:
            line += f", worst boundary slack {worst:.0f} ps"
        if short:
            line += ", short: " + " ".join(f"{row[1]} ({row[5]})" for row in short)
        if untimed:
            line += ", untimed: " + " ".join(row[1] for row in untimed)
        print(line)


if __name__ == "__main__":
    FLOW_HOME = __import__("os").environ.get("FLOW_HOME") or sys.exit("unit_boundary: FLOW_HOME is not set")
    main()

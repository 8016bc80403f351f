#!/usr/bin/env python3
"""usage: unit_boundary.py SYNTH_WORK_DIR TABLE

Times the hierarchical netlist of make synth with OpenSTA and writes the input and
output delays of every unit's port buses to TABLE, which syn/constraint.sdc reads.
Units laid out alone against the table and joined by wires of up to a tenth of the
period (188 ps) meet the period together.

The whole design is timed at the slow corner with 188 ps on every net that crosses a
unit boundary. A driving bus takes the latest arrival of its bits and a receiving bus
the earliest required time of its own bits, and each pair of buses that a net joins
gets one cut point c midway between the two. The driver must deliver by c - 94 ps and
the receiver may start from c + 94 ps, so each side keeps half the slack less 94 ps.
A driver of several buses takes its earliest cut and a receiver its latest, so no
driver's cut is later than a receiver's. A top-level port has no layout of its own,
so the cut sits 94 ps from the port's delay and the unit takes the whole slack. The
min delays share cut points in the same way at the fast corner, without a wire.

Because every crossing carries its wire in the timing, a path that runs through a unit
from an input to an output leaves that unit its own synthesis delay between the two
cuts and the units at the ends the rest. The table gives every bus two slacks: that of
its worst pair in the whole design with the wires, before the split, and that of its
unit timed alone on the netlist against the table, which checks the paths through a
unit too. A bus with either slack negative is listed as short.
"""
import math
import os
import pathlib
import re
import subprocess
import sys

PERIOD = 1876.0
WIRE = 0.1 * PERIOD
# The top's own rule, for a bus that no timed path of the whole design crosses.
UNTIMED_MAX = 0.25 * PERIOD
UNTIMED_MIN = 0.05 * PERIOD

# the flow's cell libraries of each corner
LIBRARIES = ("AO_RVT_{}_nldm_211120.lib.gz", "INVBUF_RVT_{}_nldm_220122.lib.gz",
             "OA_RVT_{}_nldm_211120.lib.gz", "SIMPLE_RVT_{}_nldm_211120.lib.gz",
             "SEQ_RVT_{}_nldm_220123.lib")

HEADER = r"""
foreach lib {@LIBS@} {
  read_liberty $lib
}
proc finite {value} {
  expr {[string is double -strict $value] && abs($value) < 1e20}
}
proc worst {args} {
  set path [lindex [find_timing_paths -path_delay max {*}$args] 0]
  if {$path eq ""} { return none }
  return [get_property $path slack]
}
"""

NETS = HEADER + r"""
read_verilog @NETLIST@
link_design cpf_top
read_sdc @SDC@
# resets are unbuffered before placement, so only data pins are timed here
set_false_path -to [get_pins -hierarchical */SETN]
set_false_path -to [get_pins -hierarchical */RESETN]

set units [dict create]
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    dict set units [get_full_name $cell] 1
    puts "unit [get_full_name $cell] [get_property $cell ref_name]"
  }
}

# a leaf pin belongs to a unit, to the top level's own cells or is a top-level port
proc owner {name} {
  set slash [string first "/" $name]
  if {$slash < 0} { return port }
  set instance [string range $name 0 [expr {$slash - 1}]]
  if {[dict exists $::units $instance]} { return $instance }
  return top
}

# every net on a unit pin, named by its driver, with the loads outside the driver's owner
set nets [dict create]
foreach instance [dict keys $units] {
  set unit_pins [[get_cells $instance] pin_iterator]
  while {[$unit_pins has_next]} {
    set pin [$unit_pins next]
    set port [regsub {\[\d+\]$} [string range [get_full_name $pin] [string length "$instance/"] end] ""]
    if {$port in {clk rst_n port_rst_n}} { continue }
    set driver none
    set loads {}
    set net [get_nets -quiet -of_objects $pin]
    if {$net ne ""} {
      set leaves [$net connected_pin_iterator]
      while {[$leaves has_next]} {
        set leaf [$leaves next]
        if {[get_property $leaf is_hierarchical]} { continue }
        set direction [get_property $leaf direction]
        set top_port [expr {[owner [get_full_name $leaf]] eq "port"}]
        if {$top_port ? $direction eq "input" : $direction eq "output"} {
          set driver $leaf
        } elseif {$top_port ? $direction eq "output" : $direction eq "input"} {
          lappend loads $leaf
        }
      }
      $leaves finish
    }
    set key [expr {$driver eq "none" ? "none" : [get_full_name $driver]}]
    puts "pin $instance [get_full_name $pin] [get_property $pin direction] $key"
    if {$driver eq "none" || [dict exists $nets $key]} { continue }
    set outside {}
    foreach load $loads {
      if {[owner [get_full_name $load]] ne [owner $key]} { lappend outside $load }
    }
    dict set nets $key [list $driver $outside]
  }
  $unit_pins finish
}

# A net that crosses a unit boundary is given its wire before the slow corner is timed,
# so a path through several units is timed with a wire at every crossing.
if {"@CHECK@" eq "max"} {
  dict for {key net} $nets {
    lassign $net driver outside
    if {[llength $outside] > 0} {
      set_assigned_delay -net -max -from $driver -to $outside @WIRE@
    }
  }
}
report_checks -path_delay @CHECK@ -format end > /dev/null

# the worst arrival at a driver, and the worst required time at each load
proc pin_times {pin} {
  set arrival none
  set required none
  foreach rf {rise fall} {
    set a [get_property $pin arrival_@CHECK@_$rf]
    set s [get_property $pin slack_@CHECK@_$rf]
    if {![finite $a]} { continue }
    set r [expr {"@CHECK@" eq "max" ? $a + $s : $a - $s}]
    if {"@CHECK@" eq "max"} {
      if {$arrival eq "none" || $a > $arrival} { set arrival $a }
      if {[finite $s] && ($required eq "none" || $r < $required)} { set required $r }
    } else {
      if {$arrival eq "none" || $a < $arrival} { set arrival $a }
      if {[finite $s] && ($required eq "none" || $r > $required)} { set required $r }
    }
  }
  return [list $arrival $required]
}

dict for {key net} $nets {
  lassign $net driver outside
  puts "net $key [owner $key] [lindex [pin_times $driver] 0]"
  foreach load $outside {
    set name [get_full_name $load]
    puts "load $key [owner $name] $name [lindex [pin_times $load] 1]"
  }
}
"""

UNIT = HEADER + r"""
read_verilog @NETLIST@
link_design @MODULE@
create_clock -name clk -period @PERIOD@ [get_ports clk]
foreach reset {rst_n port_rst_n} {
  if {[llength [get_ports -quiet $reset]] > 0} { set_false_path -from [get_ports $reset] }
}
set_false_path -to [get_pins -hierarchical */SETN]
set_false_path -to [get_pins -hierarchical */RESETN]
@DELAYS@
# paths from an input to an output, which cross two boundaries of the whole design
foreach path [find_timing_paths -path_delay max -from [all_inputs -no_clocks] -to [all_outputs] \
    -group_path_count 100000 -endpoint_path_count 1] {
  puts "through [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]] [get_property $path slack]"
}
"""


def run_sta(work, corner, name, text):
    folder = pathlib.Path(FLOW_HOME) / "platforms/asap7/lib/NLDM"
    libs = [folder / ("asap7sc7p5t_" + library.format(corner)) for library in LIBRARIES]
    for lib in libs:
        if not lib.is_file():
            sys.exit(f"unit_boundary: {lib} is missing")
    results = work / "results/asap7/cpf_top/base"
    for key, value in (("LIBS", " ".join(map(str, libs))), ("NETLIST", results / "1_2_yosys.v"),
                       ("SDC", results / "1_synth.sdc"), ("WIRE", WIRE), ("PERIOD", PERIOD)):
        text = text.replace(f"@{key}@", str(value))
    script, log = work / f"boundary_{name}.tcl", work / f"boundary_{name}.log"
    script.write_text(text + 'puts "end"\n')
    with open(log, "w") as out:
        status = subprocess.run(["sta", "-no_splash", "-exit", str(script)], stdout=out,
                                stderr=subprocess.STDOUT).returncode
    lines = log.read_text().splitlines()
    if status != 0 or not lines or lines[-1] != "end":
        sys.exit(f"unit_boundary: sta failed for {name} (log {log})")
    return [line.split() for line in lines]


def number(text):
    return None if text == "none" else float(text)


def bus(port):
    return re.sub(r"\[\d+\]$", "", port)


def time_nets(work, check, corner):
    units, pins, drivers, loads = {}, {}, {}, {}
    for fields in run_sta(work, corner, check, NETS.replace("@CHECK@", check)):
        kind = fields[0] if fields else ""
        if kind not in ("unit", "pin", "net", "load"):
            continue
        if len(fields) != {"unit": 3, "pin": 5, "net": 4, "load": 5}[kind]:
            sys.exit(f"unit_boundary: unparsed line {' '.join(fields)!r}")
        if kind == "unit":
            match = re.search(r"cpf_\w+", fields[2])
            if not match:
                sys.exit(f"unit_boundary: no unit module in {' '.join(fields)!r}")
            units[fields[1]] = (match.group(0), fields[2])
        elif kind == "pin":
            instance, pin, direction, key = fields[1:]
            pins[(instance, pin[len(instance) + 1:])] = (direction, key)
        elif kind == "net":
            drivers[fields[1]] = (fields[2], number(fields[3]))
            loads[fields[1]] = []
        elif fields[1] in loads:
            loads[fields[1]].append((fields[2], fields[3], number(fields[4])))
        else:
            sys.exit(f"unit_boundary: load of no net in {' '.join(fields)!r}")
    if not units or not pins:
        sys.exit(f"unit_boundary: no unit pins in the {check} timing")
    return units, pins, drivers, loads


def cut(driver, receiver, check):
    """The cut between two buses, from a driver's arrival and a receiver's required time."""
    (driver_module, _, arrival), (receiver_module, _, required) = driver, receiver
    if driver_module == "port":
        return arrival + (WIRE / 2 if check == "max" else 0)
    if receiver_module == "port":
        return required - (WIRE / 2 if check == "max" else 0)
    return (arrival + required) / 2


def unit_slacks(work, units, rows):
    slacks, throughs = {}, set()
    for module, reference in sorted(set(units.values())):
        lines = [f"set_input_delay -max {UNTIMED_MAX} -clock clk [all_inputs -no_clocks]",
                 f"set_input_delay -min {UNTIMED_MIN} -clock clk [all_inputs -no_clocks]",
                 f"set_output_delay -max {UNTIMED_MAX} -clock clk [all_outputs]",
                 f"set_output_delay -min {UNTIMED_MIN} -clock clk [all_outputs]"]
        own = [row for row in rows if row[0] == module]
        for unit, port, direction, delay_max, delay_min, *_ in own:
            lines.append(f"set_{direction}_delay -max {delay_max} -clock clk [get_ports {{{port}}}]")
            lines.append(f"set_{direction}_delay -min {delay_min} -clock clk [get_ports {{{port}}}]")
        for unit, port, direction, *_ in own:
            side = "-from" if direction == "input" else "-to"
            lines.append(f"puts \"slack {port} [worst {side} [get_ports {{{port}}}]]\"")
        text = UNIT.replace("@MODULE@", "{" + reference + "}").replace("@DELAYS@", "\n".join(lines))
        for fields in run_sta(work, "SS", module, text):
            if fields[:1] == ["slack"] and len(fields) == 3:
                key = (module, fields[1])
            elif fields[:1] == ["through"] and len(fields) == 4:
                key = (module, bus(fields[1]) + " to " + bus(fields[2]))
            elif fields[:1] in (["slack"], ["through"]):
                sys.exit(f"unit_boundary: unparsed line {' '.join(fields)!r}")
            else:
                continue
            value = number(fields[-1])
            if value is not None:
                slacks[key] = min(slacks.get(key, value), value)
                if fields[0] == "through":
                    throughs.add(key)
    return slacks, throughs


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__.strip())
    work, table = pathlib.Path(sys.argv[1]).resolve(), pathlib.Path(sys.argv[2])
    for name in ("1_2_yosys.v", "1_synth.sdc"):
        if not (work / "results/asap7/cpf_top/base" / name).is_file():
            sys.exit(f"unit_boundary: {work} has no {name} of make synth")

    units, pins, slow_drivers, slow_loads = time_nets(work, "max", "SS")
    fast_units, fast_pins, fast_drivers, fast_loads = time_nets(work, "min", "FF")
    if (units, pins) != (fast_units, fast_pins):
        sys.exit("unit_boundary: the two corners disagree on the unit pins")

    # Every bus is a node, a unit's port bus or a top-level port, and every net joins its
    # driver's node to each receiver's node. A driver takes the latest arrival of its bits
    # and a receiver the earliest required time of its own bits.
    buses = {(instance, key): bus(port) for (instance, port), (_, key) in pins.items()}
    directions = {(units[instance][0], bus(port)): direction
                  for (instance, port), (direction, _) in pins.items()}
    times = {"max": {}, "min": {}}
    edges = set()
    for check, drivers, loads in (("max", slow_drivers, slow_loads), ("min", fast_drivers, fast_loads)):
        worse, better = (max, min) if check == "max" else (min, max)
        for key, (owner, arrival) in drivers.items():
            if owner not in units and owner != "port":
                sys.exit(f"unit_boundary: net {key} has a driver outside the units")
            node = ("port", bus(key)) if owner == "port" else (units[owner][0], buses[(owner, key)])
            if arrival is not None:
                times[check][node] = worse(times[check].get(node, arrival), arrival)
            for side, name, required in loads[key]:
                if side not in units and side != "port":
                    sys.exit(f"unit_boundary: net {key} has a load outside the units")
                far = ("port", bus(name)) if side == "port" else (units[side][0], buses[(side, key)])
                edges.add((node, far))
                if required is not None:
                    times[check][far] = better(times[check].get(far, required), required)

    cuts = {"max": {}, "min": {}}
    spans = {}
    for driver, receiver in edges:
        if driver in times["max"] and receiver in times["max"]:
            span = times["max"][receiver] - times["max"][driver] - WIRE
            for node in (driver, receiver):
                spans[node] = min(spans.get(node, span), span)
        for check in ("max", "min"):
            if driver in times[check] and receiver in times[check]:
                point = cut(driver + (times[check][driver],), receiver + (times[check][receiver],), check)
                earlier, later = (min, max) if check == "max" else (max, min)
                cuts[check][driver] = earlier(cuts[check].get(driver, point), point)
                cuts[check][receiver] = later(cuts[check].get(receiver, point), point)

    rows = []
    for node, direction in sorted(directions.items()):
        late, early = cuts["max"].get(node), cuts["min"].get(node)
        if direction == "input":
            delay_max = UNTIMED_MAX if late is None else late + WIRE / 2
            delay_min = UNTIMED_MIN if early is None else early
        else:
            delay_max = UNTIMED_MAX if late is None else PERIOD - late + WIRE / 2
            delay_min = UNTIMED_MIN if early is None else -early
        far = sorted({other[0] for edge in edges for other in edge if node in edge and other != node})
        span = "untimed" if node not in spans else f"{spans[node]:.0f}"
        rows.append([*node, direction, math.ceil(delay_max), math.floor(delay_min), span,
                     ",".join(far) or "none"])

    slacks, throughs = unit_slacks(work, units, rows)
    with open(table, "w") as out:
        out.write("# generated by syn/unit_boundary.py from the netlist of make synth, do not edit\n")
        out.write("# unit\tport\tdirection\tmax delay (ps)\tmin delay (ps)\t"
                  "slack beyond the wire (ps)\tslack of the unit alone (ps)\tfar side\n")
        for row in rows:
            slack = slacks.get(tuple(row[:2]))
            row.insert(6, "untimed" if slack is None else f"{slack:.0f}")
            out.write("\t".join(str(field) for field in row) + "\n")

    print(f"unit_boundary: {len(rows)} port buses of {len(set(units.values()))} units written to {table}")
    def value(text):
        return math.inf if text == "untimed" else float(text)

    for unit in sorted({module for module, _ in units.values()}):
        own = [row for row in rows if row[0] == unit]
        line = f"unit_boundary: {unit}: {len(own)} buses"
        for column, name in ((5, "beyond the wire"), (6, "alone")):
            worst = min(value(row[column]) for row in own)
            if worst < math.inf:
                line += f", worst slack {name} {worst:.0f} ps"
        short = [row for row in own if min(value(row[5]), value(row[6])) < 0]
        if short:
            line += ", short: " + " ".join(f"{row[1]} ({row[5]} / {row[6]}, {row[7]})" for row in short)
        through = sorted(f"{name} ({slacks[(module, name)]:.0f})" for module, name in throughs if module == unit)
        if through:
            line += ", through paths: " + ", ".join(through)
        untimed = [row[1] for row in own if "untimed" in row[5:7]]
        if untimed:
            line += ", untimed: " + " ".join(untimed)
        print(line)


if __name__ == "__main__":
    FLOW_HOME = os.environ.get("FLOW_HOME") or sys.exit("unit_boundary: FLOW_HOME is not set")
    main()

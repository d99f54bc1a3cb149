#!/usr/bin/env python3
import argparse
import csv
import math
import pathlib
import runpy
import sys

SDC_BODY = r"""
proc budget_ports {name} {
  set ports [get_ports -quiet $name]
  if {[llength $ports] == 0} {
    set ports [get_ports -quiet "${name}\[*\]"]
  }
  if {[llength $ports] == 0} {
    error "unit.sdc: no port $name on $::env(DESIGN_NAME)"
  }
  return $ports
}

# CLOCK REFERENCE
# The port delays are taken from the clock at one of the unit's own flops
# instead of the ideal edge at clk_i. At the top level the clock tree reaches
# the flops of every unit at the same time, so a neighbour launches and
# captures at this unit's insertion delay. Against the ideal edge every input
# would need about 200 ps of hold buffers after CTS, and output hold would be
# checked 200 ps too early. Before CTS the reference is the ideal edge.
set reference_pin {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set cell [get_cells -of_objects $pin]
  if {[string match "DFF*" [get_property [get_lib_cells -of_objects $cell] name]]} {
    lappend reference_pin [get_full_name $pin]
  }
}
if {[llength $reference_pin] == 0} {
  error "unit.sdc: no flop clock pin in $::env(DESIGN_NAME)"
}
set reference_pin [get_pins [lindex [lsort $reference_pin] 0]]

# APPLY THE BUDGET
set budgeted {}
foreach row $port_budget {
  lassign $row unit name dir max_delay min_delay
  if {$unit ne $::env(DESIGN_NAME)} {
    continue
  }
  set ports [budget_ports $name]
  if {$dir eq "in"} {
    set_input_delay -max $max_delay -clock core_clock -reference_pin $reference_pin $ports
    set_input_delay -min $min_delay -clock core_clock -reference_pin $reference_pin $ports
  } else {
    set_output_delay -max $max_delay -clock core_clock -reference_pin $reference_pin $ports
    set_output_delay -min $min_delay -clock core_clock -reference_pin $reference_pin $ports
  }
  foreach port $ports {
    lappend budgeted [get_full_name $port]
  }
}

# EVERY DATA PORT BUDGETED
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {$name ne "clk_i" && [lsearch -exact $budgeted $name] < 0} {
    error "unit.sdc: port $name of $::env(DESIGN_NAME) has no budget"
  }
}
"""


def read_ports(path):
    table = {}
    with open(path) as handle:
        lines = [line for line in handle if "\t" in line]
    for row in csv.DictReader(lines, delimiter="\t"):
        table[(row["unit"], row["port"])] = row
    if not table:
        sys.exit(f"port_budget: no port lines in {path}")
    return table


def slack(row, field):
    value = row[field]
    return None if value == "none" else float(value)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--nets", required=True, help="the block's units, nets between them and period")
    parser.add_argument("--ports", required=True, help="folder of <unit>.ports.tsv and clock.sdc")
    parser.add_argument("--sdc", required=True)
    args = parser.parse_args()

    nets = runpy.run_path(args.nets)
    period = nets["PERIOD"]
    top_max = round(period * 0.3)
    units = nets["UNITS"]
    sources = nets["SOURCES"]
    top_outputs = nets["TOP_OUTPUTS"]
    glue = nets["GLUE"]

    folder = pathlib.Path(args.ports)
    clock = folder / "clock.sdc"
    measured_period = [line.split()[2] for line in clock.read_text().splitlines()
                       if line.startswith("set clk_period ")] if clock.exists() else []
    if measured_period != [str(period)]:
        sys.exit(f"port_budget: {clock} does not set clk_period {period}")
    ports = {}
    for unit in units + ["sl_rst_gen"]:
        path = folder / f"{unit}.ports.tsv"
        if not path.exists():
            sys.exit(f"port_budget: missing {path}")
        ports.update(read_ports(path))

    listed = set(sources) | set(top_outputs) | {port for drivers in sources.values() for port in drivers}
    unlisted = [f"{unit}.{name}" for unit, name in ports if unit in units and (unit, name) not in listed]
    if unlisted:
        sys.exit("port_budget: ports with no net in " + args.nets + ": " + " ".join(sorted(unlisted)))

    def measured(unit, name):
        key = (unit, name)
        if key not in ports:
            sys.exit(f"port_budget: no timing for {unit}.{name}")
        return ports[key]

    outputs = {}
    for (unit, name), drivers in sources.items():
        for driver, port in drivers:
            if driver in units:
                outputs.setdefault((driver, port), []).append((unit, name))

    # PATHS THROUGH A UNIT
    # An input with logic to an output passes its arrival on to that output,
    # and takes the output's delay into its own port-to-register time. The
    # slacks do not say which input reaches which output, so every input and
    # output of the unit with such a path are paired.
    def through(unit, name):
        value = slack(measured(unit, name), "through_slack")
        return None if value is None else period - value

    def linked(unit, direction):
        return [name for (owner, name), row in ports.items()
                if owner == unit and row["dir"] == direction and row["through_slack"] != "none"]

    active = set()

    def follow(key, compute):
        if key in active:
            sys.exit(f"port_budget: combinational loop between units at {key[0]}.{key[1]}")
        active.add(key)
        value = compute()
        active.discard(key)
        return value

    def input_max(unit, name):
        drivers = sources[(unit, name)]
        if drivers[0][0] == "top":
            return top_max
        return max(driver_delays(d, p)[0] for d, p in drivers) + glue.get((unit, name), (0, ""))[0]

    def output_max(unit, name):
        late = [receiver_delays(r, n)[0] + glue.get((r, n), (0, ""))[0] for r, n in outputs.get((unit, name), [])]
        if (unit, name) in top_outputs:
            late.append(top_max)
        return max(late)

    # Driver view: latest and earliest arrival at the port from its registers.
    def driver_delays(unit, name):
        row = measured(unit, name)
        setup = slack(row, "setup_slack")
        hold = slack(row, "hold_slack")
        if setup is None or hold is None:
            sys.exit(f"port_budget: {unit}.{name} is not driven by a register")
        arrival = period - setup
        logic = through(unit, name)
        if logic is not None:
            entry = follow((unit, name), lambda: max(input_max(unit, i) for i in linked(unit, "in")))
            arrival = max(arrival, entry + logic)
        return arrival, hold

    # Receiver view: port-to-register time including setup, and hold margin.
    def receiver_delays(unit, name):
        row = measured(unit, name)
        setup = slack(row, "setup_slack")
        hold = slack(row, "hold_slack")
        receive = 0.0 if setup is None else period - setup
        logic = through(unit, name)
        if logic is not None:
            exit_delay = follow((unit, name), lambda: max(output_max(unit, o) for o in linked(unit, "out")))
            receive = max(receive, logic + exit_delay)
        return receive, (0.0 if hold is None else hold)

    rows = []
    sums = []
    for (unit, name), drivers in sources.items():
        if drivers[0][0] == "top":
            rows.append((unit, name, "in", top_max, 0, f"pin {drivers[0][1]}, 30% of the period"))
            continue
        late = []
        early = []
        for driver, port in drivers:
            arrival, earliest = driver_delays(driver, port)
            late.append(arrival)
            early.append(earliest)
        extra, where = glue.get((unit, name), (0, ""))
        max_in = math.ceil(max(late) + extra)
        min_in = math.floor(min(early))
        source = " ".join(f"{d}.{p}" for d, p in drivers) if len(drivers) < 3 else f"{drivers[0][1]} of every unit"
        if extra:
            source += f" through {where} (+{extra})"
        rows.append((unit, name, "in", max_in, min_in, source))
        receive, _ = receiver_delays(unit, name)
        for driver, port in drivers:
            sums.append((f"{driver}.{port} -> {unit}.{name}", max_in + math.ceil(receive)))

    # A port that also drives a pin of the top keeps at least the pin budget.
    for unit in units:
        for (driver, port), receivers in sorted(outputs.items()):
            if driver != unit:
                continue
            late = []
            margin = []
            for receiver, name in receivers:
                receive, hold = receiver_delays(receiver, name)
                late.append(receive + glue.get((receiver, name), (0, ""))[0])
                margin.append(hold)
            source = " ".join(f"{r}.{n}" for r, n in receivers)
            if (driver, port) in top_outputs:
                late.append(top_max)
                source += f" and pin {top_outputs[(driver, port)]}"
            max_out = math.ceil(max(late))
            min_out = math.floor(min(0.0, min(margin)))
            rows.append((driver, port, "out", max_out, min_out, source))
            arrival, _ = driver_delays(driver, port)
            sums.append((f"{driver}.{port} -> {source}", math.ceil(arrival) + max_out))
    for (unit, name), pin in top_outputs.items():
        if (unit, name) not in outputs:
            rows.append((unit, name, "out", top_max, 0, f"pin {pin}, 30% of the period"))

    over = [(path, total) for path, total in sums if total > period]
    for path, total in over:
        print(f"port_budget: {path} needs {total} ps, more than {period} ps", file=sys.stderr)

    rows.sort(key=lambda row: (units.index(row[0]), row[2], row[1]))
    unit_width = max(16, max(len(row[0]) for row in rows))
    width = max(len(row[1]) for row in rows)
    lines = [
        "# Generated by syn/pnr/port_budget.py from the port timing of the full-size",
        "# synthesized units (syn/pnr/port_timing.tcl, ideal clocks, no wires).",
        "",
        f"set clk_period {period}",
        "create_clock -name core_clock -period $clk_period [get_ports clk_i]",
        "",
        "# PORT BUDGET",
        "# An input is delayed by the latest arrival at its driving port, and an",
        "# output by the receiver's port-to-register time including setup, so a path",
        "# split between two units is checked whole in both. Minimum input delays are",
        "# the driver's earliest arrival at either corner. Minimum output delays are",
        "# the receiver's hold margin where it is negative.",
        "# The I2C pins are asynchronous to core_clock and only feed synchronizers.",
        "# They keep the pin budget with no exception, so the first synchronizer flop",
        "# still gets its hold fix in layout.",
    ]
    if any(row["through_slack"] != "none" for row in ports.values()):
        lines += [
            "# Where logic joins an input of a unit to an output, the input's receiver",
            "# time and the output's arrival include that logic and the delay on the",
            "# other side, so a path through three units is checked whole as well.",
        ]
    lines += [
        "# unit, port, direction, max and min delay in ps, driver or receivers",
        "set port_budget {",
    ]
    for unit, name, direction, max_delay, min_delay, source in rows:
        lines.append(f"  {{{unit:<{unit_width}} {name:<{width}} {direction:<3} {max_delay:>4} {min_delay:>4}  \"{source}\"}}")
    lines.append("}")
    text = "\n".join(lines) + "\n" + SDC_BODY
    pathlib.Path(args.sdc).write_text(text)
    worst_path, worst_total = max(sums, key=lambda item: item[1])
    print(f"port_budget: {len(rows)} port groups, {len(sums)} unit-to-unit paths, worst sum "
          f"{worst_total} ps of {period} ps ({worst_path})")
    if over:
        sys.exit(1)


if __name__ == "__main__":
    main()

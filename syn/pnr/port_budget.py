#!/usr/bin/env python3
import argparse
import csv
import math
import pathlib
import sys

PERIOD = 2270
TOP_MAX = round(PERIOD * 0.3)

# Seven-input OR of the evt vectors in sl_top, taken as an OR4x1 into an OR2x2
# at the slow corner with a 2 fF load (99 ps in OpenSTA).
EVT_OR_PS = 100

UNITS = [
    "sl_timing",
    "sl_link_align",
    "sl_unpack_norm",
    "sl_mac_array",
    "sl_weight_store",
    "sl_frame_builder",
    "sl_slow_ctrl",
]

# NETS BETWEEN UNITS
# receiver port: list of (driver unit, driver port); "top" marks an sl_top pin
# and "sl_rst_gen" the reset synchronizers.
SOURCES = {
    ("sl_timing", "rst_ni"): [("sl_rst_gen", "rst_no")],
    ("sl_timing", "fcmd_i"): [("top", "fcmd")],
    ("sl_timing", "bx_marker_i"): [("top", "bx_marker")],
    ("sl_timing", "tcfg_shadow_i"): [("sl_slow_ctrl", "tcfg_shadow_o")],
    ("sl_timing", "commit_req_i"): [("sl_slow_ctrl", "commit_req_o")],
    ("sl_timing", "store_sts_i"): [("sl_weight_store", "store_sts_o")],
    ("sl_timing", "pointuse_done_i"): [("sl_frame_builder", "pointuse_done_o")],
    ("sl_link_align", "rst_ni"): [("sl_rst_gen", "rst_no")],
    ("sl_link_align", "rst_vote_ni"): [("sl_rst_gen", "rst_vote_no")],
    ("sl_link_align", "link_data_i"): [("top", "link_data")],
    ("sl_link_align", "link_valid_i"): [("top", "link_valid")],
    ("sl_link_align", "tick_i"): [("sl_timing", "tick_o")],
    ("sl_link_align", "tcfg_i"): [("sl_timing", "tcfg_o")],
    ("sl_link_align", "rd_seq_i"): [("sl_timing", "rd_seq_o")],
    ("sl_link_align", "rd_xrec_i"): [("sl_timing", "rd_xrec_o")],
    ("sl_link_align", "sync_hist_i"): [("sl_timing", "sync_hist_o")],
    ("sl_link_align", "link_reset_i"): [("sl_timing", "link_reset_o")],
    ("sl_link_align", "lane_enable_i"): [("sl_slow_ctrl", "lane_enable_o")],
    ("sl_link_align", "lane_realign_i"): [("sl_slow_ctrl", "lane_realign_o")],
    ("sl_unpack_norm", "rst_ni"): [("sl_rst_gen", "rst_no")],
    ("sl_unpack_norm", "aligned_i"): [("sl_link_align", "aligned_o")],
    ("sl_unpack_norm", "tick_i"): [("sl_timing", "tick_o")],
    ("sl_unpack_norm", "fcfg_i"): [("sl_slow_ctrl", "fcfg_o")],
    ("sl_unpack_norm", "cfg_switch_i"): [("sl_timing", "cfg_switch_o")],
    ("sl_mac_array", "rst_ni"): [("sl_rst_gen", "rst_no")],
    ("sl_mac_array", "rst_vote_ni"): [("sl_rst_gen", "rst_vote_no")],
    ("sl_mac_array", "features_i"): [("sl_unpack_norm", "features_o")],
    ("sl_mac_array", "tick_i"): [("sl_timing", "tick_o")],
    ("sl_mac_array", "slot_i"): [("sl_timing", "slot_o")],
    ("sl_mac_array", "cfg_switch_i"): [("sl_timing", "cfg_switch_o")],
    ("sl_mac_array", "fcfg_i"): [("sl_slow_ctrl", "fcfg_o")],
    ("sl_mac_array", "wbus_i"): [("sl_weight_store", "wbus_o")],
    ("sl_weight_store", "rst_ni"): [("sl_rst_gen", "rst_no")],
    ("sl_weight_store", "rst_vote_ni"): [("sl_rst_gen", "rst_vote_no")],
    ("sl_weight_store", "tick_i"): [("sl_timing", "tick_o")],
    ("sl_weight_store", "repair_i"): [("sl_mac_array", "repair_o")],
    ("sl_weight_store", "store_cmd_i"): [("sl_timing", "store_cmd_o")],
    ("sl_weight_store", "wreq_i"): [("sl_slow_ctrl", "wreq_o")],
    ("sl_frame_builder", "rst_ni"): [("sl_rst_gen", "rst_no")],
    ("sl_frame_builder", "rst_vote_ni"): [("sl_rst_gen", "rst_vote_no")],
    ("sl_frame_builder", "acc_i"): [("sl_mac_array", "acc_o")],
    ("sl_frame_builder", "tick_i"): [("sl_timing", "tick_o")],
    ("sl_frame_builder", "tcfg_i"): [("sl_timing", "tcfg_o")],
    ("sl_frame_builder", "wr_seq_i"): [("sl_timing", "wr_seq_o")],
    ("sl_frame_builder", "out_seq_i"): [("sl_timing", "out_seq_o")],
    ("sl_frame_builder", "out_xrec_i"): [("sl_timing", "out_xrec_o")],
    ("sl_frame_builder", "out_warm_i"): [("sl_timing", "out_warm_o")],
    ("sl_frame_builder", "cfg_switch_i"): [("sl_timing", "cfg_switch_o")],
    ("sl_frame_builder", "fcfg_i"): [("sl_slow_ctrl", "fcfg_o")],
    ("sl_slow_ctrl", "rst_ni"): [("sl_rst_gen", "rst_no")],
    ("sl_slow_ctrl", "rst_vote_ni"): [("sl_rst_gen", "rst_vote_no")],
    ("sl_slow_ctrl", "scl_i"): [("top", "scl_i")],
    ("sl_slow_ctrl", "sda_i"): [("top", "sda_i")],
    ("sl_slow_ctrl", "i2c_addr_i"): [("top", "i2c_addr")],
    ("sl_slow_ctrl", "evt_i"): [(unit, "evt_o") for unit in UNITS],
    ("sl_slow_ctrl", "lane_status_i"): [("sl_link_align", "lane_status_o")],
    ("sl_slow_ctrl", "commit_i"): [("sl_timing", "commit_o")],
    ("sl_slow_ctrl", "pending_i"): [("sl_timing", "pending_o")],
    ("sl_slow_ctrl", "commit_err_i"): [("sl_timing", "commit_err_o")],
    ("sl_slow_ctrl", "loaded_i"): [("sl_timing", "loaded_o")],
    ("sl_slow_ctrl", "set_id_i"): [("sl_timing", "set_id_o")],
    ("sl_slow_ctrl", "running_i"): [("sl_timing", "running_o")],
    ("sl_slow_ctrl", "bx_i"): [("sl_timing", "bx_o")],
    ("sl_slow_ctrl", "orbit_i"): [("sl_timing", "orbit_o")],
    ("sl_slow_ctrl", "tcfg_i"): [("sl_timing", "tcfg_o")],
    ("sl_slow_ctrl", "store_sts_i"): [("sl_weight_store", "store_sts_o")],
    ("sl_slow_ctrl", "wrsp_i"): [("sl_weight_store", "wrsp_o")],
}

TOP_OUTPUTS = {
    ("sl_frame_builder", "out_data_o"): "out_data",
    ("sl_frame_builder", "out_strobe_o"): "out_strobe",
    ("sl_slow_ctrl", "sda_oe_o"): "sda_oe",
}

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
    parser.add_argument("--ports", required=True, help="folder of <unit>.ports.tsv")
    parser.add_argument("--sdc", required=True)
    args = parser.parse_args()

    folder = pathlib.Path(args.ports)
    ports = {}
    for unit in UNITS + ["sl_rst_gen"]:
        path = folder / f"{unit}.ports.tsv"
        if not path.exists():
            sys.exit(f"port_budget: missing {path}")
        ports.update(read_ports(path))

    through = [f"{unit}.{name}" for (unit, name), row in ports.items() if row["through_slack"] != "none"]
    if through:
        sys.exit("port_budget: combinational port-to-port paths at " + " ".join(sorted(through)))

    def measured(unit, name):
        key = (unit, name)
        if key not in ports:
            sys.exit(f"port_budget: no timing for {unit}.{name}")
        return ports[key]

    # Driver view: latest and earliest arrival at the port from its registers.
    def driver_delays(unit, name):
        row = measured(unit, name)
        setup = slack(row, "setup_slack")
        hold = slack(row, "hold_slack")
        if setup is None or hold is None:
            sys.exit(f"port_budget: {unit}.{name} is not driven by a register")
        return PERIOD - setup, hold

    # Receiver view: port-to-register time including setup, and hold margin.
    def receiver_delays(unit, name):
        row = measured(unit, name)
        setup = slack(row, "setup_slack")
        hold = slack(row, "hold_slack")
        return (0.0 if setup is None else PERIOD - setup), (0.0 if hold is None else hold)

    rows = []
    sums = []
    for (unit, name), drivers in SOURCES.items():
        if drivers[0][0] == "top":
            rows.append((unit, name, "in", TOP_MAX, 0, f"pin {drivers[0][1]}, 30% of the period"))
            continue
        late = []
        early = []
        for driver, port in drivers:
            arrival, earliest = driver_delays(driver, port)
            late.append(arrival)
            early.append(earliest)
        extra = EVT_OR_PS if name == "evt_i" else 0
        max_in = math.ceil(max(late) + extra)
        min_in = math.floor(min(early))
        source = " ".join(f"{d}.{p}" for d, p in drivers) if len(drivers) < 3 else "evt_o of every unit"
        if extra:
            source += f" through the OR in sl_top (+{extra})"
        rows.append((unit, name, "in", max_in, min_in, source))
        receive, _ = receiver_delays(unit, name)
        for driver, port in drivers:
            sums.append((f"{driver}.{port} -> {unit}.{name}", max_in + math.ceil(receive)))

    outputs = {}
    for (unit, name), drivers in SOURCES.items():
        for driver, port in drivers:
            if driver in UNITS:
                outputs.setdefault((driver, port), []).append((unit, name))
    for unit in UNITS:
        for (driver, port), receivers in sorted(outputs.items()):
            if driver != unit:
                continue
            late = []
            margin = []
            for receiver, name in receivers:
                receive, hold = receiver_delays(receiver, name)
                late.append(receive + (EVT_OR_PS if name == "evt_i" else 0))
                margin.append(hold)
            max_out = math.ceil(max(late))
            min_out = math.floor(min(0.0, min(margin)))
            source = " ".join(f"{r}.{n}" for r, n in receivers)
            rows.append((driver, port, "out", max_out, min_out, source))
            arrival, _ = driver_delays(driver, port)
            sums.append((f"{driver}.{port} -> {source}", math.ceil(arrival) + max_out))
    for (unit, name), pin in TOP_OUTPUTS.items():
        rows.append((unit, name, "out", TOP_MAX, 0, f"pin {pin}, 30% of the period"))

    over = [(path, total) for path, total in sums if total > PERIOD]
    for path, total in over:
        print(f"port_budget: {path} needs {total} ps, more than {PERIOD} ps", file=sys.stderr)

    rows.sort(key=lambda row: (UNITS.index(row[0]), row[2], row[1]))
    width = max(len(row[1]) for row in rows)
    lines = [
        "# Generated by syn/pnr/port_budget.py from the port timing of the full-size",
        "# synthesized units (syn/pnr/port_timing.tcl, ideal clocks, no wires).",
        "",
        f"set clk_period {PERIOD}",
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
        "# unit, port, direction, max and min delay in ps, driver or receivers",
        "set port_budget {",
    ]
    for unit, name, direction, max_delay, min_delay, source in rows:
        lines.append(f"  {{{unit:<16} {name:<{width}} {direction:<3} {max_delay:>4} {min_delay:>4}  \"{source}\"}}")
    lines.append("}")
    text = "\n".join(lines) + "\n" + SDC_BODY
    pathlib.Path(args.sdc).write_text(text)
    print(f"port_budget: {len(rows)} port groups, {len(sums)} unit-to-unit paths, worst sum "
          f"{max(total for _, total in sums)} ps of {PERIOD} ps")
    if over:
        sys.exit(1)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# =============================================================================
# pnr_table.py : table of the unit layout results
# =============================================================================

import argparse
import glob
import os
import re
import sys

CORNERS = ("WC", "BC")

SIGNOFF_LINE = re.compile(
    r"^(?:(setup_slack|hold_slack) (WC|BC) (-?[0-9]+\.[0-9]+)"
    r"|(clock_latency) (WC|BC) (-?[0-9]+\.[0-9]+) (-?[0-9]+\.[0-9]+)"
    r"|(cells|unrouted_nets) ([0-9]+)"
    r"|(cell_area|core_area|utilization) ([0-9]+\.[0-9]+))$"
)

# Router DRC report: one header line per violation, then its sources and box
DRC_HEADER = re.compile(r"^violation type: \S.*$")
DRC_DETAIL = re.compile(r"^\s+(srcs:.*|bbox = .*|cutspacing.*|congestion.*)$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as handle:
        return handle.read().splitlines()


# -----------------------------------------------------------------------------
# Readers
# -----------------------------------------------------------------------------
def read_signoff(path):
    figures = {}
    for number, line in enumerate(read_lines(path), 1):
        match = SIGNOFF_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if match.group(1):
            figures[(match.group(1), match.group(2))] = float(match.group(3))
        elif match.group(4):
            figures[(match.group(4), match.group(5))] = (float(match.group(6)), float(match.group(7)))
        elif match.group(8):
            figures[match.group(8)] = int(match.group(9))
        else:
            figures[match.group(10)] = float(match.group(11))
    kinds = ("setup_slack", "hold_slack", "clock_latency")
    needed = [(kind, corner) for corner in CORNERS for kind in kinds]
    needed += ["cells", "cell_area", "core_area", "utilization", "unrouted_nets"]
    for key in needed:
        if key not in figures:
            name = " ".join(key) if isinstance(key, tuple) else key
            raise ReportError(f"{path}: no {name} line")
    return figures


def read_drc(path):
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        if DRC_HEADER.match(line):
            count += 1
        elif not DRC_DETAIL.match(line) and line.strip():
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    return count


def read_seconds(path):
    lines = read_lines(path)
    if len(lines) != 1 or not lines[0].isdigit():
        raise ReportError(f"{path}: cannot parse the run time")
    return int(lines[0])


# The repair names its hold buffers holdN and the flow's port buffers inputN. A
# hold buffer is at a port when the way back from its input passes only such
# buffers before it reaches an input port.
NETLIST_PORT = re.compile(r"^\s*input\s+(?:\[[0-9]+:[0-9]+\]\s+)?([^;]+);", re.M)
NETLIST_CELL = re.compile(r"^\s*(\S+)\s+(\S+)\s*\((.*?)\);", re.M | re.S)
NETLIST_PIN = re.compile(r"\.(\w+)\(([^()]*)\)")


def net_name(net):
    return re.sub(r"\[[0-9]+\]$", "", net.strip().lstrip("\\").strip())


def read_hold_buffers(path):
    text = "\n".join(read_lines(path))
    ports = {net_name(name) for match in NETLIST_PORT.finditer(text) for name in match.group(1).split(",")}
    if not ports:
        raise ReportError(f"{path}: no input ports")
    inputs = {}
    driver = {}
    for _cell, name, connections in NETLIST_CELL.findall(text):
        pins = dict(NETLIST_PIN.findall(connections))
        if re.match(r"^(hold|input)[0-9]+$", name):
            if "A" not in pins or "Y" not in pins:
                raise ReportError(f"{path}: buffer {name} without A and Y")
            inputs[name] = pins["A"].strip()
            driver[pins["Y"].strip()] = name
    holds = [name for name in inputs if name.startswith("hold")]
    at_ports = 0
    for name in holds:
        net = inputs[name]
        while net in driver:
            net = inputs[driver[net]]
        at_ports += net_name(net) in ports
    return len(holds), at_ports


def read_parameters(path):
    lines = read_lines(path)
    if len(lines) != 1 or not lines[0].strip():
        raise ReportError(f"{path}: cannot parse the parameters")
    return lines[0].strip()


def read_unit(build, unit):
    folder = os.path.join(build, f"pnr-{unit}")
    bases = glob.glob(os.path.join(folder, "reports", "*", "*", "base"))
    if len(bases) != 1:
        raise ReportError(f"{folder}: no single report folder")
    base = bases[0]
    read_lines(os.path.join(base, "6_finish.rpt"))
    figures = read_signoff(os.path.join(base, "6_kkp_signoff.rpt"))
    figures["drc"] = read_drc(os.path.join(base, "5_route_drc.rpt"))
    netlists = glob.glob(os.path.join(folder, "results", "*", "*", "base", "6_final.v"))
    if len(netlists) != 1:
        raise ReportError(f"{folder}: no single routed netlist")
    figures["holds"], figures["holds_at_ports"] = read_hold_buffers(netlists[0])
    figures["seconds"] = read_seconds(os.path.join(folder, "seconds"))
    figures["parameters"] = read_parameters(os.path.join(folder, "parameters"))
    return figures


def verdict(figures):
    faults = []
    for corner in CORNERS:
        if figures[("setup_slack", corner)] < 0:
            faults.append(f"setup {corner}")
        if figures[("hold_slack", corner)] < 0:
            faults.append(f"hold {corner}")
    if figures["drc"]:
        faults.append("DRC")
    if figures["unrouted_nets"]:
        faults.append("unrouted")
    return "met" if not faults else "MISSED " + ",".join(faults)


def latency(figures, corner):
    early, late = figures[("clock_latency", corner)]
    return f"{early:.0f}-{late:.0f}"


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true", help="fail where a unit misses")
    parser.add_argument("build")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = (
        f"{'Unit':<14} {'Parameters':<25} {'Cells':>8} {'Area um2':>10} {'Util':>5} "
        f"{'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8} "
        f"{'Tree WC':>9} {'Tree BC':>9} {'Hold':>6} {'At ports':>8} "
        f"{'DRC':>5} {'Unrouted':>8} {'Time s':>7}  Result"
    )
    print("Layout of the units; slacks and clock tree latency in ps, at 3000 ps")
    print(header)
    print("-" * len(header))

    failed = False
    missed = False
    for unit in args.units:
        try:
            figures = read_unit(args.build, unit)
        except ReportError as error:
            print(f"{unit:<14} FAILED: {error}")
            failed = True
            continue
        result = verdict(figures)
        missed |= result != "met"
        print(
            f"{unit:<14} {figures['parameters']:<25} {figures['cells']:>8,} "
            f"{figures['cell_area']:>10,.0f} {figures['utilization']:>4.0f}% "
            f"{figures[('setup_slack', 'WC')]:>9.0f} {figures[('hold_slack', 'WC')]:>8.0f} "
            f"{figures[('setup_slack', 'BC')]:>9.0f} {figures[('hold_slack', 'BC')]:>8.0f} "
            f"{latency(figures, 'WC'):>9} {latency(figures, 'BC'):>9} "
            f"{figures['holds']:>6,} {figures['holds_at_ports']:>8,} "
            f"{figures['drc']:>5} {figures['unrouted_nets']:>8} {figures['seconds']:>7}  {result}"
        )

    if failed or (args.check and missed):
        sys.exit(1)


if __name__ == "__main__":
    main()

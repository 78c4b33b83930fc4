#!/usr/bin/env python3
"""Layout report check"""

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

# Clock periods of the requirements and of the GMII receive clock, in picoseconds
CLOCK_PERIODS = {"clk": 3200.0, "pclk": 10000.0, "gmii_rx_clk": 8000.0}

SECTIONS = ("clocks", "nets", "cells", "setup WC", "hold BC", "constraints")

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?(?:[eE][-+]?[0-9]+)?"


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def check_drc(path):
    """Count the router's violations, by rule and layer."""
    violations = Counter()
    rule = None
    for number, line in enumerate(read_lines(path), 1):
        text = line.strip()
        if not text:
            continue
        match = re.fullmatch(r"violation type: (.+)", text)
        if match:
            rule = match.group(1)
            continue
        match = re.fullmatch(r"bbox = \( *(\S+), *(\S+) *\) - \( *(\S+), *(\S+) *\) on Layer (\S+)", text)
        if match and rule is not None:
            violations[(rule, match.group(5))] += 1
            rule = None
            continue
        if rule is not None and re.match(r"(srcs|comment|congestion information):", text):
            continue
        raise ReportError(f"{path.name}:{number}: unparsed line: {line}")
    if rule is not None:
        raise ReportError(f"{path.name}: violation '{rule}' has no location")
    return violations


def check_antennas(path):
    """Count the lines of the antenna report, which is empty when nothing is found."""
    return len([line for line in read_lines(path) if line.strip()])


def check_wiring(path):
    lines = [line for line in read_lines(path) if line.strip()]
    if len(lines) != 1:
        raise ReportError(f"{path.name}: expected one line, found {len(lines)}")
    match = re.fullmatch(r"wiring_faults ([0-9]+)", lines[0].strip())
    if not match:
        raise ReportError(f"{path.name}:1: unparsed line: {lines[0]}")
    return int(match.group(1))


def parse_figures(path):
    """Split the final figures into their sections and parse each line."""
    sections = {}
    current = None
    for number, line in enumerate(read_lines(path), 1):
        text = line.strip()
        if not text:
            continue
        match = re.fullmatch(r"== (.+)", text)
        if match:
            current = match.group(1)
            if current in sections:
                raise ReportError(f"{path.name}:{number}: section '{current}' given twice")
            sections[current] = []
            continue
        if current is None:
            raise ReportError(f"{path.name}:{number}: line outside a section: {line}")
        sections[current].append((number, text))
    return sections


def parse_clocks(name, lines):
    time_unit = None
    unclocked = None
    clocks = {}
    sources = {}
    clock_ports = []
    for number, text in lines:
        if match := re.fullmatch(rf"time_unit ({NUMBER})", text):
            time_unit = float(match.group(1))
        elif match := re.fullmatch(rf"clock (\S+) ({NUMBER})", text):
            clocks[match.group(1)] = float(match.group(2))
            sources[match.group(1)] = []
        elif (match := re.fullmatch(r"clock_source (\S+) (\S+)", text)) and match.group(1) in sources:
            sources[match.group(1)].append(match.group(2))
        elif match := re.fullmatch(r"clock_port (\S+)", text):
            clock_ports.append(match.group(1))
        elif match := re.fullmatch(r"unclocked_clock_pins ([0-9]+)", text):
            unclocked = int(match.group(1))
        else:
            raise ReportError(f"{name}:{number}: unparsed line: {text}")
    if time_unit is None:
        raise ReportError(f"{name}: no time unit")
    if unclocked is None:
        raise ReportError(f"{name}: no count of unclocked clock pins")
    return time_unit, clocks, sources, clock_ports, unclocked


def parse_counts(name, lines, keys, areas=()):
    counts = {}
    for number, text in lines:
        if (match := re.fullmatch(r"(\S+) ([0-9]+)", text)) and match.group(1) in keys:
            counts[match.group(1)] = int(match.group(2))
        elif (match := re.fullmatch(rf"(\S+) ({NUMBER})", text)) and match.group(1) in areas:
            counts[match.group(1)] = float(match.group(2))
        else:
            raise ReportError(f"{name}:{number}: unparsed line: {text}")
    for key in keys + areas:
        if key not in counts:
            raise ReportError(f"{name}: no {key}")
    return counts


def parse_slack(name, lines):
    """Read the worst slack of every path group."""
    slack = {}
    header = False
    for number, text in lines:
        if re.fullmatch(r"Group\s+Slack", text):
            header = True
        elif re.fullmatch(r"-+", text) and header:
            continue
        elif (match := re.fullmatch(rf"(.+?)\s+({NUMBER})", text)) and header:
            slack[match.group(1)] = float(match.group(2))
        else:
            raise ReportError(f"{name}:{number}: unparsed line: {text}")
    if not slack:
        raise ReportError(f"{name}: no path group")
    return slack


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=Path, help="reports folder of one finished layout")
    args = parser.parse_args()
    reports = args.reports
    print(f"[check] reading {reports}")
    failures = []

    try:
        # Read the router's DRC, the wiring check and the final figures
        drc = check_drc(reports / "5_route_drc.rpt")
        antenna_lines = check_antennas(reports / "drt_antennas.log")
        wiring = check_wiring(reports / "6_wiring.rpt")
        figures_path = reports / "6_figures.rpt"
        sections = parse_figures(figures_path)
        for section in SECTIONS:
            if section not in sections:
                raise ReportError(f"{figures_path.name}: missing section '{section}'")
        extra = sorted(set(sections) - set(SECTIONS))
        if extra:
            raise ReportError(f"{figures_path.name}: unexpected sections {extra}")
        time_unit, clocks, sources, clock_ports, unclocked = parse_clocks(figures_path.name, sections["clocks"])
        nets = parse_counts(figures_path.name, sections["nets"], ("nets_to_route", "nets_without_wire"))
        cells = parse_counts(figures_path.name, sections["cells"], ("cells", "macros"), ("cell_area_um2", "macro_area_um2"))
        setup = parse_slack(figures_path.name, sections["setup WC"])
        hold = parse_slack(figures_path.name, sections["hold BC"])
        constraint_warnings = [text for _, text in sections["constraints"]]
    except ReportError as error:
        print(f"[check] FAIL: {error}")
        return 1

    # Print the figures, one a line
    print(f"cells {cells['cells']}")
    print(f"macros {cells['macros']}")
    print(f"cell_area_um2 {cells['cell_area_um2']:.1f}")
    print(f"macro_area_um2 {cells['macro_area_um2']:.1f}")
    print(f"router_drc_violations {sum(drc.values())}")
    for (rule, layer), count in sorted(drc.items()):
        print(f"router_drc {rule} {layer} {count}")
    print(f"antenna_report_lines {antenna_lines}")
    print(f"wiring_faults {wiring}")
    print(f"nets_to_route {nets['nets_to_route']}")
    print(f"nets_without_wire {nets['nets_without_wire']}")
    scale = time_unit / 1e-12
    for clock, period in sorted(clocks.items()):
        print(f"clock_period_ps {clock} {period * scale:.1f}")
        print(f"clock_source {clock} {' '.join(sources[clock]) or 'none'}")
    print(f"clock_tree_ports {' '.join(sorted(clock_ports)) or 'none'}")
    print(f"unclocked_clock_pins {unclocked}")
    for group, value in sorted(setup.items()):
        print(f"setup_slack_slow_ps {group.replace(' ', '_')} {value * scale:.2f}")
    for group, value in sorted(hold.items()):
        print(f"hold_slack_fast_ps {group.replace(' ', '_')} {value * scale:.2f}")
    print(f"constraint_warning_lines {len(constraint_warnings)}")
    for text in constraint_warnings:
        print(f"constraint_warning {text}")

    # Judge routing
    if drc:
        failures.append(f"{sum(drc.values())} router DRC violations")
    if antenna_lines:
        failures.append(f"antenna report has {antenna_lines} lines")
    if wiring:
        failures.append(f"{wiring} wiring faults")
    if nets["nets_to_route"] == 0:
        failures.append("no signal net to route")
    if nets["nets_without_wire"]:
        failures.append(f"{nets['nets_without_wire']} nets without wire")

    # Judge the clocks against the required periods
    if not clock_ports:
        failures.append("no port drives a clock tree")
    for port in clock_ports:
        if port not in clocks:
            failures.append(f"port {port} drives a clock tree but has no clock")
    for clock, period in clocks.items():
        if clock not in CLOCK_PERIODS:
            failures.append(f"unexpected clock {clock}")
        elif abs(period * scale - CLOCK_PERIODS[clock]) > 0.01:
            failures.append(f"clock {clock} at {period * scale:.1f} ps, not {CLOCK_PERIODS[clock]:.1f} ps")

    # Require each clock to come from one port of its own that drives a clock tree
    owners = Counter(port for ports in sources.values() for port in ports)
    for clock, ports in sorted(sources.items()):
        if len(ports) != 1:
            failures.append(f"clock {clock} has {len(ports)} sources, not one")
        for port in ports:
            if port not in clock_ports:
                failures.append(f"clock {clock} source {port} drives no clock tree")
            if owners[port] > 1:
                failures.append(f"clock {clock} shares its source {port} with another clock")
    if unclocked:
        failures.append(f"{unclocked} register clock pins have no clock")

    # Judge slack, every clock in both tables
    for clock in clocks:
        for title, table in (("setup", setup), ("hold", hold)):
            if clock not in table:
                failures.append(f"no {title} paths of clock {clock}")
    for title, table in (("setup at the slow corner", setup), ("hold at the fast corner", hold)):
        for group, value in table.items():
            if value < 0:
                failures.append(f"negative {title} slack in {group}: {value * scale:.2f} ps")

    # Judge the constraints, every endpoint timed and every port with both delays
    if constraint_warnings:
        failures.append(f"constraint check gave {len(constraint_warnings)} lines of warnings")

    if failures:
        for failure in failures:
            print(f"[check] FAIL: {failure}")
        return 1
    print("[check] PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

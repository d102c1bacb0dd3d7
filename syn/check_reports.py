#!/usr/bin/env python3
"""Check the routed block's reports: slack at every corner, routing, DRC and constraints."""

import argparse
import pathlib
import re
import sys

FIGURE_NAMES = {"cells", "macros", "cell_area_um2", "die_area_um2", "signal_nets", "unrouted_nets"}
SLACK_NAMES = {"worst_slack", "total_negative_slack"}
CHECKS = ("setup", "hold", "recovery", "removal")
ASYNC_CHECKS = ("recovery", "removal")
NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"

DRC_LINE_STARTS = ("violation type:", "srcs:", "bbox", "comment:", "congestion information")
DRC_COUNT = re.compile(r"Number of violations = (\d+)")

SDC_DELAY = re.compile(r"set_(input|output)_delay (" + NUMBER + r") -clock \[get_clocks \{(\w+)\}\]"
                       r"( -clock_fall)? -(min|max)( -add_delay)? \[get_ports \{([^}]+)\}\]$")
SDC_CLOCK = re.compile(r"create_clock -name (\w+) -period (" + NUMBER + r") \[get_ports \{(\w+)\}\]$")
SDC_RESET_PATH = re.compile(r"set_false_path -from \[get_ports \{rst_n\}\]$")
SDC_DESIGN = re.compile(r"current_design (\w+)$")
SDC_OTHER = re.compile(r"set_propagated_clock \[get_clocks \{\w+\}\]$")
# Only here is rst_n the asynchronous chip input, ahead of the reset synchronizer
ASYNC_RESET_DESIGNS = {"tbt_top"}
PORT_DECLARATION = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([\w\\\[\]]+)\s*;")


class Report:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, what):
        if ok:
            self.passed += 1
            print(f"PASS {what}")
        else:
            self.failed += 1
            print(f"FAIL {what}")
        return ok


def read_figures(path, corners, report):
    """Figures of the final report hook, or None where the file or a line can't be read."""
    if not report.check(path.is_file(), f"report {path.name} present"):
        return None
    figures = {}
    unparsed = []
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 4 and words[0] in SLACK_NAMES and words[1] in corners and words[2] in CHECKS \
                and re.fullmatch(NUMBER, words[3]):
            figures[tuple(words[:3])] = float(words[3])
        elif len(words) == 4 and words[0] == "checked_pins" and words[1] in corners \
                and words[2] in ASYNC_CHECKS and words[3].isdigit():
            figures[tuple(words[:3])] = int(words[3])
        elif len(words) == 2 and words[0] in FIGURE_NAMES and re.fullmatch(NUMBER, words[1]):
            figures[words[0]] = float(words[1])
        else:
            unparsed.append(line)
    report.check(not unparsed, f"every line of {path.name} parsed" + "".join(f"\n  {line}" for line in unparsed))
    needed = [(name, corner, check) for name in sorted(SLACK_NAMES) for corner in corners for check in CHECKS]
    needed += [("checked_pins", corner, check) for corner in corners for check in ASYNC_CHECKS]
    needed += sorted(FIGURE_NAMES)
    missing = [key for key in needed if key not in figures]
    if not report.check(not missing, f"every figure in {path.name}" + "".join(f"\n  missing {key}" for key in missing)):
        return None
    return figures


def check_timing(figures, corners, report):
    for corner in corners:
        for check in ASYNC_CHECKS:
            pins = figures[("checked_pins", corner, check)]
            report.check(pins > 0, f"{check} at corner {corner} checked on {pins} reset pins")
        for check in CHECKS:
            slack = figures[("worst_slack", corner, check)]
            total = figures[("total_negative_slack", corner, check)]
            report.check(slack >= 0.0 and total >= 0.0,
                         f"{check} at corner {corner}: worst slack {slack:.1f} ps, total negative {total:.1f} ps")


def check_routing(figures, report):
    signal = int(figures["signal_nets"])
    unrouted = int(figures["unrouted_nets"])
    report.check(signal > 0 and unrouted == 0, f"routing: {unrouted} of {signal} signal nets without wires")


def check_drc(drc_path, route_log, report):
    if report.check(drc_path.is_file(), f"report {drc_path.name} present"):
        violations = 0
        unparsed = []
        for line in drc_path.read_text().splitlines():
            text = line.strip()
            if not text:
                continue
            if text.startswith("violation type:"):
                violations += 1
            elif not text.startswith(DRC_LINE_STARTS):
                unparsed.append(line)
        report.check(not unparsed, f"every line of {drc_path.name} parsed" + "".join(f"\n  {line}" for line in unparsed[:10]))
        report.check(violations == 0, f"router DRC report: {violations} violations")
    if report.check(route_log.is_file(), f"log {route_log.name} present"):
        counts = DRC_COUNT.findall(route_log.read_text(errors="replace"))
        if report.check(bool(counts), f"violation count in {route_log.name}"):
            report.check(int(counts[-1]) == 0, f"router log: {counts[-1]} violations after the last pass")


def port_bits(netlist):
    """Port bits of the netlist's module, without the clock."""
    inputs, outputs = set(), set()
    with open(netlist, errors="replace") as stream:
        for line in stream:
            if line.startswith("endmodule"):
                break
            match = PORT_DECLARATION.match(line)
            if not match:
                continue
            direction, msb, lsb, name = match.groups()
            target = inputs if direction == "input" else outputs
            if msb is None:
                target.add(name)
            else:
                low, high = sorted((int(msb), int(lsb)))
                target.update(f"{name}[{bit}]" for bit in range(low, high + 1))
    return inputs, outputs


def check_constraints(sdc_path, netlist, period, report):
    if not (report.check(sdc_path.is_file(), f"constraints {sdc_path.name} present")
            and report.check(netlist.is_file(), f"netlist {netlist.name} present")):
        return
    text = re.sub(r"\\\n\s*", " ", sdc_path.read_text())
    clocks = {}
    delays = {}
    designs = []
    false_paths = 0
    unparsed = []
    for line in text.splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        if match := SDC_CLOCK.match(line):
            clocks[match.group(3)] = float(match.group(2))
        elif match := SDC_DELAY.match(line):
            delays.setdefault((match.group(1), match.group(7)), set()).add(match.group(5))
        elif match := SDC_DESIGN.match(line):
            designs.append(match.group(1))
        elif SDC_RESET_PATH.match(line):
            false_paths += 1
        elif not SDC_OTHER.match(line):
            unparsed.append(line)
    report.check(not unparsed, f"every line of {sdc_path.name} parsed" + "".join(f"\n  {line}" for line in unparsed[:10]))
    report.check(list(clocks.values()) == [period], f"one clock of {period:g} ps: {clocks}")
    if report.check(len(designs) == 1, f"one design named: {designs}"):
        expected = 1 if designs[0] in ASYNC_RESET_DESIGNS else 0
        report.check(false_paths == expected,
                     f"false paths from the reset input of {designs[0]}: {false_paths}, expected {expected}")
    inputs, outputs = port_bits(netlist)
    bits = [("input", bit) for bit in sorted(inputs - set(clocks))] + [("output", bit) for bit in sorted(outputs)]
    lacking = [f"{direction} {bit}" for direction, bit in bits if delays.get((direction, bit)) != {"min", "max"}]
    report.check(bits and not lacking, f"minimum and maximum delays on all {len(bits)} port bits"
                 + "".join(f"\n  lacking {bit}" for bit in lacking[:10]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", type=pathlib.Path, required=True)
    parser.add_argument("--results", type=pathlib.Path, required=True)
    parser.add_argument("--logs", type=pathlib.Path, required=True)
    parser.add_argument("--corners", nargs="+", required=True)
    parser.add_argument("--period", type=float, required=True)
    args = parser.parse_args()

    report = Report()
    figures = read_figures(args.reports / "signoff_figures.rpt", args.corners, report)
    if figures:
        check_timing(figures, args.corners, report)
        check_routing(figures, report)
        print(f"cells {int(figures['cells'])} (macros {int(figures['macros'])}), "
              f"cell area {figures['cell_area_um2']:.0f} um2, die area {figures['die_area_um2']:.0f} um2")
    check_drc(args.reports / "5_route_drc.rpt", args.logs / "5_2_route.log", report)
    check_constraints(args.results / "6_final.sdc", args.results / "6_final.v", args.period, report)

    print(f"{report.passed} passed, {report.failed} failed")
    return 1 if report.failed else 0


if __name__ == "__main__":
    sys.exit(main())

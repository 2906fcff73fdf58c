#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
DESIGN = "shk_top"
VARIANT = "base"
CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
PATH_KINDS = ("worst", "gate", "loop", "read", "enable", "reset", "write", "update")
HOLD_CLASSES = ("memory", "chain", "gated", "latch", "enable", "ungated", "other", "untimed")
PORT_CLASSES = ("memory", "other")
GATE_CELL = "sg13g2_lgcp_1"

# Releases 1.2 and 1.4, make pnr
RELEASE_CELLS = 128296
RELEASE_AREA = 1.89e6
PREVIOUS_CELLS = 96307
PREVIOUS_AREA = 1.598e6
AREA_AIM = 1.54e6

# The specification's clock, and the SDC that every exception of the layout must come from
CLOCK_PERIOD = 15.625
SOURCE_SDC = Path(__file__).resolve().parent.parent / "syn" / "shk.sdc"
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_disable_timing", "set_case_analysis", "set_clock_groups", "set_max_time_borrow",
              "set_sense", "set_clock_sense", "set_data_check")
CLOCK_PORTS = ("clk",)

# End points within this much of the repair's aim count for the hold margin.
NEAR_AIM = 0.1


class ReportError(Exception):
    pass


def read(path):
    try:
        return path.read_text()
    except OSError as error:
        raise ReportError(f"{path} cannot be read ({error.strerror})") from None


def parse_figures(text, path):
    """Read the figures written by the final report hook, one key a line."""
    figures = {"open_net": [], "paths": {}, "repair": {}, "latches": {}, "setup_check": []}
    for number, line in enumerate(text.splitlines(), 1):
        words = line.split()
        where = f"{path}:{number}"
        try:
            if not words:
                continue
            key = words[0]
            if key == "cells" and len(words) == 3:
                figures["cells"] = (int(words[1]), int(words[2]))
            elif key == "area" and len(words) == 6:
                figures["area"] = tuple(float(word) for word in words[1:])
            elif key == "nets" and len(words) == 3:
                figures["nets"] = (int(words[1]), int(words[2]))
            elif key == "open_net" and len(words) == 2:
                figures["open_net"].append(words[1])
            elif key == "erc" and len(words) == 4:
                figures["erc"] = tuple(int(word) for word in words[1:])
            elif key == "gates" and len(words) == 4:
                figures["gates"] = tuple(int(word) for word in words[1:])
            elif key == "latches" and len(words) == 3:
                figures["latches"][words[1]] = int(words[2])
            elif key == "write_registers" and len(words) == 2:
                figures["write_registers"] = int(words[1])
            elif key == "setup_checks" and len(words) == 2:
                figures["setup_checks"] = int(words[1])
            elif key == "setup_check" and len(words) > 1:
                figures["setup_check"].append(" ".join(words[1:]))
            elif key == "repair" and len(words) == 6 and words[1] in HOLD_CLASSES:
                figures["repair"][words[1]] = (int(words[2]), float(words[3]),
                                               int(words[4]), float(words[5]))
            elif key in PATH_KINDS and len(words) == 4 and words[3] == "none":
                check_path_key(words, where)
                figures["paths"][tuple(words[:3])] = None
            elif key in PATH_KINDS and len(words) == 7:
                check_path_key(words, where)
                figures["paths"][tuple(words[:3])] = {
                    # A slack that rounds to -0.000 is still negative.
                    "slack": -1e-9 if words[3].startswith("-") and float(words[3]) == 0
                    else float(words[3]),
                    "start": words[4],
                    "end": words[5],
                    "cells": [] if words[6] == "-" else words[6].split(","),
                }
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{where}: cannot read '{line}'") from None
    for key in ("cells", "area", "nets", "erc", "gates", "setup_checks", "write_registers"):
        if key not in figures:
            raise ReportError(f"{path} has no '{key}' line")
    for hold_class in HOLD_CLASSES:
        if hold_class not in figures["repair"]:
            raise ReportError(f"{path} has no 'repair {hold_class}' line")
    for kind, corner, check in expected_paths():
        if (kind, corner, check) not in figures["paths"]:
            raise ReportError(f"{path} has no '{kind} {corner} {check}' line")
    return figures


def check_path_key(words, where):
    if words[1] not in CORNERS or words[2] not in CHECKS:
        raise ValueError(where)


def expected_paths():
    for corner in CORNERS:
        for check in CHECKS:
            yield "worst", corner, check
            yield "gate", corner, check
            yield "loop", corner, check
            yield "read", corner, check
            yield "enable", corner, check
            yield "reset", corner, check
            yield "write", corner, check
            yield "update", corner, check


def parse_hold(text, path):
    """Hold slack by end point and corner, with the repair's aim."""
    slacks = {}
    aims = {}
    limit = None
    for number, line in enumerate(text.splitlines(), 1):
        words = line.split()
        try:
            if words[0] == "aim" and len(words) == 3 and words[1] in ("registers", "ports"):
                aims[words[1]] = float(words[2])
            elif words[0] == "limit" and len(words) == 2:
                limit = float(words[1])
            elif (words[0] == "hold" and len(words) == 5 and words[1] in CORNERS
                  and words[3] in HOLD_CLASSES):
                key = (words[1], words[4])
                slack = float(words[2])
                if key not in slacks or slack < slacks[key][0]:
                    slacks[key] = (slack, words[3])
            else:
                raise ValueError
        except (ValueError, IndexError):
            raise ReportError(f"{path}:{number}: cannot read '{line}'") from None
    if limit is None:
        raise ReportError(f"{path} has no 'limit' line")
    if not slacks:
        raise ReportError(f"{path} lists no end point")
    return aims, limit, slacks


def class_aim(aims, hold_class):
    return aims["ports" if hold_class in PORT_CLASSES else "registers"]


def hold_drift(estimate, routed):
    """Routed minus estimated hold slack of the end points near their aim,
    worst per corner and class. An end point that the routed list leaves out
    has at least the routed list's limit."""
    aims, _, estimated = estimate
    _, routed_limit, routed_slacks = routed
    drift = {}
    for (corner, endpoint), (slack, hold_class) in estimated.items():
        if slack >= class_aim(aims, hold_class) + NEAR_AIM:
            continue
        final = routed_slacks.get((corner, endpoint), (routed_limit, None))[0]
        difference = final - slack
        for key in ((corner, hold_class), (corner, "all")):
            count, worst, where = drift.get(key, (0, None, None))
            if worst is None or difference < worst:
                worst, where = difference, endpoint
            drift[key] = (count + 1, worst, where)
    return drift


def netlist_gates(path):
    """Clock gates in the netlist of synthesis, counted through its hierarchy."""
    own = {}
    children = {}
    module = None
    for line in read(path).splitlines():
        start = re.match(r"module (\S+?)\s*\(", line)
        if start:
            module = start.group(1)
            own[module] = 0
            children[module] = []
            continue
        instance = re.match(r"\s+(\S+)\s+\S+\s*\(", line)
        if module and instance:
            if instance.group(1) == GATE_CELL:
                own[module] += 1
            else:
                children[module].append(instance.group(1))

    def total(name):
        return own[name] + sum(total(child) for child in children[name] if child in own)

    if DESIGN not in own:
        raise ReportError(f"{path} has no module {DESIGN}")
    return total(DESIGN)


def router_violations(log_path, drc_path):
    """The violation count after the router's last iteration."""
    counts = re.findall(r"Number of violations = (\d+)", read(log_path))
    if not counts:
        raise ReportError(f"{log_path} gives no violation count of the router")
    count = int(counts[-1])
    if drc_path.exists():
        listed = len(re.findall(r"^\s*violation type:", read(drc_path), re.M))
        if listed != count:
            raise ReportError(
                f"{drc_path} lists {listed} violations, the router's log {count}")
    return count


def clock_period(text, path):
    """Period of clk in a written SDC."""
    found = re.findall(r"^create_clock -name clk -period ([\d.]+)", text, re.M)
    if len(found) != 1:
        raise ReportError(f"{path} does not create clk exactly once")
    return float(found[0])


def exception_counts(text):
    """Timing exceptions of an SDC by command."""
    return {name: len(re.findall(rf"^\s*{name}\b", text, re.M)) for name in EXCEPTIONS}


def unexplained_exceptions(text):
    """Exception lines of the source SDC whose block has no comment sentence above them."""
    lines = text.splitlines()
    missing = []
    for number, line in enumerate(lines):
        if not re.match(rf"\s*({'|'.join(EXCEPTIONS)})\b", line):
            continue
        above = number - 1
        while above >= 0 and lines[above].strip() and not lines[above].lstrip().startswith("#"):
            above -= 1
        comment = []
        while above >= 0 and lines[above].lstrip().startswith("#"):
            comment.insert(0, lines[above].lstrip("# ").strip())
            above -= 1
        if not re.search(r"\w\.(\s|$)", " ".join(comment)):
            missing.append(f"{SOURCE_SDC.name}:{number + 1}")
    return missing


def ports_without_delays(sdc_text, netlist_text):
    """Ports of the routed top, but the clock, without a min and a max delay on both edges."""
    sdc_text = re.sub(r"\\\n\s*", " ", sdc_text)
    delays = {}
    pattern = (r"^set_(input|output)_delay\s+\S+\s+-clock \[get_clocks \{\w+\}\]((?:\s+-\w+)*)"
               r"\s+\[get_ports \{([^}]+)\}\]")
    for kind, flags, port in re.findall(pattern, sdc_text, re.M):
        flags = flags.split()
        for side in ("-min", "-max"):
            if side in flags or not {"-min", "-max"} & set(flags):
                for edge in ("-rise", "-fall"):
                    if edge in flags or not {"-rise", "-fall"} & set(flags):
                        delays.setdefault(port, set()).add((kind, side, edge))
    top = re.search(rf"^module {DESIGN}\s*\((.*?)^endmodule", netlist_text, re.M | re.S)
    if not top:
        raise ReportError(f"the routed netlist has no module {DESIGN}")
    ports = []
    for kind, high, low, name in re.findall(
            r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", top.group(1), re.M):
        bits = range(min(int(high), int(low)), max(int(high), int(low)) + 1) if high else [None]
        ports += [(kind, name if bit is None else f"{name}[{bit}]") for bit in bits]
    if not ports:
        raise ReportError("the routed netlist declares no ports")
    need = {(side, edge) for side in ("-min", "-max") for edge in ("-rise", "-fall")}
    timed = [(kind, name) for kind, name in ports if name not in CLOCK_PORTS]
    return [name for kind, name in timed if
            {(side, edge) for k, side, edge in delays.get(name, ()) if k == kind} != need], len(timed)


def wiring_faults(path):
    """Faults of the wiring check of the routed design."""
    found = re.findall(r"^wiring (\d+)$", read(path), re.M)
    if len(found) != 1:
        raise ReportError(f"{path} gives no wiring count")
    return int(found[0])


def latch_borrow(text):
    """Borrowed time of each latch path, as corner, actual and largest borrow."""
    borrows = []
    for block in re.split(r"^Startpoint:", text, flags=re.M)[1:]:
        corner = re.search(r"^Corner: (\w+)$", block, re.M)
        actual = re.search(r"^actual time borrow\s+(-?\d+\.\d+)$", block, re.M)
        largest = re.search(r"^max time borrow\s+(-?\d+\.\d+)$", block, re.M)
        if corner and actual and largest:
            borrows.append((corner.group(1), float(actual.group(1)), float(largest.group(1))))
    return borrows


def path_line(label, path):
    if path is None:
        return f"  {label:<28} no timed path"
    cells = path["cells"]
    shown = ", ".join(cells[:6]) + (", ..." if len(cells) > 6 else "")
    return (f"  {label:<28} {path['slack']:8.3f} ns  {path['start']} to {path['end']}"
            f" ({len(cells)} cells: {shown})")


def main():
    parser = argparse.ArgumentParser(description="Print the figures of a finished layout")
    parser.add_argument("work", type=Path, help="work folder of the layout flow")
    args = parser.parse_args()
    tail = Path(PLATFORM, DESIGN, VARIANT)
    reports = args.work / "reports" / tail
    logs = args.work / "logs" / tail
    results = args.work / "results" / tail

    try:
        figures_path = reports / "6_layout.rpt"
        figures = parse_figures(read(figures_path), figures_path)
        violations = router_violations(logs / "5_2_route.log", reports / "5_route_drc.rpt")
        netlist = results / "6_final.v"
        if not netlist.is_file() or netlist.stat().st_size == 0:
            raise ReportError(f"{netlist} was not written")
        synthesized_gates = netlist_gates(results / "1_2_yosys.v")
        estimate_path = reports / "4_hold_estimate.rpt"
        routed_path = reports / "6_hold_routed.rpt"
        estimate = parse_hold(read(estimate_path), estimate_path)
        for kind in ("registers", "ports"):
            if kind not in estimate[0]:
                raise ReportError(f"{estimate_path} has no 'aim {kind}' line")
        aims = estimate[0]
        borrows = latch_borrow(read(reports / "6_latch_paths.rpt"))
        drift = hold_drift(estimate, parse_hold(read(routed_path), routed_path))
        final_sdc_path = results / "6_final.sdc"
        final_sdc = read(final_sdc_path)
        period = clock_period(final_sdc, final_sdc_path)
        source_sdc = read(SOURCE_SDC)
        source_exceptions = exception_counts(source_sdc)
        final_exceptions = exception_counts(final_sdc)
        unexplained = unexplained_exceptions(source_sdc)
        wiring = wiring_faults(reports / "6_wiring.rpt")
        undelayed, port_count = ports_without_delays(final_sdc, read(netlist))
    except ReportError as error:
        print(f"pnr: {error}")
        return 1

    logic_cells, physical_cells = figures["cells"]
    cell_area, core_area, die_width, die_height, utilization = figures["area"]
    signal_nets, routed_nets = figures["nets"]
    slew, capacitance, fanout = figures["erc"]
    paths = figures["paths"]
    gates, gated_registers, gated_latches = figures["gates"]
    latches = sum(figures["latches"].values())
    latch_cells = ", ".join(f"{count} {master}" for master, count in sorted(figures["latches"].items()))
    repair = figures["repair"]
    delays = sum(repair[name][0] for name in HOLD_CLASSES)
    delay_area = sum(repair[name][1] for name in HOLD_CLASSES)
    buffers = sum(repair[name][2] for name in HOLD_CLASSES)
    buffer_area = sum(repair[name][3] for name in HOLD_CLASSES)

    lines = [
        f"cells            {logic_cells} logic cells, {physical_cells} fill and decap cells",
        f"area             {cell_area:.1f} um2 of logic cells, core {core_area:.1f} um2,"
        f" die {die_width:.1f} x {die_height:.1f} um",
        f"release 1.2      {RELEASE_CELLS} cells and {RELEASE_AREA / 1e6:.2f} mm2:"
        f" {100 * (logic_cells / RELEASE_CELLS - 1):+.1f} % cells,"
        f" {100 * (cell_area / RELEASE_AREA - 1):+.1f} % area"
        f" (aim at most {AREA_AIM / 1e6:.2f} mm2)",
        f"release 1.4      {PREVIOUS_CELLS} cells and {PREVIOUS_AREA / 1e6:.3f} mm2:"
        f" {100 * (logic_cells / PREVIOUS_CELLS - 1):+.1f} % cells,"
        f" {100 * (cell_area / PREVIOUS_AREA - 1):+.1f} % area",
        f"utilization      {utilization:.1f} % of the core",
        f"clock gates      {gates} {GATE_CELL} (synthesis wrote {synthesized_gates}),"
        f" {gated_registers} registers and {gated_latches} latches behind them",
        f"latches          {latches} ({latch_cells or 'none'})",
        f"hold repair      {delays} delay cells ({delay_area:.1f} um2),"
        f" {buffers} hold buffers ({buffer_area:.1f} um2)",
        "  by end point class   delay cells         um2   buffers       um2",
    ]
    for name in HOLD_CLASSES:
        count, area, buffer_count, buffer_cell_area = repair[name]
        lines.append(f"  {name:<20} {count:11d} {area:11.1f} {buffer_count:9d} {buffer_cell_area:9.1f}")
    lines += [
        f"hold drift       routed minus estimated slack of the end points within"
        f" {NEAR_AIM:.2f} ns of their aim",
        f"                 (registers {aims['registers']:.3f} ns, ports {aims['ports']:.3f} ns)",
    ]
    for corner in CORNERS:
        if (corner, "all") not in drift:
            lines.append(f"  {corner} no end point near the aim")
        for name in ("all",) + HOLD_CLASSES:
            if (corner, name) not in drift:
                continue
            count, worst, where = drift[(corner, name)]
            lines.append(f"  {corner} {name:<16} {count:6d} end points, worst {worst:+.3f} ns at {where}")
    lines += [
        f"clock            clk {period:.3f} ns",
        f"port delays      {port_count - len(undelayed)} of {port_count} ports but"
        f" {', '.join(CLOCK_PORTS)} with a min and a max delay",
        "exceptions       " + ", ".join(f"{count} {name}" for name, count in final_exceptions.items()
                                        if count) + f" (the SDC: {sum(source_exceptions.values())})",
        f"routed nets      {routed_nets} of {signal_nets}, {wiring} wiring faults",
        f"router DRC       {violations} violations",
        f"library limits   {slew} slew, {capacitance} capacitance, {fanout} fanout violations",
        "worst slack",
    ]
    for corner in CORNERS:
        for check in CHECKS:
            lines.append(path_line(f"{corner} {check}", paths[("worst", corner, check)]))
    lines.append("clock gate enables")
    for corner in CORNERS:
        for check in CHECKS:
            lines.append(path_line(f"{corner} {check}", paths[("gate", corner, check)]))
    for kind, name in (("read", "read data (from i_mem_rdata)"),
                       ("enable", "memory enables (to o_mem_ce and o_mem_we)"),
                       ("loop", "read data to enables (none expected)")):
        lines.append(name)
        for corner in CORNERS:
            for check in CHECKS:
                lines.append(path_line(f"{corner} {check}", paths[(kind, corner, check)]))
    lines.append("reset (i_rst_n to the registers)")
    for corner in CORNERS:
        for check in CHECKS:
            lines.append(path_line(f"{corner} {check}", paths[("reset", corner, check)]))
    lines.append("latch arrays: write register into the open latches (zero setup slack where"
                 " a latch borrows)")
    for corner in CORNERS:
        for check in CHECKS:
            lines.append(path_line(f"{corner} {check}", paths[("write", corner, check)]))
    for corner in CORNERS:
        found = [(actual, largest) for name, actual, largest in borrows if name == corner]
        if found:
            actual, largest = max(found)
            lines.append(f"  {corner} borrow                  {actual:8.3f} ns of at most {largest:.3f} ns")
        else:
            lines.append(f"  {corner} borrow                  none, the data arrives before the latch opens")
    lines.append(f"latch arrays: read through the latches into the {figures['write_registers']}"
                 " write registers, with the borrowed time")
    for corner in CORNERS:
        for check in CHECKS:
            lines.append(path_line(f"{corner} {check}", paths[("update", corner, check)]))
    lines.append(f"timer checks     {figures['setup_checks']} warnings of check_setup")
    for warning in figures["setup_check"]:
        lines.append(f"  {warning}")
    print("\n".join(lines))

    failures = []
    if abs(period - CLOCK_PERIOD) > 1e-6:
        failures.append(f"clk runs at {period:.3f} ns, not the specification's {CLOCK_PERIOD} ns")
    for name in EXCEPTIONS:
        if final_exceptions[name] != source_exceptions[name]:
            failures.append(f"the layout's SDC holds {final_exceptions[name]} {name}, the SDC"
                            f" {source_exceptions[name]}")
    if undelayed:
        failures.append(f"{len(undelayed)} ports lack a min or a max delay, such as"
                        f" {', '.join(undelayed[:5])}")
    for where in unexplained:
        failures.append(f"the timing exception at {where} has no comment giving its reason")
    if wiring:
        failures.append(f"the wiring check finds {wiring} faults")
    if slew or capacitance or fanout:
        failures.append(f"the library's limits are broken ({slew} slew, {capacitance} capacitance,"
                        f" {fanout} fanout)")
    if routed_nets != signal_nets or signal_nets == 0:
        names = ", ".join(figures["open_net"])
        failures.append(f"{signal_nets - routed_nets} nets are not routed"
                        + (f", among them {names}" if names else ""))
    if violations:
        failures.append(f"the router leaves {violations} DRC violations")
    for corner in CORNERS:
        for check in CHECKS:
            path = paths[("worst", corner, check)]
            if path is None:
                failures.append(f"no {check} path is timed at the {corner} corner")
            elif path["slack"] < 0:
                failures.append(f"{check} slack is negative at the {corner} corner")
            path = paths[("gate", corner, check)]
            if gates and path is None:
                failures.append(f"no clock gate enable is timed for {check} at the {corner} corner")
            elif path is not None and path["slack"] < 0:
                failures.append(f"clock gate enable {check} slack is negative at the {corner} corner")
    for corner in CORNERS:
        for check in CHECKS:
            if paths[("loop", corner, check)] is not None:
                failures.append(f"a {check} path runs from the read data to the enables at the"
                                f" {corner} corner")
            for kind in ("read", "enable"):
                if paths[(kind, corner, check)] is None:
                    failures.append(f"no {kind} {check} path is timed at the {corner} corner")
    if figures["setup_checks"]:
        failures.append(f"the timer's constraint checks give {figures['setup_checks']} warnings,"
                        " such as unconstrained end points")
    if not gated_latches:
        failures.append("no latch sits behind a clock gate, so the register-file arrays are missing")
    for kind, name in (("write", "write register to latch"), ("update", "latch to register")):
        for corner in CORNERS:
            for check in CHECKS:
                path = paths[(kind, corner, check)]
                if path is None:
                    failures.append(f"no {name} path is timed for {check} at the {corner} corner")
                elif path["slack"] < 0:
                    failures.append(f"{name} {check} slack is negative at the {corner} corner")
    if gates != synthesized_gates:
        failures.append(f"synthesis wrote {synthesized_gates} clock gates, the layout holds {gates}")
    if cell_area > AREA_AIM:
        failures.append(f"{cell_area / 1e6:.3f} mm2 of logic cells is over the aim of"
                        f" {AREA_AIM / 1e6:.2f} mm2")
    for failure in failures:
        print(f"pnr: {failure}")
    print("pnr: FAILED" if failures else "pnr: passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

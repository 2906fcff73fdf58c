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
PATH_KINDS = ("worst", "loop", "reset", "index", "walk")


class ReportError(Exception):
    pass


def read(path):
    try:
        return path.read_text()
    except OSError as error:
        raise ReportError(f"{path} cannot be read ({error.strerror})") from None


def parse_figures(text, path):
    """Read the figures written by the final report hook, one key a line."""
    figures = {"open_net": [], "paths": {}}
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
            elif key in PATH_KINDS and len(words) == 4 and words[3] == "none":
                check_path_key(words, where)
                figures["paths"][tuple(words[:3])] = None
            elif key in PATH_KINDS and len(words) == 7:
                check_path_key(words, where)
                figures["paths"][tuple(words[:3])] = {
                    "slack": float(words[3]),
                    "start": words[4],
                    "end": words[5],
                    "cells": [] if words[6] == "-" else words[6].split(","),
                }
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{where}: cannot read '{line}'") from None
    for key in ("cells", "area", "nets", "erc"):
        if key not in figures:
            raise ReportError(f"{path} has no '{key}' line")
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
            yield "loop", corner, check
            yield "reset", corner, check
        yield "index", corner, "setup"
        yield "walk", corner, "setup"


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
    except ReportError as error:
        print(f"pnr: {error}")
        return 1

    logic_cells, physical_cells = figures["cells"]
    cell_area, core_area, die_width, die_height, utilization = figures["area"]
    signal_nets, routed_nets = figures["nets"]
    slew, capacitance, fanout = figures["erc"]
    paths = figures["paths"]

    lines = [
        f"cells            {logic_cells} logic cells, {physical_cells} fill and decap cells",
        f"area             {cell_area:.1f} um2 of logic cells, core {core_area:.1f} um2,"
        f" die {die_width:.1f} x {die_height:.1f} um",
        f"utilization      {utilization:.1f} % of the core",
        f"routed nets      {routed_nets} of {signal_nets}",
        f"router DRC       {violations} violations",
        f"library limits   {slew} slew, {capacitance} capacitance, {fanout} fanout violations",
        "worst slack",
    ]
    for corner in CORNERS:
        for check in CHECKS:
            lines.append(path_line(f"{corner} {check}", paths[("worst", corner, check)]))
    lines.append("hold loop (i_mem_rdata to o_mem_ce)")
    for corner in CORNERS:
        for check in CHECKS:
            lines.append(path_line(f"{corner} {check}", paths[("loop", corner, check)]))
    lines.append("reset (i_rst_n to the registers)")
    for corner in CORNERS:
        for check in CHECKS:
            lines.append(path_line(f"{corner} {check}", paths[("reset", corner, check)]))
    lines.append("paths to watch")
    for corner in CORNERS:
        lines.append(path_line(f"read data to index, {corner}", paths[("index", corner, "setup")]))
        lines.append(path_line(f"walk to OTP address, {corner}", paths[("walk", corner, "setup")]))
    print("\n".join(lines))

    failures = []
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
    for failure in failures:
        print(f"pnr: {failure}")
    print("pnr: FAILED" if failures else "pnr: passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

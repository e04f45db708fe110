#!/usr/bin/env python3
"""Layout results of routed units"""

import re
import sys
from pathlib import Path

SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)\s*$")
ROUTE_VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
ANTENNA_NETS = re.compile(r"\[INFO ANT-0002\] Found (\d+) net violations\.")
ANTENNA_PINS = re.compile(r"\[INFO ANT-0001\] Found (\d+) pin violations\.")
DESIGN_AREA = re.compile(r"^Design area (\d+(?:\.\d+)?) um\^2 (\d+(?:\.\d+)?)% utilization\.$")
CELL_ROW = re.compile(r"^\s+(\S.*?)\s+(\d+)\s+(\d+(?:\.\d+)?)$")
UNROUTED = re.compile(r"^unrouted nets (\d+) of (\d+)$")
SUPPLY_CHECK = re.compile(r"^layout: supply check of (\S+) (passed|failed)")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def section_slack(lines, title, path):
    """Worst slack of the paths below a title line, up to the next title"""
    titles = {"setup WC", "hold BC"}
    if title not in lines:
        raise ReportError(f"no section '{title}' in {path}")
    slacks = []
    for line in lines[lines.index(title) + 1:]:
        if line in titles:
            break
        if "slack (" in line:
            match = SLACK.match(line)
            if not match:
                raise ReportError(f"cannot read '{line.strip()}' in {path}")
            slacks.append(float(match.group(1)))
    if not slacks:
        raise ReportError(f"no path in section '{title}' of {path}")
    return min(slacks)


def last_count(lines, pattern, what, path):
    counts = [int(match.group(1)) for match in map(pattern.search, lines) if match]
    if not counts:
        raise ReportError(f"no {what} in {path}")
    return counts[-1]


def cell_usage(lines, path):
    """Rows of the cell type report, by kind"""
    if "Cell type report:" not in " ".join(lines):
        raise ReportError(f"no cell type report in {path}")
    start = next(i for i, line in enumerate(lines) if line.startswith("Cell type report:"))
    rows = {}
    for line in lines[start + 1:]:
        match = CELL_ROW.match(line)
        if not match:
            break
        rows[match.group(1)] = int(match.group(2))
    if "Total" not in rows:
        raise ReportError(f"cannot read the cell type report in {path}")
    return rows


def run_time(log_dir):
    seconds = 0.0
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        raise ReportError(f"no step logs in {log_dir}")
    for log in logs:
        for line in log.read_text().splitlines():
            match = ELAPSED.match(line)
            if match:
                hours, minutes, secs = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
    return seconds


def last_stage(work, unit):
    """Name of the last step that left a log, for a unit that did not finish"""
    logs = sorted((work / "logs" / "asap7" / unit / "base").glob("[1-6]_*.log"))
    return logs[-1].name.split(".")[0] if logs else "none"


def route_state(work, unit):
    """Router violations of a unit whose later reports are missing"""
    route_path = work / "logs" / "asap7" / unit / "base" / "5_2_route.log"
    if not route_path.is_file():
        return "not routed"
    counts = [int(match.group(1)) for match in map(ROUTE_VIOLATIONS.search, route_path.read_text().splitlines())
              if match]
    if not counts:
        return "no violation count in the route log"
    return f"{counts[-1]} router violations"


def unit_results(work, unit):
    reports = work / "reports" / "asap7" / unit / "base"
    logs = work / "logs" / "asap7" / unit / "base"

    # Read the corner slack
    corners_path = reports / "6_corners.rpt"
    corners = read(corners_path)
    setup = section_slack(corners, "setup WC", corners_path)
    hold = section_slack(corners, "hold BC", corners_path)

    # Count the router's violations, which its report lists one by one
    route_path = logs / "5_2_route.log"
    route = read(route_path)
    drc = last_count(route, ROUTE_VIOLATIONS, "violation count of the router", route_path)
    drc_path = reports / "5_route_drc.rpt"
    listed = sum(line.startswith("violation type:") for line in read(drc_path))
    if listed != drc:
        raise ReportError(f"{drc_path} lists {listed} violations, the router counted {drc}")

    # Count the nets left without wire, which the final report's hook writes
    unrouted_path = reports / "6_unrouted.rpt"
    counts = [match for match in map(UNROUTED.match, read(unrouted_path)) if match]
    if not counts or int(counts[-1].group(2)) == 0:
        raise ReportError(f"no count of unrouted nets in {unrouted_path}")
    unrouted = int(counts[-1].group(1))

    # Count the antenna violations left after routing
    antenna_nets = last_count(route, ANTENNA_NETS, "antenna net count", route_path)
    antenna_pins = last_count(route, ANTENNA_PINS, "antenna pin count", route_path)

    # Read area, utilization and cells of the final report
    final_path = logs / "6_report.log"
    final = read(final_path)
    areas = [match for match in map(DESIGN_AREA.match, final) if match]
    if not areas:
        raise ReportError(f"no design area in {final_path}")
    area, utilization = float(areas[-1].group(1)), float(areas[-1].group(2))
    cells = cell_usage(final, final_path)
    macros = cells.get("Macro", 0)
    physical = cells.get("Fill cell", 0) + cells.get("Tap cell", 0)

    # Read the supply checks of a top with blocks, where its grid step made them
    pdn_path = logs / "2_4_floorplan_pdn.log"
    supply = [match.groups() for match in map(SUPPLY_CHECK.match, read(pdn_path)) if match]
    supply_failed = [net for net, verdict in supply if verdict == "failed"]

    return {
        "supply": len(supply),
        "supply_failed": supply_failed,
        "setup": setup,
        "hold": hold,
        "drc": drc,
        "unrouted": unrouted,
        "antenna_nets": antenna_nets,
        "antenna_pins": antenna_pins,
        "area": area,
        "utilization": utilization,
        "macros": macros,
        "cells": cells["Total"] - macros - physical,
        "seconds": run_time(logs),
    }


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py WORK_DIR UNIT...")
    work = Path(sys.argv[1])
    units = sys.argv[2:]

    # Read every unit before failing, so that all faults are listed
    results = {}
    failed = False
    for unit in units:
        print(f"pnr: reading the reports of {unit}")
        try:
            results[unit] = unit_results(work, unit)
        except ReportError as error:
            print(f"pnr: {unit}: {error} (last step {last_stage(work, unit)}, {route_state(work, unit)})")
            failed = True
            continue
        result = results[unit]
        print(f"pnr: {unit} setup {result['setup']:+.1f} ps at WC, hold {result['hold']:+.1f} ps at BC, "
              f"{result['drc']} router violations, {result['unrouted']} unrouted nets, "
              f"antenna violations on {result['antenna_nets']} nets and {result['antenna_pins']} pins"
              + (f", {result['supply'] - len(result['supply_failed'])} of {result['supply']} supply checks passed"
                 if result["supply"] else ""))
    if failed:
        sys.exit(1)

    # Print one line per unit
    print()
    print(f"{'unit':<18} {'setup WC ps':>11} {'hold BC ps':>10} {'drc':>5} {'unrouted':>8} {'antenna':>7} "
          f"{'area um2':>9} {'util %':>6} {'macros':>6} {'cells':>8} {'time s':>7}")
    for unit, result in results.items():
        print(f"{unit:<18} {result['setup']:>+11.1f} {result['hold']:>+10.1f} {result['drc']:>5} "
              f"{result['unrouted']:>8} {result['antenna_nets']:>7} "
              f"{result['area']:>9,.0f} {result['utilization']:>6.0f} {result['macros']:>6} "
              f"{result['cells']:>8,} {result['seconds']:>7.0f}")

    # Fail on any miss of the sign-off rules
    misses = []
    for unit, result in results.items():
        if result["setup"] < 0:
            misses.append(f"{unit} misses setup at WC by {-result['setup']:.1f} ps")
        if result["hold"] < 0:
            misses.append(f"{unit} misses hold at BC by {-result['hold']:.1f} ps")
        if result["drc"]:
            misses.append(f"{unit} has {result['drc']} router violations")
        if result["unrouted"]:
            misses.append(f"{unit} has {result['unrouted']} unrouted nets")
        if result["antenna_nets"] or result["antenna_pins"]:
            misses.append(f"{unit} has antenna violations")
        if result["supply_failed"]:
            misses.append(f"{unit} fails the supply check of {' '.join(result['supply_failed'])}")
    for miss in misses:
        print(f"pnr: {miss}")
    if misses:
        sys.exit(1)


if __name__ == "__main__":
    main()

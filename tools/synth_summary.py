#!/usr/bin/env python3
"""Synthesis summary per unit"""

import argparse
import collections
import pathlib
import re
import sys

RESULT_LINES = {
    "cells": re.compile(r"^cells (\d+)$"),
    "registers": re.compile(r"^registers (\d+)$"),
    "area": re.compile(r"^area ([0-9.]+)$"),
    "slack": re.compile(r"^worst slack (-?[0-9.]+)$"),
    "macros": re.compile(r"^synth: macros (\d+)$"),
}
MACRO_LINE = re.compile(r"^synth: macro (\S+) (\d+)$")
FANOUT_LINE = re.compile(r"^synth: fanout (\d+) net (\S+) source (.+)$")
ESTIMATE_LINE = re.compile(r"^Note: \[FLOW-040\] (.*)$")
ESTIMATE_MET = re.compile(r"is met with (\d+) ps to spare")
ESTIMATE_MISSED = re.compile(r"is missed by (\d+) ps")
INDEX = re.compile(r"\[\d+\]")
TRAILING_INDEX = re.compile(r"(\[\d+\])+$")


class SummaryError(Exception):
    pass


def read_log(path):
    """Return the figures of one synthesis log, failing on anything missing."""
    if not path.is_file():
        raise SummaryError(f"{path}: no log")
    figures = {}
    macros = {}
    fanout = []
    estimate = None
    for line in path.read_text(errors="replace").splitlines():
        for key, pattern in RESULT_LINES.items():
            match = pattern.match(line)
            if match:
                if key in figures:
                    raise SummaryError(f"{path}: '{key}' is reported twice")
                figures[key] = float(match.group(1))
        match = MACRO_LINE.match(line)
        if match:
            macros[match.group(1)] = int(match.group(2))
        match = FANOUT_LINE.match(line)
        if match:
            fanout.append((int(match.group(1)), match.group(2), match.group(3)))
        match = ESTIMATE_LINE.match(line)
        if match:
            met = ESTIMATE_MET.search(match.group(1))
            missed = ESTIMATE_MISSED.search(match.group(1))
            if met:
                estimate = int(met.group(1))
            elif missed:
                estimate = -int(missed.group(1))
            else:
                raise SummaryError(f"{path}: cannot read the slack in '{line}'")

    missing = [key for key in RESULT_LINES if key not in figures]
    if missing:
        raise SummaryError(f"{path}: no line for {', '.join(missing)}")
    if estimate is None:
        raise SummaryError(f"{path}: no layout estimate")
    if sum(macros.values()) != figures["macros"]:
        raise SummaryError(f"{path}: the macro kinds do not add up to {int(figures['macros'])}")
    figures["estimate"] = estimate
    return figures, macros, fanout


def read_registers(path):
    """Count the flip-flops of the register record by group."""
    if not path.is_file():
        raise SummaryError(f"{path}: no register record")
    groups = collections.defaultdict(set)
    instances = collections.defaultdict(set)
    fates = collections.Counter()
    header = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("# generated-by"):
            continue
        if header is None:
            header = line.lstrip("# ").split("\t")
            if header[:3] != ["source", "fate", "instance"]:
                raise SummaryError(f"{path}:{number}: unexpected head line")
            continue
        fields = line.split("\t")
        if len(fields) != len(header):
            raise SummaryError(f"{path}:{number}: {len(fields)} fields, expected {len(header)}")
        source, fate, instance = fields[:3]
        fates[fate] += 1
        if fate != "kept":
            continue

        # Name a group by its variable, with every generate and array index folded
        group = INDEX.sub("[*]", TRAILING_INDEX.sub("", source))
        groups[group].add(instance)
        top = source.split(".")[0] if "." in source else "(top)"
        instances[INDEX.sub("[*]", top)].add(instance)
    if header is None:
        raise SummaryError(f"{path}: empty register record")
    return groups, instances, fates


def print_unit(unit, folder, group_count, net_count):
    figures, macros, fanout = read_log(folder / "synth.log")
    groups, instances, fates = read_registers(folder / "registers.tsv")
    recorded = sum(len(cells) for cells in groups.values())
    if recorded != figures["registers"]:
        raise SummaryError(f"{folder}: the register record holds {recorded} registers, "
                           f"the log {int(figures['registers'])}")

    print(f"{unit}")
    print(f"  cells {int(figures['cells']):,}, registers {int(figures['registers']):,}, "
          f"area {figures['area']:,.0f} um2")
    gone = ", ".join(f"{count:,} {fate}" for fate, count in sorted(fates.items()) if fate != "kept")
    if gone:
        print(f"  register bits without a cell of their own: {gone}")
    print(f"  worst slack {figures['estimate']:+d} ps by the layout estimate, "
          f"{figures['slack']:+.0f} ps with ideal clocks")
    kinds = ", ".join(f"{kind} x{count}" for kind, count in sorted(macros.items()))
    print(f"  macros {int(figures['macros'])}" + (f": {kinds}" if kinds else ""))

    # Register groups, largest first
    print("  registers by instance:")
    for name, cells in sorted(instances.items(), key=lambda item: (-len(item[1]), item[0])):
        print(f"    {len(cells):>9,}  {name}")
    print(f"  largest register groups ({min(group_count, len(groups))} of {len(groups)}):")
    ranked = sorted(groups.items(), key=lambda item: (-len(item[1]), item[0]))
    for name, cells in ranked[:group_count]:
        print(f"    {len(cells):>9,}  {name}")

    # Widest nets
    if fanout:
        print(f"  widest nets ({min(net_count, len(fanout))} shown):")
        for count, net, source in fanout[:net_count]:
            print(f"    {count:>9,}  {net}  {source}")
    return figures, macros


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=pathlib.Path, help="folder with one subfolder per unit")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--groups", type=int, default=25)
    parser.add_argument("--nets", type=int, default=15)
    args = parser.parse_args()

    rows = []
    failed = False
    for unit in args.units:
        try:
            figures, macros = print_unit(unit, args.folder / unit, args.groups, args.nets)
        except SummaryError as error:
            print(f"synth-summary: {error}", file=sys.stderr)
            failed = True
            continue
        rows.append((unit, figures, sum(macros.values())))
        print()

    # Print one line per unit
    if rows:
        print(f"{'unit':<12} {'cells':>10} {'registers':>10} {'macros':>6} {'area um2':>10} "
              f"{'estimate ps':>11} {'ideal ps':>9}")
        for unit, figures, macro_count in rows:
            print(f"{unit:<12} {int(figures['cells']):>10,} {int(figures['registers']):>10,} "
                  f"{macro_count:>6} {figures['area']:>10,.0f} {figures['estimate']:>+11d} "
                  f"{figures['slack']:>+9.0f}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

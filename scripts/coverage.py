#!/usr/bin/env python3
"""Merge the coverage runs, apply the exclusions and check the targets."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

COVER = re.compile(r"^cover (\S+) (\d+)$")


def parse_point(line):
    """Return (fields, count) of one line of a Verilator coverage file."""
    key, _, count = line[3:].rpartition("' ")
    fields = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields, int(count)


def read_exclusions(path):
    exclusions = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        where, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"coverage: {path}:{number} has no reason")
        parts = where.split(":")
        kind = parts[2] if len(parts) > 2 else ""
        exclusions[(parts[0], parts[1], kind)] = reason.strip()
    return exclusions


def excluded(fields, exclusions):
    for kind in (fields.get("o", ""), ""):
        if (fields["f"], fields["l"], kind) in exclusions:
            return (fields["f"], fields["l"], kind)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", type=pathlib.Path, required=True)
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--runs", nargs="+", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    problems = []

    # Collect the data files of the runs that finished
    data = []
    cover_runs = 0
    hits = collections.OrderedDict()
    for run in args.runs:
        dat = args.dir / f"{run}.dat"
        log = args.dir / "logs" / f"{run}.log"
        state = "data" if dat.exists() else "NO DATA"
        if dat.exists():
            data.append(str(dat))
        found = False
        if log.exists():
            for line in log.read_text(errors="replace").splitlines():
                match = COVER.match(line)
                if match:
                    found = True
                    hits[match.group(1)] = hits.get(match.group(1), 0) + int(match.group(2))
        cover_runs += found
        print(f"coverage: run {run:24s} {state}{', cover points' if found else ''}")
    if not data:
        sys.exit("coverage: no run wrote coverage data")

    # Merge with the Verilator tool
    merged = args.dir / "merged.dat"
    print(f"coverage: merging {len(data)} data files")
    subprocess.run(["verilator_coverage", "--write", str(merged)] + data, check=True)

    # Keep the RTL points, drop the excluded ones, and fold the instances of each point
    exclusions = read_exclusions(args.exclusions)
    used = set()
    points = {}
    kept_lines = ["# SystemC::Coverage-3\n"]
    for line in merged.read_text().splitlines(keepends=True):
        if not line.startswith("C '"):
            continue
        fields, count = parse_point(line)
        if not fields.get("f", "").startswith("rtl/") or fields.get("t") not in ("line", "branch"):
            continue
        rule = excluded(fields, exclusions)
        if rule:
            used.add(rule)
            continue
        kept_lines.append(line)
        key = (fields["f"], int(fields["l"]), fields["n"], fields["t"], fields.get("o", ""))
        points[key] = points.get(key, 0) + count
    for rule in exclusions:
        if rule not in used:
            problems.append(f"exclusion {':'.join(p for p in rule if p)} matches no point")

    # Annotate the sources from the filtered data
    filtered = args.dir / "filtered.dat"
    filtered.write_text("".join(kept_lines))
    annotated = args.dir / "annotated"
    subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1",
                    str(filtered)], check=True, stdout=subprocess.DEVNULL)
    print(f"coverage: annotated sources in {annotated}, {len(used)} exclusions applied")

    # Summarize per file and in total
    table = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (name, _, _, kind, _), count in points.items():
        for row in (table[name], table["total"]):
            row[kind][0] += count > 0
            row[kind][1] += 1

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    lines = [f"{'file':28s} {'lines':>15s} {'%':>6s} {'branches':>15s} {'%':>6s}"]
    for name in sorted(table, key=lambda n: (n == "total", n)):
        row = table[name]
        lines.append(f"{name:28s} {row['line'][0]:7d}/{row['line'][1]:<7d} "
                     f"{percent(row['line']):6.1f} {row['branch'][0]:7d}/{row['branch'][1]:<7d} "
                     f"{percent(row['branch']):6.1f}")
    for kind in ("line", "branch"):
        if percent(table["total"][kind]) < args.target:
            problems.append(f"{kind} coverage {percent(table['total'][kind]):.1f}% is under "
                            f"{args.target:.0f}%")

    # Cover points of the test plan
    lines.append("")
    if not cover_runs:
        problems.append("no run reported the cover points")
    for name, count in hits.items():
        lines.append(f"cover {name:32s} {count}")
        if count == 0:
            problems.append(f"cover point {name} not hit")
    lines.append(f"cover points hit: {sum(c > 0 for c in hits.values())} of {len(hits)}")

    lines += [f"FAIL {problem}" for problem in problems]
    lines.append("coverage: " + ("FAIL" if problems else "PASS"))
    (args.dir / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

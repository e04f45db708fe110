#!/usr/bin/env python3
"""Merge the coverage runs, apply the exclusions and check the targets."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from summarize import judge  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parent.parent
COVER = re.compile(r"^cover (\S+) (\d+)$")
EXCLUSION = re.compile(r"^(?P<file>\S+?):(?P<line>\d+)(?::(?P<kind>\w+))?\s+`(?P<text>[^`]+)`\s+(?P<reason>.*)$")


def parse_point(line):
    """Return (fields, count) of one line of a Verilator coverage file."""
    key, _, count = line[3:].rpartition("' ")
    fields = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields, int(count)


def squeeze(text):
    return " ".join(text.split())


def find_line(lines, text, hint):
    """Return the number of the line that holds the text, or None and the reason.

    A text found on several lines must still be on the hint line, because the
    nearest of them need not be the one that was meant.
    """
    wanted = squeeze(text)
    found = [number for number, line in enumerate(lines, 1) if wanted in squeeze(line)]
    if not found:
        return None, "text not found"
    if len(found) == 1:
        return found[0], ""
    if hint in found:
        return hint, ""
    return None, f"text found on lines {', '.join(map(str, found))} and not on the hint line"


def function_end(lines, start):
    """Return the number of the endfunction line that closes the function on line start."""
    for number in range(start, len(lines) + 1):
        if lines[number - 1].split()[:1] == ["endfunction"]:
            return number
    return None


def read_exclusions(path, root, problems):
    """Map (file, first line, last line, kind) to the reason, each found by its text.

    The kind function takes every point of the function that starts on the line.
    """
    exclusions = {}
    sources = {}
    moved = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        where = f"{path}:{number}"
        match = EXCLUSION.match(line)
        if not match:
            problems.append(f"{where} is not FILE:LINE[:KIND] `TEXT` REASON")
            continue
        if not match["reason"].strip():
            problems.append(f"{where} has no reason")
            continue
        name = match["file"]
        if name not in sources:
            source = root / name
            sources[name] = source.read_text().splitlines() if source.exists() else None
        if sources[name] is None:
            problems.append(f"{where} names {name}, which does not exist")
            continue

        # Find the line by its text, and take the number as a hint only
        hint = int(match["line"])
        found, error = find_line(sources[name], match["text"], hint)
        if found is None:
            problems.append(f"{where} `{match['text']}` in {name}: {error}")
            continue
        if found != hint:
            moved += 1
            print(f"coverage: exclusion {name}:{hint} is now at line {found}")
        kind = match["kind"] or ""
        last = found
        if kind == "function":
            last = function_end(sources[name], found)
            if last is None:
                problems.append(f"{where} `{match['text']}` in {name}: no endfunction after it")
                continue
        exclusions[(name, found, last, kind)] = match["reason"].strip()
    if moved:
        print(f"coverage: {moved} exclusions have moved, so their line hints can be updated")
    return exclusions


def excluded(fields, by_file):
    line = int(fields["l"])
    for rule in by_file.get(fields["f"], []):
        _, first, last, kind = rule
        if first <= line <= last and kind in ("", "function", fields.get("o")):
            return rule
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", type=pathlib.Path, required=True,
                        help="folder of the runs' logs and data files")
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--runs", nargs="+", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    problems = []

    # Take the data of every run that passed
    data = []
    cover_runs = 0
    hits = collections.OrderedDict()
    for run in args.runs:
        dat = args.logs / f"{run}.dat"
        log = args.logs / f"{run}.log"
        passed, note = judge(log)
        if not passed:
            problems.append(f"run {run} did not pass ({note})")
        elif not dat.exists():
            problems.append(f"run {run} wrote no data")
        else:
            data.append(str(dat))
        found = False
        if log.exists():
            for line in log.read_text(errors="replace").splitlines():
                match = COVER.match(line)
                if match:
                    found = True
                    hits[match.group(1)] = hits.get(match.group(1), 0) + int(match.group(2))
        cover_runs += found
        state = "data" if dat.exists() else "NO DATA"
        print(f"coverage: run {run:36s} {state}{', cover points' if found else ''}")
    if not data:
        print("\n".join(f"FAIL {problem}" for problem in problems))
        sys.exit("coverage: no run wrote coverage data")

    # Merge with the Verilator tool
    merged = args.out / "merged.dat"
    print(f"coverage: merging {len(data)} data files")
    subprocess.run(["verilator_coverage", "--write", str(merged)] + data, check=True)

    # Keep the RTL points, drop the excluded ones, and fold the instances of each point
    exclusions = read_exclusions(args.exclusions, ROOT, problems)
    by_file = collections.defaultdict(list)
    for rule in exclusions:
        by_file[rule[0]].append(rule)
    used = set()
    points = {}
    kept_lines = ["# SystemC::Coverage-3\n"]
    for line in merged.read_text().splitlines(keepends=True):
        if not line.startswith("C '"):
            continue
        fields, count = parse_point(line)
        if not fields.get("f", "").startswith("rtl/") or fields.get("t") not in ("line", "branch"):
            continue
        rule = excluded(fields, by_file)
        if rule:
            used.add(rule)
            continue
        kept_lines.append(line)
        key = (fields["f"], int(fields["l"]), fields["n"], fields["t"], fields.get("o", ""))
        points[key] = points.get(key, 0) + count
    for rule in exclusions:
        if rule not in used:
            name, first, _, kind = rule
            problems.append(f"exclusion {name}:{first}{':' + kind if kind else ''} matches no point")

    # Annotate the sources from the filtered data
    filtered = args.out / "filtered.dat"
    filtered.write_text("".join(kept_lines))
    annotated = args.out / "annotated"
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
    (args.out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

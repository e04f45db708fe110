#!/usr/bin/env python3
"""Mutant draw and run."""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import pathlib
import random
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from summarize import judge  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = "dv/mutants/mutants.csv"
WAIVERS = "dv/mutants/waivers.txt"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
MAX_WAIVERS = 2
PROOFS = "dv/mutants"
PROOF_KINDS = ("ys", "sby", "formal")
CANCEL = threading.Event()
GOLD_LOCK = threading.Lock()
GOLD_CUTS = {}

# Units by the first word of the module name
UNITS = {
    "csr": "csr",
    "seq": "seq",
    "dma": "dma",
    "ingest": "ingest",
    "gram": "gram",
    "chol": "chol",
    "isq": "chol",
    "chbuf": "chbuf",
    "mf": "mf",
    "trellis": "trellis",
    "sweep": "sweep",
    "llr": "llr",
    "mon": "mon",
}
CONTROL_UNITS = {"csr", "seq", "dma", "mon"}
UNIT_TESTS = {
    "dma": "tb_dma",
    "chol": "tb_chol",
    "chbuf": "tb_chbuf",
    "trellis": "tb_trellis",
    "sweep": "tb_lanes",
}
TOP_TEST = "tb_top"

# Words that mark control state in a datapath unit
CONTROL_WORDS = {
    "state", "valid", "ready", "count", "ptr", "idx", "busy", "done", "last", "first",
    "full", "empty", "credit", "flight", "pending", "grant", "accept", "issue", "start",
    "stall", "cyc", "pass", "head", "tail", "free", "alloc", "phase", "pop", "push", "fire",
    "take", "room", "rd", "wr", "read", "write", "req", "ack", "en", "release", "stored",
    "used", "level",
}

SKIP_FIRST = {
    "localparam", "parameter", "typedef", "import", "module", "endmodule", "input", "output",
    "inout", "logic", "wire", "reg", "bit", "byte", "int", "integer", "genvar", "function",
    "task", "for", "package", "assert", "assume", "cover", "property", "sequence", "initial",
}

TOKEN = re.compile(
    r"""
     (?P<space>\s+)
    |(?P<string>"(?:\\.|[^"\\])*")
    |(?P<number>(?:\d[\d_]*)?'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+|'[01xXzZ](?![\w'])
        |\d[\d_]*(?:\.\d+)?)
    |(?P<name>[A-Za-z_][\w$]*(?:::[A-Za-z_]\w*)*|\$\w+|`\w+)
    |(?P<op><<<=|>>>=|===|!==|==\?|!=\?|<<<|>>>|<<=|>>=|\|->|\|=>|<->|->|\+:|-:|::|\+\+|--
        |\+=|-=|<=|>=|==|!=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\*\*|.)
    """,
    re.X,
)

ONE = re.compile(r"^(?:1|(?:\d+)?'[sS]?[bBdDhHoO]0*1)$")


class Token:
    def __init__(self, kind, text, start):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)
        self.masked = False
        self.depth = 0


def tokenize(code):
    tokens = [Token(m.lastgroup, m.group(), m.start()) for m in TOKEN.finditer(code)]
    tokens = [t for t in tokens if t.kind != "space"]

    # Mask ranges, constant selects, cast widths and system function arguments
    stack = []
    for index, token in enumerate(tokens):
        token.depth = len(stack)
        if token.text in ("(", "[", "{"):
            system = index > 0 and tokens[index - 1].text.startswith("$")
            stack.append({"index": index, "bracket": token.text, "mask": system})
        elif token.text in (")", "]", "}") and stack:
            opening = stack.pop()
            token.depth = len(stack)
            inside = tokens[opening["index"] + 1:index]
            if index + 1 < len(tokens) and tokens[index + 1].text == "'":
                opening["mask"] = True
            if opening["bracket"] == "[" and all(
                    t.kind != "name" or t.text.split("::")[-1][:1].isupper() for t in inside):
                opening["mask"] = True
            if opening["mask"]:
                for inner in tokens[opening["index"]:index + 1]:
                    inner.masked = True
        elif token.text in (":", "+:", "-:") and stack and stack[-1]["bracket"] == "[":
            stack[-1]["mask"] = True

    # Mask an unclosed range that continues on the next line
    for opening in stack:
        if opening["mask"]:
            for inner in tokens[opening["index"]:]:
                inner.masked = True
    return tokens


def operand_before(tokens, index):
    if index == 0:
        return False
    previous = tokens[index - 1]
    return previous.kind in ("name", "number") or previous.text in (")", "]", "}")


def is_comparison(tokens, index):
    # Treat a top-level <= as an assignment unless a right-hand side has started
    if tokens[index].depth > 0:
        return True
    for token in tokens[:index]:
        if token.depth == 0 and token.text in ("=", "<=", "?", "return"):
            return True
    return False


def replace(code, start, end, text):
    return code[:start] + text + code[end:]


def swap(old, new):
    def sites(tokens, code):
        return [
            (t.start, t.end, new) for t in tokens
            if t.kind == "op" and t.text == old and not t.masked
        ]
    return f"{old} to {new}", sites


def comparison_le():
    def sites(tokens, code):
        return [
            (t.start, t.end, "<") for i, t in enumerate(tokens)
            if t.text == "<=" and not t.masked and is_comparison(tokens, i)
        ]
    return "<= to <", sites


def binary(old, new):
    def sites(tokens, code):
        return [
            (t.start, t.end, new) for i, t in enumerate(tokens)
            if t.kind == "op" and t.text == old and not t.masked and operand_before(tokens, i)
        ]
    return f"{old} to {new}", sites


def drop_increment():
    def sites(tokens, code):
        found = []
        for i, t in enumerate(tokens[:-1]):
            after = tokens[i + 1]
            if (t.text == "+" and not t.masked and operand_before(tokens, i)
                    and after.kind == "number" and ONE.match(after.text)):
                start = t.start
                while start > 0 and code[start - 1] == " ":
                    start -= 1
                found.append((start, after.end, ""))
        return found
    return "+ 1 removed", sites


def drop_unary(old):
    def sites(tokens, code):
        return [
            (t.start, t.end, "") for t in tokens
            if t.kind == "op" and t.text == old and not t.masked
        ]
    return f"{old} removed", sites


def literal(old, new):
    def sites(tokens, code):
        return [
            (t.start, t.end, new) for t in tokens
            if t.kind == "number" and t.text == old and not t.masked
        ]
    return f"{old} to {new}", sites


OPERATORS = [
    swap("==", "!="),
    swap("!=", "=="),
    swap("<", "<="),
    comparison_le(),
    swap(">", ">="),
    swap(">=", ">"),
    swap("&&", "||"),
    swap("||", "&&"),
    binary("+", "-"),
    binary("-", "+"),
    drop_increment(),
    drop_unary("~"),
    drop_unary("!"),
    literal("'1", "'0"),
    literal("1'b1", "1'b0"),
    literal("1'b0", "1'b1"),
]


def unit_of(path):
    words = path.stem.split("_")
    if len(words) < 2 or words[0] != "vol":
        return None
    return UNITS.get(words[1])


def strip_comments(lines):
    """Yield (number, code) with comments blanked and assertion blocks dropped."""
    in_block = False
    nesting = []
    for number, line in enumerate(lines, 1):
        code = ""
        rest = line
        while rest:
            if in_block:
                end = rest.find("*/")
                if end < 0:
                    rest = ""
                else:
                    rest = rest[end + 2:]
                    in_block = False
                continue
            match = re.search(r'"(?:\\.|[^"\\])*"|//|/\*', rest)
            if not match:
                code += rest
                break
            if match.group().startswith('"'):
                code += rest[:match.end()]
                rest = rest[match.end():]
            elif match.group() == "//":
                code += rest[:match.start()]
                break
            else:
                code += rest[:match.start()]
                rest = rest[match.end():]
                in_block = True
        directive = code.strip()

        # Follow the preprocessor around simulation-only blocks
        words = directive.split()
        if words[:1] in (["`ifdef"], ["`ifndef"]):
            synthesis = words[1:2] == ["SYNTHESIS"]
            nesting.append({"synthesis": synthesis, "skip": synthesis and words[0] == "`ifndef"})
            continue
        if words[:1] == ["`else"] and nesting:
            nesting[-1]["skip"] = nesting[-1]["synthesis"] and not nesting[-1]["skip"]
            continue
        if words[:1] == ["`endif"] and nesting:
            nesting.pop()
            continue
        if any(level["skip"] for level in nesting) or directive.startswith("`"):
            continue
        yield number, code


def candidates(root):
    """Return candidate lines as dicts, in file and line order."""
    found = []
    for path in sorted((root / "rtl").glob("vol_*.sv")):
        unit = unit_of(path)
        if unit is None:
            continue
        lines = path.read_text().splitlines()
        in_typedef = False
        in_params = False
        for number, code in strip_comments(lines):
            text = code.strip()
            if not text:
                continue

            # Skip type bodies, parameter overrides and generate conditions
            if in_typedef:
                in_typedef = not re.match(r"^}\s*\w+\s*;", text)
                continue
            if text.startswith("typedef") and not text.endswith(";"):
                in_typedef = True
                continue
            if in_params:
                in_params = not text.startswith(")")
                continue
            if re.match(r"^\w+\s*#\($", text):
                in_params = True
                continue
            if re.search(r"begin\s*:\s*gen_|\$(error|fatal|warning|info|display)", text):
                continue

            # Leave out reset conditions, which every test catches at once
            if re.match(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*\w*rst\w*\s*\)", text):
                continue
            tokens = tokenize(code)
            if not tokens or tokens[0].text in SKIP_FIRST:
                continue

            sites = {name: rule(tokens, code) for name, rule in OPERATORS}
            sites = {name: found_sites for name, found_sites in sites.items() if found_sites}
            if not sites:
                continue
            found.append({
                "file": str(path.relative_to(root)),
                "line": number,
                "unit": unit,
                "kind": classify(unit, tokens),
                "old": lines[number - 1].strip(),
                "code": code,
                "sites": sites,
            })
    return found


def control_name(name):
    words = set(re.sub(r"_[qdio]$|_n[io]?$", "", name).lower().split("_"))
    return bool(words & CONTROL_WORDS)


def classify(unit, tokens):
    if unit in CONTROL_UNITS:
        return "control"

    # Judge an assignment by its target, any other line by every name in it
    names = [t for t in tokens if t.kind == "name"]
    for i, token in enumerate(tokens):
        if token.depth == 0 and (token.text == "=" or
                                 token.text == "<=" and not is_comparison(tokens, i)):
            names = [t for t in tokens[:i]
                     if t.kind == "name" and t.depth == 0 and t.text != "assign"]
            break
    return "control" if any(control_name(t.text) for t in names) else "datapath"


def mutate(candidate, seed):
    rng = random.Random(f"{seed}:{candidate['file']}:{candidate['line']}")
    order = list(range(len(OPERATORS)))
    rng.shuffle(order)
    for index in order:
        name = OPERATORS[index][0]
        if name in candidate["sites"]:
            start, end, text = rng.choice(candidate["sites"][name])
            code = candidate["code"]
            indent = len(code) - len(code.lstrip())
            new = replace(code, start, end, text)[indent:]
            line_rest = candidate["old"][len(code.strip()):]
            return name, (new.rstrip() + line_rest).strip()
    raise ValueError("no operator applies")


def read_table(path):
    if not path.exists():
        return []
    with path.open(newline="") as handle:
        return list(csv.DictReader(handle))


def shuf(path, count, seed):
    command = f"shuf -n {count} --random-source=<(yes {seed}) {path}"
    result = subprocess.run(["bash", "-c", command], capture_output=True, text=True, check=True)
    return result.stdout.split()


def changed_lines(root, revision):
    """Return the RTL lines added or changed since a revision, by file."""
    result = subprocess.run(["git", "-C", str(root), "diff", "-U0", revision, "--", "rtl"],
                            capture_output=True, text=True, check=True)
    changed = {}
    path = None
    for line in result.stdout.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            start = int(match.group(1))
            count = int(match.group(2)) if match.group(2) is not None else 1
            changed.setdefault(path, set()).update(range(start, start + count))
    return changed


def draw(args):
    root = args.root
    table = pathlib.Path(args.table)
    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    rows = read_table(table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    taken |= {(row["file"], row["old"]) for row in rows}

    # Collect the candidate lines of both groups
    pool = [c for c in candidates(root)
            if (c["file"], c["line"]) not in taken and (c["file"], c["old"]) not in taken]
    if args.files:
        pool = [c for c in pool if c["file"] in set(args.files)]
    if args.since:
        changed = changed_lines(root, args.since)
        pool = [c for c in pool if c["line"] in changed.get(c["file"], set())]
    by_key = {f"{c['file']}:{c['line']}": c for c in pool}
    groups = {"control": args.count // 2, "datapath": args.count - args.count // 2}
    print(f"draw: {len(pool)} candidate lines in "
          f"{len({c['file'] for c in pool})} files, seed {args.seed}")

    # Draw each group with shuf
    drawn = []
    for kind, count in groups.items():
        keys = [f"{c['file']}:{c['line']}" for c in pool if c["kind"] == kind]
        listing = build / f"candidates_{kind}.txt"
        listing.write_text("".join(key + "\n" for key in keys))
        if len(keys) < count:
            sys.exit(f"draw: only {len(keys)} {kind} lines for {count} mutants")
        picked = shuf(listing, count, args.seed)
        print(f"draw: {count} of {len(keys)} {kind} lines")
        drawn += [by_key[key] for key in picked]

    # Pick each line's fault and append the rows
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    new_rows = []
    for offset, candidate in enumerate(drawn):
        operator, new = mutate(candidate, args.seed)
        unit = candidate["unit"]
        new_rows.append({
            "id": f"m{next_id + offset:02d}",
            "unit": unit,
            "file": candidate["file"],
            "line": candidate["line"],
            "kind": candidate["kind"],
            "operator": operator,
            "old": candidate["old"],
            "new": new,
            "test": UNIT_TESTS.get(unit, TOP_TEST),
        })
    table.parent.mkdir(parents=True, exist_ok=True)
    fresh = not table.exists() or not rows
    with table.open("a" if not fresh else "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        if fresh:
            writer.writeheader()
        writer.writerows(new_rows)
    for row in new_rows:
        print(f"{row['id']} {row['kind']:8s} {row['file']}:{row['line']} {row['operator']}")
    print(f"draw: {len(new_rows)} rows appended to {table}")


def read_waivers(path):
    waivers = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                ident, _, reason = line.partition(" ")
                if not reason.strip():
                    sys.exit(f"run: waiver {ident} has no reason")
                if reason.startswith("proved"):
                    sys.exit(f"run: {ident} is listed as proved in {path}, but only a proof "
                             f"that runs here ({PROOFS}/{ident}.*) makes a row proved")
                waivers[ident] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"run: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


def list_words(root, path):
    """Every word of a file list, with the lists it names by -f."""
    words = (root / path).read_text().split()
    found = []
    for index, word in enumerate(words):
        if word == "-f" and index + 1 < len(words):
            found += list_words(root, words[index + 1])
        else:
            found.append(word)
    return found


def bench_lists(root):
    """Map each bench of the test list to its file list."""
    text = (root / "dv" / "tests.mk").read_text()
    lists = dict(re.findall(r"\$\(call bench,(\w+),([^,]+),", text))
    top = re.search(r"^TOP_F := (\S+)", text, re.M)
    if top and re.search(r"^t-tb_top-sim:", text, re.M):
        lists[TOP_TEST] = top.group(1)
    return lists


def copy_tree(root, target, build):
    skip = shutil.ignore_patterns(".git", "build", "__pycache__", "*.log", "*.pyc")

    def ignore(folder, names):
        return set(skip(folder, names)) | {
            name for name in names if os.path.join(folder, name) == build}

    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(root, target, ignore=ignore, symlinks=True)


def stop(process):
    """Stop the whole make tree of one run, then reap it."""
    os.killpg(process.pid, signal.SIGTERM)
    try:
        process.wait(timeout=10)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()


def new_failure(watch, marker, offset):
    """Return the first line from offset on that the marker matches, and the next offset."""
    with watch.open("rb") as handle:
        handle.seek(offset)
        text = handle.read()
    complete = text.rfind(b"\n") + 1
    for line in text[:complete].decode(errors="replace").splitlines():
        if marker.match(line):
            return line, offset + complete
    return "", offset + complete


def run_make(tree, goals, args, log, watch=None):
    """Return make's exit status, "time-out", "log limit" or "failed"."""
    # Name the log folder, because a LOGS of the calling make would reach this one
    command = ["make", "--no-print-directory", "-C", str(tree), "BUILD=build", "LOGS=build/logs",
               "JOBS=1", f"SEED={args.seed}"] + goals
    deadline = time.monotonic() + args.timeout
    offset = 0
    with log.open("w") as handle:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)

        # Poll the test log too, because a mutant can flood it with errors
        while True:
            try:
                return process.wait(timeout=0.5)
            except subprocess.TimeoutExpired:
                pass
            except KeyboardInterrupt:
                stop(process)
                raise
            if watch and watch.exists() and watch.stat().st_size > args.log_limit << 20:
                stop(process)
                return "log limit"

            # Stop at the first failed check, which already decides the run
            if watch and args.stop_on and watch.exists():
                line, offset = new_failure(watch, args.stop_on, offset)
                if line:
                    stop(process)
                    return "failed"
            if time.monotonic() > deadline:
                stop(process)
                return "time-out"
            if CANCEL.is_set():
                stop(process)
                return "cancelled"


def test_log(tree, test, args):
    return tree / "build" / "logs" / f"{test}_{args.target}.log"


def first_failure(log):
    pattern = re.compile(r"fail|error|mismatch|timeout|no progress", re.I)
    result = re.compile(r"\d+ passed, \d+ failed")
    with log.open(errors="replace") as handle:
        for line in handle:
            if pattern.search(line) and not result.search(line):
                return line.strip()[:100]
    return ""


def locate(lines, row):
    """Return the index of the row's line, or None when it is gone."""
    # Compare with spacing collapsed, because the formatter realigns lines
    number = int(row["line"])
    old = " ".join(row["old"].split())
    if 0 < number <= len(lines) and " ".join(lines[number - 1].split()) == old:
        return number - 1
    matches = [i for i, line in enumerate(lines) if " ".join(line.split()) == old]
    if not matches:
        return None
    return min(matches, key=lambda i: abs(i + 1 - number))


def run_one(row, args, lists):
    start = time.monotonic()
    test = row["test"]
    if CANCEL.is_set():
        return row, "cancelled", "", 0.0

    # Check that the test exists and reads the mutated file
    if test not in lists:
        return row, "no test", f"{test} is not in the test list", 0.0
    if row["file"] not in list_words(args.root, lists[test]):
        return row, "no test", f"{test} does not read {row['file']}", 0.0
    tree = pathlib.Path(args.build) / row["id"]
    copy_tree(args.root, tree, args.build)

    # Apply the new text in place of the old line
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate([line.rstrip("\n") for line in lines], row)
    if index is None:
        return row, "line gone", "old text not found", 0.0
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    moved = "" if index + 1 == int(row["line"]) else f"line moved to {index + 1}; "

    # Build, then run the row's test
    status = run_make(tree, ["lint-slang"], args, tree / "build_check.log")
    if status == "time-out":
        return row, "time-out", f"{moved}build check ran past {args.timeout} s", \
            time.monotonic() - start
    if status != 0:
        return row, "not built", f"{moved}see {tree / 'build_check.log'}", \
            time.monotonic() - start
    log = test_log(tree, test, args)
    status = run_make(tree, [f"t-{test}-{args.target}"], args, tree / "make.log", watch=log)
    elapsed = time.monotonic() - start
    if status == "time-out":
        return row, "time-out", f"{moved}ran past {args.timeout} s", elapsed

    # Count a cut log as a kill only if the testbench had reported a failure
    if status == "log limit":
        detail = first_failure(log)
        os.truncate(log, args.log_limit << 20)
        if not detail:
            return row, "log limit", f"{moved}log passed {args.log_limit} MB", elapsed
        return row, "killed", f"{moved}log cut at {args.log_limit} MB; {detail}", elapsed
    if status == "failed":
        line, _ = new_failure(log, args.stop_on, 0)
        return row, "killed", f"{moved}stopped at {line.strip()[:100]}", elapsed
    ok, note = judge(log)
    if ok and proof_recipe(args.root, row["id"]):
        state, proof = prove(row, args, tree)
        return row, state, f"{moved}{note}; {proof}", time.monotonic() - start
    if ok:
        return row, "survived", moved + note, elapsed
    detail = first_failure(log) if log.exists() else ""
    return row, "killed", moved + "; ".join(x for x in (note, detail) if x), elapsed


def proof_recipe(root, ident):
    """Return the proof file of a row, or None."""
    found = [root / PROOFS / f"{ident}.{kind}" for kind in PROOF_KINDS]
    found = [path for path in found if path.exists()]
    if len(found) > 1:
        sys.exit(f"run: {ident} has more than one proof ({' '.join(p.name for p in found)})")
    return found[0] if found else None


def formal_proofs(root):
    """Return the proofs that make formal runs, from FORMAL_PROOFS of the Makefile."""
    text = (root / "Makefile").read_text().replace("\\\n", " ")
    match = re.search(r"^FORMAL_PROOFS\s*:?=(.*)$", text, re.M)
    return match.group(1).split() if match else []


def run_step(command, cwd, log, deadline):
    """Run one proof step into its log. Return the status or "time-out", and processor seconds."""
    with log.open("w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                return process.returncode, usage.ru_utime + usage.ru_stime
            if time.monotonic() > deadline or CANCEL.is_set():
                os.killpg(process.pid, signal.SIGKILL)
                _, _, usage = os.wait4(process.pid, 0)
                process.returncode = -9
                state = "cancelled" if CANCEL.is_set() else "time-out"
                return state, usage.ru_utime + usage.ru_stime
            time.sleep(0.2)


def cut_outputs(path):
    """Count the output bits of a module in an RTLIL file."""
    bits = 0
    for line in path.read_text().splitlines():
        words = line.split()
        if words[:1] == ["wire"] and "output" in words:
            bits += int(words[words.index("width") + 1]) if "width" in words else 1
    return bits


def undefined_bits(path):
    """Count the x bits of the constants in an RTLIL file, and its $shiftx cells."""
    bits = shifts = 0
    constant = re.compile(r"\b\d+'([01xzm-]+)")
    for line in path.read_text().splitlines():
        words = line.split()
        if words[:1] == ["connect"]:
            bits += sum(found.count("x") for found in constant.findall(line))
        elif words[:2] == ["cell", "$shiftx"]:
            shifts += 1
    return bits, shifts


# Second step of a cut proof, on the cut copies gold.il and gate.il. Undefined bits are set
# to zero before any optimization, so that no pass can choose them differently in the
# two copies, and again after techmap for the bits that a select past its vector gives.
MITER = [
    "read_rtlil gold.il",
    "read_rtlil gate.il",
    "miter -equiv -flatten gold gate miter",
    "hierarchy -top miter",
    "flatten",
    "write_rtlil miter.il",
    "setundef -zero",
    "wreduce",
    "opt -fast",
    "techmap",
    "setundef -zero",
    "aigmap",
    "write_aiger miter.aig",
]


def cut(recipe, name, where, folder, deadline):
    """Cut one copy by the recipe into folder/name.il. Return (passed, processor seconds)."""
    command = ["yosys", "-q", "-l", str(folder / f"{name}.log"), "-s", str(recipe), "-p",
               f"check -assert; rename -top {name}; write_rtlil {folder / name}.il"]
    status, seconds = run_step(command, where, folder / f"{name}.out", deadline)
    return status == 0 and (folder / f"{name}.il").exists(), seconds


def prove_cut(row, args, tree, recipe, folder, deadline):
    """Prove a cut miter of the unmutated and the mutated file. Return (passed, note)."""
    text = recipe.read_text()
    if not re.search(rf"(^|\s){re.escape(row['file'])}(\s|$)", text):
        return False, f"{recipe.name} does not read {row['file']}"
    if (tree / row["file"]).read_text() == (args.root / row["file"]).read_text():
        return False, f"the copy's {row['file']} is not mutated"
    times = []

    # Cut gold in the repository, once for every recipe with the same commands, and gate in
    # the mutant's copy
    commands = "\n".join(line for line in text.splitlines() if not line.startswith("#"))
    key = hashlib.sha1(commands.encode()).hexdigest()[:12]
    shared = pathlib.Path(args.build) / "proof_gold" / key
    with GOLD_LOCK:
        lock = GOLD_CUTS.setdefault(key, threading.Lock())
    with lock:
        if not (shared / "gold.il").exists():
            shared.mkdir(parents=True, exist_ok=True)
            passed, seconds = cut(recipe, "gold", args.root, shared, deadline)
            times.append(f"gold cut {seconds:.0f} s")
            if not passed:
                return False, f"gold cut failed, see {shared / 'gold.log'}"
        else:
            times.append("gold cut reused")
    shutil.copy(shared / "gold.il", folder / "gold.il")
    passed, seconds = cut(recipe, "gate", tree, folder, deadline)
    times.append(f"gate cut {seconds:.0f} s")
    if not passed:
        return False, f"gate cut failed, see {folder / 'gate.log'}"
    bits = cut_outputs(folder / "gold.il")
    if not bits:
        return False, "the cut compares no value"

    # Build the miter and map it to an AIG
    status, seconds = run_step(["yosys", "-q", "-l", "miter.log", "-p", "; ".join(MITER)],
                               folder, folder / "miter.out", deadline)
    times.append(f"miter {seconds:.0f} s")
    if status != 0:
        return False, f"miter ended with {status}, see {folder / 'miter.log'}"
    undefined, shifts = undefined_bits(folder / "miter.il")
    with (folder / "miter.aig").open("rb") as handle:
        header = handle.readline().split()
    if len(header) < 6 or header[0] != b"aig":
        return False, "no AIGER header in miter.aig"
    latches, outputs = int(header[3]), int(header[4])
    if outputs != 1 or len(header) > 6 and any(int(word) for word in header[6:]):
        return False, f"miter.aig has {outputs} outputs and other properties, one output expected"
    if latches:
        return False, f"the miter keeps {latches} registers, and a cut proof takes none"

    # Prove the miter output constant zero
    abc = "read_aiger miter.aig; print_stats; &get -n; &cec -m"
    status, seconds = run_step(["yosys-abc", "-c", abc], folder, folder / "abc.log", deadline)
    times.append(f"ABC {seconds:.0f} s")
    answer = re.findall(r"^Networks are (equivalent|NOT EQUIVALENT|UNDECIDED)",
                        (folder / "abc.log").read_text(errors="replace"), re.M)
    summary = f"{bits} bits compared, {undefined} x bits and {shifts} shiftx cells, " \
              f"{', '.join(times)}"
    if status != 0 or answer != ["equivalent"]:
        found = answer[0].lower() if answer else f"no answer (exit {status})"
        return False, f"ABC &cec gave {found}; {summary}"
    return True, f"cut proof, ABC &cec; {summary}"


def prove_sby(row, args, tree, recipe, folder, deadline):
    """Run every task of a SymbiYosys miter of the unmutated and the mutated file."""
    gold = (args.root / row["file"]).read_text()
    module = re.search(r"^module\s+(\w+)", gold, re.M)
    if not module:
        return False, f"no module in {row['file']}"
    (folder / "gold.sv").write_text(gold)
    gate, count = re.subn(rf"^module\s+{module.group(1)}\b", f"module {module.group(1)}_gate",
                          (tree / row["file"]).read_text(), count=1, flags=re.M)
    if not count:
        return False, f"no module {module.group(1)} in the mutated {row['file']}"
    (folder / "gate.sv").write_text(gate)
    tasks = re.search(r"^\[tasks\]\n(.*?)(?:^\[|\Z)", recipe.read_text(), re.M | re.S)
    tasks = tasks.group(1).split() if tasks else [""]
    times = []
    for task in tasks:
        name = f"{row['id']}_{task}" if task else row["id"]
        command = ["sby", "-f", "-d", name, str(recipe)] + ([task] if task else [])
        status, seconds = run_step(command, folder, folder / f"{name}.out", deadline)
        times.append(f"{task or 'proof'} {seconds:.0f} s")
        if status != 0 or not (folder / name / "PASS").exists():
            return False, f"SymbiYosys task {task or 'proof'} ended with {status}, " \
                          f"see {folder / name}; {', '.join(times)}"
    return True, f"SymbiYosys miter, tasks {' '.join(tasks)}; {', '.join(times)}"


def prove(row, args, tree):
    """Run the proof of a surviving row on its mutated copy. Return (state, note)."""
    recipe = proof_recipe(args.root, row["id"])
    if recipe.suffix == ".formal":
        names = [word for line in recipe.read_text().splitlines()
                 if not line.startswith("#") for word in line.split()]
        if not names:
            return "survived", f"{recipe.name} names no proof of make formal"
        listed = formal_proofs(args.root)
        for name in names:
            if name not in listed:
                return "survived", f"{name} of {recipe.name} is not in FORMAL_PROOFS"
            if not (args.root / "dv" / "formal" / f"{name}.sby").exists():
                return "survived", f"no dv/formal/{name}.sby"
        return "proved", f"rests on {' and '.join(names)} of make formal, which this run does not run"
    folder = tree / "build" / "proof"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    deadline = time.monotonic() + args.proof_timeout
    method = prove_cut if recipe.suffix == ".ys" else prove_sby
    try:
        passed, note = method(row, args, tree, recipe, folder, deadline)
    except OSError as error:
        return "survived", f"proof could not run: {error}"
    if time.monotonic() > deadline:
        return "survived", f"proof ran past {args.proof_timeout} s; {note}"
    return ("proved", note) if passed else ("survived", f"proof failed: {note}")


def run_seconds(log):
    """Return the wall-clock seconds that make test recorded at the end of a log, or 0."""
    if not log.exists():
        return 0
    for line in reversed(log.read_text(errors="replace").splitlines()):
        if line.startswith("seconds="):
            return int(line.partition("=")[2])
    return 0


def baseline(tests, args, lists, seconds):
    """Check that each test passes unmutated, from its log of this tree or on a copy."""
    tests = sorted(test for test in tests if test in lists)
    problems = []

    # Take the tests that have a log of this tree
    if args.baseline_logs:
        for test in list(tests):
            log = pathlib.Path(args.baseline_logs) / f"{test}_{args.target}.log"
            if not log.exists():
                continue
            ok, note = judge(log)
            seconds[test] = run_seconds(log)
            print(f"run: baseline {test} {'passed' if ok else 'FAILED'} in {log}: {note}", flush=True)
            if not ok:
                problems.append(f"baseline {test} fails ({note})")
            tests.remove(test)

    # Run the others on an unmutated copy
    tree = pathlib.Path(args.build) / "baseline"
    copy_tree(args.root, tree, args.build)
    goals = ["lint-slang"] + [f"t-{test}-{args.target}" for test in tests]
    print(f"run: baseline {' '.join(goals)}", flush=True)
    status = run_make(tree, goals, args, tree / "make.log")
    if status == "time-out":
        return problems + [f"baseline ran past {args.timeout} s"]
    if status != 0:
        return problems + [f"baseline build check or make failed, see {tree / 'make.log'}"]
    for test in tests:
        ok, note = judge(test_log(tree, test, args))
        seconds[test] = run_seconds(test_log(tree, test, args))
        print(f"run: baseline {test} {'passed' if ok else 'FAILED'}: {note}", flush=True)
        if not ok:
            problems.append(f"baseline {test} fails ({note})")
    return problems


def expected_survivors(path):
    """Return the mutant identifiers that the list of known failures names."""
    if not path or not pathlib.Path(path).exists():
        return set()
    return set(re.findall(r"\bm\d+\b", pathlib.Path(path).read_text()))


def interrupted(signum, frame):
    raise KeyboardInterrupt


def run(args):
    table = pathlib.Path(args.table)
    rows = read_table(table)
    if not rows:
        sys.exit(f"run: no rows in {table}")
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    waivers = read_waivers(pathlib.Path(args.waivers))
    recipes = {row["id"]: proof_recipe(args.root, row["id"]) for row in rows}
    recipes = {ident: path for ident, path in recipes.items() if path}
    partial = sorted(set(waivers) & set(recipes))
    if partial:
        print(f"run: {' '.join(partial)} waived, each only if its partial proof passes", flush=True)
    lists = bench_lists(args.root)
    pathlib.Path(args.build).mkdir(parents=True, exist_ok=True)
    shutil.rmtree(pathlib.Path(args.build) / "proof_gold", ignore_errors=True)
    print(f"run: {len(rows)} mutants with {args.jobs} jobs, {args.timeout} s each, "
          f"{len(recipes)} with a proof of {args.proof_timeout} s at most", flush=True)
    if not rows:
        sys.exit("run: no rows selected")

    # Check that every test passes unmutated
    signal.signal(signal.SIGTERM, interrupted)
    seconds = {}
    try:
        problems = baseline({row["test"] for row in rows}, args, lists, seconds)
    except KeyboardInterrupt:
        sys.exit("run: interrupted, no result")
    if problems:
        for problem in problems:
            print(f"run: {problem}")
        print(f"mutants: 0 passed, {len(rows)} failed; {len(rows)} rows not run")
        sys.exit(1)

    # Start the longest runs first, so that the last ones to finish are short. A
    # mutant that is expected to survive runs its test to the end, and a killed
    # one usually stops in the first half of it.
    survivors = set(waivers) | set(recipes) | expected_survivors(args.known_failures)

    def cost(row):
        return seconds.get(row["test"], 0) * (1.0 if row["id"] in survivors else 0.5)

    rows = sorted(rows, key=cost, reverse=True)
    print(f"run: order {' '.join(row['id'] for row in rows)}", flush=True)

    # Run the mutants in parallel, and stop every run on an interrupt
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, args, lists) for row in rows]
        try:
            for future in concurrent.futures.as_completed(futures):
                row, state, note, elapsed = future.result()
                # A waived row with a partial proof stays a survivor if that proof fails
                if row["id"] in waivers and (state == "proved" or
                                             (state == "survived" and row["id"] not in recipes)):
                    note = f"{note}; {waivers[row['id']]}"
                    state = "waived"
                results.append((row, state, note))
                print(f"mutant {row['id']} {row['file']}:{row['line']} {row['operator']} "
                      f"against {row['test']}: {state} in {elapsed:.1f} s"
                      + (f" ({note})" if note else ""), flush=True)
        except KeyboardInterrupt:
            CANCEL.set()
    if CANCEL.is_set():
        sys.exit("run: interrupted, no result")

    # Report by outcome
    results.sort(key=lambda item: int(item[0]["id"][1:]))
    count = {}
    for row, state, _ in results:
        count.setdefault(state, []).append(row["id"])
    for state in ("survived", "proved", "waived", "not built", "line gone", "time-out",
                  "log limit", "no test"):
        if state in count:
            print(f"run: {state}: {' '.join(count[state])}")
    if "not built" in count or "line gone" in count:
        print("run: rows that do not build or whose line is gone must leave the table")
    killed = len(count.get("killed", []))
    survived = len(count.get("survived", []))
    proved = len(count.get("proved", []))
    waived = len(count.get("waived", []))
    print(f"mutants: {killed} passed, {survived} failed; {len(results)} rows, {killed} killed, "
          f"{proved} proved, {waived} waived", flush=True)
    unmet = [s for s in ("survived", "not built", "line gone", "time-out", "log limit", "no test")
             if s in count]
    sys.exit(1 if unmet else 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=pathlib.Path, default=ROOT, help="repository to read")
    parser.add_argument("--table", help="mutant table (default ROOT/" + TABLE + ")")
    parser.add_argument("--build", default=None, help="work folder (default ROOT/build/mutants)")
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append drawn mutants to the table")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--files", nargs="*", default=[],
                             help="draw only from these RTL files (default every unit)")
    draw_parser.add_argument("--since", default=None,
                             help="draw only from RTL lines added or changed since this revision")

    run_parser = commands.add_parser("run", help="run mutants against their tests")
    run_parser.add_argument("--units", nargs="*", default=[])
    run_parser.add_argument("--ids", nargs="*", default=[])
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--timeout", type=int, default=600, help="wall clock per mutant, s")
    run_parser.add_argument("--proof-timeout", type=int, default=600,
                            help="wall clock of the proof of a surviving row, s")
    run_parser.add_argument("--log-limit", type=int, default=32, help="largest test log, MB")
    run_parser.add_argument("--seed", type=int, default=1, help="test seed")
    run_parser.add_argument("--target", choices=("sim", "verilator"), default="sim",
                            help="simulator of the test")
    run_parser.add_argument("--waivers", default=None)
    run_parser.add_argument("--known-failures", default=None,
                            help="list of known failures, whose mutant identifiers are expected to "
                                 "survive and are ordered by the whole length of their test")
    run_parser.add_argument("--baseline-logs", default=None,
                            help="test logs of this tree, which stand for the unmutated runs")
    run_parser.add_argument("--stop-on", default=None, type=re.compile,
                            help="pattern of the lines by which a testbench or the simulator "
                                 "reports a failed check, matched at the start of a line; a test "
                                 "is stopped and its mutant killed at the first such line")

    args = parser.parse_args()
    args.root = args.root.resolve()
    args.table = args.table or str(args.root / TABLE)
    args.build = str(pathlib.Path(args.build or args.root / "build" / "mutants").resolve())
    if args.command == "draw":
        draw(args)
    else:
        args.waivers = args.waivers or str(args.root / WAIVERS)
        run(args)


if __name__ == "__main__":
    main()

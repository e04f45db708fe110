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
import types

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from summarize import judge  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parent.parent
MUTANTS = ROOT / "dv" / "mutants"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
UNITS = {unit: unit for unit in "csr seq dma ingest gram chol chbuf mf trellis sweep llr mon".split()}
UNITS["isq"] = "chol"
CONTROL_UNITS = {"csr", "seq", "dma", "mon"}
UNIT_TESTS = {"dma": "tb_dma", "chol": "tb_chol", "chbuf": "tb_chbuf", "trellis": "tb_trellis",
              "sweep": "tb_lanes"}
CONTROL_WORDS = set("""state valid ready count ptr idx busy done last first full empty credit
    flight pending grant accept issue start stall cyc pass head tail free alloc phase pop push
    fire take room rd wr read write req ack en release stored used level""".split())
SKIP_FIRST = set("""localparam parameter typedef import module endmodule input output inout
    logic wire reg bit byte int integer genvar function task for package assert assume cover
    property sequence initial""".split())
OUTCOMES = ("survived", "proved", "waived", "not built", "line gone", "time-out", "log limit",
            "no test")
CANCEL = threading.Event()
GOLD_LOCK = threading.Lock()
GOLD_CUTS = {}

# Operators in draw order, each as old and new text
OPERATORS = [("==", "!="), ("!=", "=="), ("<", "<="), ("<=", "<"), (">", ">="), (">=", ">"),
             ("&&", "||"), ("||", "&&"), ("+", "-"), ("-", "+"), ("+ 1", ""), ("~", ""),
             ("!", ""), ("'1", "'0"), ("1'b1", "1'b0"), ("1'b0", "1'b1")]
OPERATOR_NAMES = [f"{old} to {new}" if new else f"{old} removed" for old, new in OPERATORS]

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
COMMENT = re.compile(r'"(?:\\[^\n]|[^"\\\n])*"|//[^\n]*|/\*.*?(?:\*/|\Z)', re.S)

# Second step of a cut proof. Undefined bits are set to zero before any optimization, so
# that no pass can choose them differently in the two copies, and again after techmap for
# the bits that a select past its vector gives.
MITER = ("read_rtlil gold.il; read_rtlil gate.il; miter -equiv -flatten gold gate miter; "
         "hierarchy -top miter; flatten; write_rtlil miter.il; setundef -zero; wreduce; "
         "opt -fast; techmap; setundef -zero; aigmap; write_aiger miter.aig")


def tokenize(code):
    tokens = [types.SimpleNamespace(kind=m.lastgroup, text=m.group(), start=m.start(),
                                    end=m.end(), masked=False, depth=0)
              for m in TOKEN.finditer(code) if m.lastgroup != "space"]

    # Mask ranges, constant selects, cast widths and system function arguments
    stack = []
    for index, token in enumerate(tokens):
        token.depth = len(stack)
        if token.text in ("(", "[", "{"):
            stack.append([index, token.text, index > 0 and tokens[index - 1].text[0] == "$"])
        elif token.text in (")", "]", "}") and stack:
            first, bracket, mask = stack.pop()
            token.depth = len(stack)
            mask = mask or index + 1 < len(tokens) and tokens[index + 1].text == "'"
            mask = mask or bracket == "[" and all(
                t.kind != "name" or t.text.split("::")[-1][:1].isupper()
                for t in tokens[first + 1:index])
            for inner in tokens[first:index + 1] if mask else []:
                inner.masked = True
        elif token.text in (":", "+:", "-:") and stack and stack[-1][1] == "[":
            stack[-1][2] = True

    # Mask an unclosed range that continues on the next line
    for first, _, mask in stack:
        for inner in tokens[first:] if mask else []:
            inner.masked = True
    return tokens


def operand_before(tokens, index):
    return index > 0 and (tokens[index - 1].kind in ("name", "number")
                          or tokens[index - 1].text in (")", "]", "}"))


def is_comparison(tokens, index):
    # Treat a top-level <= as an assignment unless a right-hand side has started
    return tokens[index].depth > 0 or any(
        t.depth == 0 and t.text in ("=", "<=", "?", "return") for t in tokens[:index])


def sites(old, new, tokens, code):
    """Return the places (start, end, new text) of one operator on a line."""
    found = []
    for i, t in enumerate(tokens):
        if t.masked:
            continue
        if old == "+ 1":
            after = tokens[i + 1] if i + 1 < len(tokens) else t
            if (t.text == "+" and operand_before(tokens, i) and after.kind == "number"
                    and ONE.match(after.text)):
                found.append((len(code[:t.start].rstrip(" ")), after.end, ""))
        elif t.text == old and (old not in ("+", "-") or operand_before(tokens, i)) and (
                old != "<=" or is_comparison(tokens, i)):
            found.append((t.start, t.end, new))
    return found


def code_lines(text):
    """Yield (number, code) with comments removed, leaving out simulation-only blocks."""
    text = COMMENT.sub(lambda m: m.group() if m.group()[0] == '"' else "\n" * m.group().count("\n"),
                       text)
    nesting = []
    for number, code in enumerate(text.splitlines(), 1):
        words = code.split()
        if words[:1] in (["`ifdef"], ["`ifndef"]):
            synthesis = words[1:2] == ["SYNTHESIS"]
            nesting.append([synthesis, synthesis and words[0] == "`ifndef"])
        elif words[:1] == ["`else"] and nesting:
            nesting[-1][1] = nesting[-1][0] and not nesting[-1][1]
        elif words[:1] == ["`endif"] and nesting:
            nesting.pop()
        elif not any(skip for _, skip in nesting) and not code.strip().startswith("`"):
            yield number, code


def classify(unit, tokens):
    """Judge an assignment by its target, any other line by every name in it."""
    names = [t for t in tokens if t.kind == "name"]
    for i, token in enumerate(tokens):
        if token.depth == 0 and (token.text == "=" or
                                 token.text == "<=" and not is_comparison(tokens, i)):
            names = [t for t in tokens[:i]
                     if t.kind == "name" and t.depth == 0 and t.text != "assign"]
            break
    control = unit in CONTROL_UNITS or any(
        set(re.sub(r"_[qdio]$|_n[io]?$", "", t.text).lower().split("_")) & CONTROL_WORDS
        for t in names)
    return "control" if control else "datapath"


def candidates():
    """Return the candidate lines, in file and line order."""
    found = []
    for path in sorted((ROOT / "rtl").glob("vol_*.sv")):
        words = path.stem.split("_")
        unit = UNITS.get(words[1]) if len(words) > 1 else None
        if unit is None:
            continue
        text = path.read_text()
        lines = text.splitlines()
        in_typedef = in_params = False
        for number, code in code_lines(text):
            line = code.strip()

            # Skip type bodies, parameter overrides, generate conditions and reset conditions
            if not line:
                continue
            if in_typedef or line.startswith("typedef") and not line.endswith(";"):
                in_typedef = not in_typedef or not re.match(r"^}\s*\w+\s*;", line)
                continue
            if in_params or re.match(r"^\w+\s*#\($", line):
                in_params = not in_params or not line.startswith(")")
                continue
            if re.search(r"begin\s*:\s*gen_|\$(error|fatal|warning|info|display)", line) or \
                    re.match(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*\w*rst\w*\s*\)", line):
                continue
            tokens = tokenize(code)
            if not tokens or tokens[0].text in SKIP_FIRST:
                continue

            # Keep the line if an operator applies
            places = {name: sites(old, new, tokens, code)
                      for name, (old, new) in zip(OPERATOR_NAMES, OPERATORS)}
            places = {name: found_sites for name, found_sites in places.items() if found_sites}
            if places:
                found.append({"file": str(path.relative_to(ROOT)), "line": number, "unit": unit,
                              "kind": classify(unit, tokens), "old": lines[number - 1].strip(),
                              "code": code, "sites": places})
    return found


def mutate(candidate, seed):
    """Pick the fault of a drawn line. Return (operator, new line)."""
    rng = random.Random(f"{seed}:{candidate['file']}:{candidate['line']}")
    order = list(range(len(OPERATORS)))
    rng.shuffle(order)
    name = next(OPERATOR_NAMES[i] for i in order if OPERATOR_NAMES[i] in candidate["sites"])
    start, end, text = rng.choice(candidate["sites"][name])
    code = candidate["code"]
    new = (code[:start] + text + code[end:])[len(code) - len(code.lstrip()):]
    return name, (new.rstrip() + candidate["old"][len(code.strip()):]).strip()


def read_table(path):
    if not path.exists():
        return []
    with path.open(newline="") as handle:
        return list(csv.DictReader(handle))


def changed_lines(revision):
    """Return the RTL lines added or changed since a revision, by file."""
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", revision, "--", "rtl"],
                          capture_output=True, text=True, check=True).stdout
    changed = {}
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            start, count = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line).groups()
            changed.setdefault(path, set()).update(
                range(int(start), int(start) + int(count if count is not None else 1)))
    return changed


def draw(args):
    table = pathlib.Path(args.table)
    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    rows = read_table(table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    taken |= {(row["file"], row["old"]) for row in rows}

    # Collect the candidate lines that no row holds
    pool = [c for c in candidates()
            if (c["file"], c["line"]) not in taken and (c["file"], c["old"]) not in taken]
    if args.files:
        pool = [c for c in pool if c["file"] in args.files]
    if args.since:
        changed = changed_lines(args.since)
        pool = [c for c in pool if c["line"] in changed.get(c["file"], set())]
    by_key = {f"{c['file']}:{c['line']}": c for c in pool}
    print(f"draw: {len(pool)} candidate lines in "
          f"{len({c['file'] for c in pool})} files, seed {args.seed}")

    # Draw half of the count from each group with shuf
    drawn = []
    for kind, count in (("control", args.count // 2), ("datapath", args.count - args.count // 2)):
        keys = [f"{c['file']}:{c['line']}" for c in pool if c["kind"] == kind]
        listing = build / f"candidates_{kind}.txt"
        listing.write_text("".join(key + "\n" for key in keys))
        if len(keys) < count:
            sys.exit(f"draw: only {len(keys)} {kind} lines for {count} mutants")
        picked = subprocess.run(
            ["bash", "-c", f"shuf -n {count} --random-source=<(yes {args.seed}) {listing}"],
            capture_output=True, text=True, check=True).stdout.split()
        print(f"draw: {count} of {len(keys)} {kind} lines")
        drawn += [by_key[key] for key in picked]

    # Pick each line's fault and append the rows
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    new_rows = []
    for offset, c in enumerate(drawn):
        operator, new = mutate(c, args.seed)
        new_rows.append({"id": f"m{next_id + offset:02d}", "unit": c["unit"], "file": c["file"],
                         "line": c["line"], "kind": c["kind"], "operator": operator,
                         "old": c["old"], "new": new, "test": UNIT_TESTS.get(c["unit"], "tb_top")})
    table.parent.mkdir(parents=True, exist_ok=True)
    with table.open("a" if rows else "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        if not rows:
            writer.writeheader()
        writer.writerows(new_rows)
    for row in new_rows:
        print(f"{row['id']} {row['kind']:8s} {row['file']}:{row['line']} {row['operator']}")
    print(f"draw: {len(new_rows)} rows appended to {table}")


def read_waivers(path):
    waivers = {}
    for line in path.read_text().splitlines() if path.exists() else []:
        ident, _, reason = line.strip().partition(" ")
        if not ident or ident.startswith("#"):
            continue
        if not reason.strip():
            sys.exit(f"run: waiver {ident} has no reason")
        if reason.startswith("proved"):
            sys.exit(f"run: {ident} is listed as proved in {path}, but only a proof "
                     f"that runs here (dv/mutants/{ident}.*) makes a row proved")
        waivers[ident] = reason.strip()
    if len(waivers) > 2:
        sys.exit(f"run: {len(waivers)} waivers, at most 2 are allowed")
    return waivers


def proof_file(ident):
    found = [MUTANTS / f"{ident}.{kind}" for kind in ("ys", "sby", "formal")]
    found = [path for path in found if path.exists()]
    if len(found) > 1:
        sys.exit(f"run: {ident} has more than one proof ({' '.join(p.name for p in found)})")
    return found[0] if found else None


def list_words(path):
    """Return every word of a file list, with the lists it names by -f."""
    found = (ROOT / path).read_text().split()
    return found + [word for i in range(len(found) - 1) if found[i] == "-f"
                    for word in list_words(found[i + 1])]


def bench_lists():
    """Map each bench of the test list to its file list."""
    text = (ROOT / "dv" / "tests.mk").read_text()
    lists = dict(re.findall(r"\$\(call bench,(\w+),([^,]+),", text))
    top = re.search(r"^TOP_F := (\S+)", text, re.M)
    if top and re.search(r"^t-tb_top-sim:", text, re.M):
        lists["tb_top"] = top.group(1)
    return lists


def copy_tree(target, build):
    skip = shutil.ignore_patterns(".git", "build", "__pycache__", "*.log", "*.pyc")
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(ROOT, target, symlinks=True, ignore=lambda folder, names: set(
        skip(folder, names)) | {name for name in names if os.path.join(folder, name) == build})


def stop_line(log, pattern, offset=0):
    """Return the first complete line from offset on that the pattern matches, and the next offset."""
    with log.open("rb") as handle:
        handle.seek(offset)
        text = handle.read()
    complete = text.rfind(b"\n") + 1
    found = [line for line in text[:complete].decode(errors="replace").splitlines()
             if pattern.match(line)]
    return (found[0] if found else ""), offset + complete


def first_failure(log):
    pattern = re.compile(r"fail|error|mismatch|timeout|no progress", re.I)
    result = re.compile(r"\d+ passed, \d+ failed")
    with log.open(errors="replace") as handle:
        found = (line for line in handle if pattern.search(line) and not result.search(line))
        return next(found, "").strip()[:100]


def execute(command, log, limit, cwd=None, watch=None, args=None):
    """Run a command in its own process group. Return its status and processor seconds.

    A run is stopped at its time limit, and a run with watch also when that test log passes
    the log limit or has a line of the stop pattern, and its status then says why.
    """
    deadline = time.monotonic() + limit
    offset = 0
    state = None
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
    while not state:

        # Wait half a second for the end, then check the limits
        for _ in range(10):
            done, status, usage = os.wait4(process.pid, os.WNOHANG)
            if done:
                process.returncode = os.waitstatus_to_exitcode(status)
                return process.returncode, usage.ru_utime + usage.ru_stime
            time.sleep(0.05)
        if watch and watch.exists():
            if watch.stat().st_size > args.log_limit << 20:
                state = "log limit"
            elif args.stop_on:
                line, offset = stop_line(watch, args.stop_on, offset)
                state = "failed" if line else None
        state = state or ("time-out" if time.monotonic() > deadline else None)
        state = state or ("cancelled" if CANCEL.is_set() else None)

    # Stop the whole process group, then reap it
    os.killpg(process.pid, signal.SIGKILL)
    _, _, usage = os.wait4(process.pid, 0)
    process.returncode = -signal.SIGKILL
    return state, usage.ru_utime + usage.ru_stime


def run_make(tree, goals, args, log, watch=None):
    # Name the log folder, because a LOGS of the calling make would reach this one
    command = ["make", "--no-print-directory", "-C", str(tree), "BUILD=build", "LOGS=build/logs",
               "JOBS=1", f"SEED={args.seed}"] + goals
    return execute(command, log, args.timeout, watch=watch, args=args)[0]


def test_log(tree, test, args):
    return tree / "build" / "logs" / f"{test}_{args.target}.log"


def run_one(row, args, benches):
    """Apply a row to its own copy and run its test, then its proof. Return (state, note)."""
    if CANCEL.is_set():
        return "cancelled", ""
    if row["test"] not in benches:
        return "no test", f"{row['test']} is not in the test list"
    if row["file"] not in list_words(benches[row["test"]]):
        return "no test", f"{row['test']} does not read {row['file']}"
    tree = pathlib.Path(args.build) / row["id"]
    copy_tree(tree, args.build)

    # Find the old text on its line or the nearest line with the same text, ignoring spacing
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    matches = [i for i, line in enumerate(lines) if line.split() == row["old"].split()]
    if not matches:
        return "line gone", "old text not found"
    index = min(matches, key=lambda i: abs(i + 1 - number))
    lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"] + "\n"
    path.write_text("".join(lines))
    moved = "" if index + 1 == number else f"line moved to {index + 1}; "

    # Check the build, then run the row's test
    status = run_make(tree, ["lint-slang"], args, tree / "build_check.log")
    if status == "time-out":
        return "time-out", f"{moved}build check ran past {args.timeout} s"
    if status != 0:
        return "not built", f"{moved}see {tree / 'build_check.log'}"
    log = test_log(tree, row["test"], args)
    status = run_make(tree, [f"t-{row['test']}-{args.target}"], args, tree / "make.log", log)
    if status == "time-out":
        return "time-out", f"{moved}ran past {args.timeout} s"

    # Count a cut log as a kill only if the testbench had reported a failure
    if status == "log limit":
        detail = first_failure(log)
        os.truncate(log, args.log_limit << 20)
        if not detail:
            return "log limit", f"{moved}log passed {args.log_limit} MB"
        return "killed", f"{moved}log cut at {args.log_limit} MB; {detail}"
    if status == "failed":
        return "killed", f"{moved}stopped at {stop_line(log, args.stop_on)[0].strip()[:100]}"
    ok, note = judge(log)
    if not ok:
        detail = first_failure(log) if log.exists() else ""
        return "killed", moved + "; ".join(x for x in (note, detail) if x)
    if not proof_file(row["id"]):
        return "survived", moved + note
    state, proof = prove(row, args, tree)
    return state, f"{moved}{note}; {proof}"


def prove(row, args, tree):
    """Run the proof of a row whose test passed. Return (state, note)."""
    proof = proof_file(row["id"])
    if proof.suffix == ".formal":
        names = [w for line in proof.read_text().splitlines() if line[:1] != "#" for w in line.split()]
        listed = re.search(r"^FORMAL_PROOFS\s*:?=(.*)$",
                           (ROOT / "Makefile").read_text().replace("\\\n", " "), re.M)
        listed = listed.group(1).split() if listed else []
        for name in names:
            if name not in listed:
                return "survived", f"{name} of {proof.name} is not in FORMAL_PROOFS"
            if not (ROOT / "dv" / "formal" / f"{name}.sby").exists():
                return "survived", f"no dv/formal/{name}.sby"
        if not names:
            return "survived", f"{proof.name} names no proof of make formal"
        return "proved", f"rests on {' and '.join(names)} of make formal, which this run does not run"
    folder = tree / "build" / "proof"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    deadline = time.monotonic() + args.proof_timeout
    try:
        prover = prove_cut if proof.suffix == ".ys" else prove_sby
        passed, note = prover(row, args, tree, proof, folder, deadline)
    except OSError as error:
        return "survived", f"proof could not run: {error}"
    if time.monotonic() > deadline:
        return "survived", f"proof ran past {args.proof_timeout} s; {note}"
    return ("proved", note) if passed else ("survived", f"proof failed: {note}")


def step(command, cwd, log, deadline):
    return execute(command, log, deadline - time.monotonic(), cwd=cwd)


def cut(proof, name, where, folder, deadline):
    """Cut one copy by the proof file into folder/name.il. Return (passed, processor seconds)."""
    command = ["yosys", "-q", "-l", str(folder / f"{name}.log"), "-s", str(proof), "-p",
               f"check -assert; rename -top {name}; write_rtlil {folder / name}.il"]
    status, seconds = step(command, where, folder / f"{name}.out", deadline)
    return status == 0 and (folder / f"{name}.il").exists(), seconds


def prove_cut(row, args, tree, proof, folder, deadline):
    """Prove a cut miter of the unmutated and the mutated file. Return (passed, note)."""
    text = proof.read_text()
    if not re.search(rf"(^|\s){re.escape(row['file'])}(\s|$)", text):
        return False, f"{proof.name} does not read {row['file']}"
    if (tree / row["file"]).read_text() == (ROOT / row["file"]).read_text():
        return False, f"the copy's {row['file']} is not mutated"
    times = []

    # Cut gold in the repository, once for every proof file with the same commands
    commands = "\n".join(line for line in text.splitlines() if not line.startswith("#"))
    shared = pathlib.Path(args.build) / "proof_gold" / hashlib.sha1(commands.encode()).hexdigest()[:12]
    with GOLD_LOCK:
        lock = GOLD_CUTS.setdefault(shared, threading.Lock())
    with lock:
        if (shared / "gold.il").exists():
            times.append("gold cut reused")
        else:
            shared.mkdir(parents=True, exist_ok=True)
            passed, seconds = cut(proof, "gold", ROOT, shared, deadline)
            times.append(f"gold cut {seconds:.0f} s")
            if not passed:
                return False, f"gold cut failed, see {shared / 'gold.log'}"
    shutil.copy(shared / "gold.il", folder / "gold.il")

    # Cut gate in the row's copy, and count the compared bits
    passed, seconds = cut(proof, "gate", tree, folder, deadline)
    times.append(f"gate cut {seconds:.0f} s")
    if not passed:
        return False, f"gate cut failed, see {folder / 'gate.log'}"
    bits = sum(int(words[words.index("width") + 1]) if "width" in words else 1
               for words in map(str.split, (folder / "gold.il").read_text().splitlines())
               if words[:1] == ["wire"] and "output" in words)
    if not bits:
        return False, "the cut compares no value"

    # Build the miter, count its x bits and $shiftx cells, and check its AIG
    status, seconds = step(["yosys", "-q", "-l", "miter.log", "-p", MITER], folder,
                           folder / "miter.out", deadline)
    times.append(f"miter {seconds:.0f} s")
    if status != 0:
        return False, f"miter ended with {status}, see {folder / 'miter.log'}"
    miter = (folder / "miter.il").read_text().splitlines()
    undefined = sum(found.count("x") for line in miter if line.split()[:1] == ["connect"]
                    for found in re.findall(r"\b\d+'([01xzm-]+)", line))
    shifts = sum(line.split()[:2] == ["cell", "$shiftx"] for line in miter)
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
    status, seconds = step(["yosys-abc", "-c", abc], folder, folder / "abc.log", deadline)
    times.append(f"ABC {seconds:.0f} s")
    answer = re.findall(r"^Networks are (equivalent|NOT EQUIVALENT|UNDECIDED)",
                        (folder / "abc.log").read_text(errors="replace"), re.M)
    summary = f"{bits} bits compared, {undefined} x bits and {shifts} shiftx cells, {', '.join(times)}"
    if status != 0 or answer != ["equivalent"]:
        found = answer[0].lower() if answer else f"no answer (exit {status})"
        return False, f"ABC &cec gave {found}; {summary}"
    return True, f"cut proof, ABC &cec; {summary}"


def prove_sby(row, args, tree, proof, folder, deadline):
    """Run every task of a SymbiYosys miter of the unmutated and the mutated file."""
    gold = (ROOT / row["file"]).read_text()
    module = re.search(r"^module\s+(\w+)", gold, re.M)
    if not module:
        return False, f"no module in {row['file']}"
    (folder / "gold.sv").write_text(gold)
    gate, count = re.subn(rf"^module\s+{module.group(1)}\b", f"module {module.group(1)}_gate",
                          (tree / row["file"]).read_text(), count=1, flags=re.M)
    if not count:
        return False, f"no module {module.group(1)} in the mutated {row['file']}"
    (folder / "gate.sv").write_text(gate)
    tasks = re.search(r"^\[tasks\]\n(.*?)(?:^\[|\Z)", proof.read_text(), re.M | re.S)
    tasks = tasks.group(1).split() if tasks else [""]
    times = []
    for task in tasks:
        name = f"{row['id']}_{task}" if task else row["id"]
        command = ["sby", "-f", "-d", name, str(proof)] + ([task] if task else [])
        status, seconds = step(command, folder, folder / f"{name}.out", deadline)
        times.append(f"{task or 'proof'} {seconds:.0f} s")
        if status != 0 or not (folder / name / "PASS").exists():
            return False, f"SymbiYosys task {task or 'proof'} ended with {status}, " \
                          f"see {folder / name}; {', '.join(times)}"
    return True, f"SymbiYosys miter, tasks {' '.join(tasks)}; {', '.join(times)}"


def baseline(tests, args, seconds):
    """Check that each test passes unmutated, from its log of this tree or on a copy."""
    problems = []

    def check(test, log, where=""):
        ok, note = judge(log)
        found = [line for line in log.read_text(errors="replace").splitlines()
                 if line.startswith("seconds=")] if log.exists() else []
        seconds[test] = int(found[-1].partition("=")[2]) if found else 0
        print(f"run: baseline {test} {'passed' if ok else 'FAILED'}{where}: {note}", flush=True)
        if not ok:
            problems.append(f"baseline {test} fails ({note})")

    # Take the tests that have a log of this tree
    for test in list(tests):
        log = pathlib.Path(args.baseline_logs or "") / f"{test}_{args.target}.log"
        if args.baseline_logs and log.exists():
            check(test, log, f" in {log}")
            tests.remove(test)

    # Run the others on an unmutated copy
    tree = pathlib.Path(args.build) / "baseline"
    copy_tree(tree, args.build)
    goals = ["lint-slang"] + [f"t-{test}-{args.target}" for test in tests]
    print(f"run: baseline {' '.join(goals)}", flush=True)
    status = run_make(tree, goals, args, tree / "make.log")
    if status == "time-out":
        return problems + [f"baseline ran past {args.timeout} s"]
    if status != 0:
        return problems + [f"baseline build check or make failed, see {tree / 'make.log'}"]
    for test in tests:
        check(test, test_log(tree, test, args))
    return problems


def run(args):
    rows = read_table(pathlib.Path(args.table))
    if not rows:
        sys.exit(f"run: no rows in {args.table}")
    rows = [row for row in rows if (not args.units or row["unit"] in args.units)
            and (not args.ids or row["id"] in args.ids)]
    waivers = read_waivers(pathlib.Path(args.waivers))
    proofs = {row["id"] for row in rows if proof_file(row["id"])}
    if set(waivers) & proofs:
        print(f"run: {' '.join(sorted(set(waivers) & proofs))} waived, each only if its partial "
              f"proof passes", flush=True)
    benches = bench_lists()
    pathlib.Path(args.build).mkdir(parents=True, exist_ok=True)
    shutil.rmtree(pathlib.Path(args.build) / "proof_gold", ignore_errors=True)
    print(f"run: {len(rows)} mutants with {args.jobs} jobs, {args.timeout} s each, "
          f"{len(proofs)} with a proof of {args.proof_timeout} s at most", flush=True)
    if not rows:
        sys.exit("run: no rows selected")

    # Stop every run on an interrupt, and give no result
    for number in (signal.SIGINT, signal.SIGTERM):
        signal.signal(number, lambda *_: CANCEL.set())

    # Check that every test passes unmutated
    seconds = {}
    problems = baseline(sorted({row["test"] for row in rows} & set(benches)), args, seconds)
    if CANCEL.is_set():
        sys.exit("run: interrupted, no result")
    if problems:
        for problem in problems:
            print(f"run: {problem}")
        print(f"mutants: 0 passed, {len(rows)} failed; {len(rows)} rows not run")
        sys.exit(1)

    # Start the longest runs first, so that the last ones to finish are short. A row that
    # is expected to survive runs its test to the end, and a killed one usually stops in
    # the first half of it.
    survivors = set(waivers) | proofs
    if args.known_failures and pathlib.Path(args.known_failures).exists():
        survivors |= set(re.findall(r"\bm\d+\b", pathlib.Path(args.known_failures).read_text()))
    rows.sort(key=lambda row: seconds.get(row["test"], 0) * (1 if row["id"] in survivors else 0.5),
              reverse=True)
    print(f"run: order {' '.join(row['id'] for row in rows)}", flush=True)

    # Run the mutants in parallel
    def timed(row):
        start = time.monotonic()
        return run_one(row, args, benches) + (time.monotonic() - start,)

    count = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(timed, row): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            state, note, elapsed = future.result()
            if CANCEL.is_set():
                continue

            # Keep a waived row with a partial proof a survivor if that proof fails
            if row["id"] in waivers and (state == "proved" or
                                         state == "survived" and row["id"] not in proofs):
                note, state = f"{note}; {waivers[row['id']]}", "waived"
            count.setdefault(state, []).append(row["id"])
            print(f"mutant {row['id']} {row['file']}:{row['line']} {row['operator']} against "
                  f"{row['test']}: {state} in {elapsed:.1f} s" + (f" ({note})" if note else ""),
                  flush=True)
    if CANCEL.is_set():
        sys.exit("run: interrupted, no result")

    # Report by outcome
    for state in OUTCOMES:
        if state in count:
            print(f"run: {state}: {' '.join(sorted(count[state], key=lambda i: int(i[1:])))}")
    if "not built" in count or "line gone" in count:
        print("run: rows that do not build or whose line is gone must leave the table")
    killed, survived, proved, waived = (len(count.get(state, []))
                                        for state in ("killed", "survived", "proved", "waived"))
    print(f"mutants: {killed} passed, {survived} failed; {len(rows)} rows, {killed} killed, "
          f"{proved} proved, {waived} waived", flush=True)
    sys.exit(1 if set(count) & set(OUTCOMES) - {"proved", "waived"} else 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(MUTANTS / "mutants.csv"), help="mutant table")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"), help="work folder")
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append drawn mutants to the table")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--files", nargs="*", default=[], help="draw only from these RTL files")
    draw_parser.add_argument("--since", help="draw only from RTL lines added or changed since REV")

    run_parser = commands.add_parser("run", help="run mutants against their tests")
    run_parser.add_argument("--units", nargs="*", default=[])
    run_parser.add_argument("--ids", nargs="*", default=[])
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--timeout", type=int, default=600, help="wall clock per make, s")
    run_parser.add_argument("--proof-timeout", type=int, default=600, help="wall clock per proof, s")
    run_parser.add_argument("--log-limit", type=int, default=32, help="largest test log, MB")
    run_parser.add_argument("--seed", type=int, default=1, help="test seed")
    run_parser.add_argument("--target", choices=("sim", "verilator"), default="sim")
    run_parser.add_argument("--waivers", default=str(MUTANTS / "waivers.txt"))
    run_parser.add_argument("--known-failures", help="list whose mutant names are run as survivors")
    run_parser.add_argument("--baseline-logs", help="test logs of this tree, for the unmutated runs")
    run_parser.add_argument("--stop-on", type=re.compile,
                            help="stop a test at its first line that this pattern matches at its "
                                 "start, and count its mutant killed")

    args = parser.parse_args()
    args.build = str(pathlib.Path(args.build).resolve())
    if args.command == "draw":
        draw(args)
    else:
        run(args)


if __name__ == "__main__":
    main()

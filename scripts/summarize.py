#!/usr/bin/env python3
"""Summarize the test logs of one make test run."""

import pathlib
import re
import sys

RESULT = re.compile(r"^\s*(?:[\w.-]+:\s*)?(\d+) passed, (\d+) failed")


def known_failures(path):
    names = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                names[name] = reason.strip()
    return names


def judge(log):
    """Return (ok, note) for one test log."""
    if not log.exists():
        return False, "no log"
    text = log.read_text(errors="replace").splitlines()
    exits = [line for line in text if line.startswith("exit=")]
    if not exits:
        return False, "no exit status"
    if exits[-1] != "exit=0":
        return False, exits[-1]
    counts = [RESULT.match(line) for line in text]
    counts = [match for match in counts if match]
    if not counts:
        return False, "no result line"
    passed = sum(int(match.group(1)) for match in counts)
    failed = sum(int(match.group(2)) for match in counts)
    if failed or not passed:
        return False, f"{passed} checks passed, {failed} failed"
    return True, f"{passed} checks passed"


def main():
    logs = pathlib.Path(sys.argv[1])
    known = known_failures(pathlib.Path(sys.argv[2]))
    expected = (logs / "expected.txt").read_text().split()
    passed = failed = known_failed = 0
    for name in expected:
        ok, note = judge(logs / f"{name}.log")
        if ok:
            passed += 1
            state = "pass"
        elif name in known:
            known_failed += 1
            state = "known failure"
            note = f"{note}; {known[name]}"
        else:
            failed += 1
            state = "FAIL"
        print(f"{name:32s} {state:14s} {note}")
    print(f"known failures listed in doc/known_issues.rst: {known_failed}")
    print(f"test: {passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

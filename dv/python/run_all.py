#!/usr/bin/env python3
"""Run every Python check of the reference model."""

import os
import subprocess
import sys
import time

# Keep bytecode caches out of the source tree
sys.dont_write_bytecode = True
os.environ["PYTHONDONTWRITEBYTECODE"] = "1"

import volmodel  # noqa: E402

CHECKS = ["check_mapping.py", "check_maxlog.py", "check_factor.py", "check_demod.py", "check_ber.py"]


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    results = []

    # Build the shared library once before the checks load it
    volmodel.load()

    for name in CHECKS:
        start = time.time()
        print("== " + name, flush=True)
        rc = subprocess.run([sys.executable, os.path.join(here, name)], cwd=here).returncode
        results.append((name, rc, time.time() - start))

    print("== summary")
    for name, rc, seconds in results:
        print("  %-18s %s  %5.1f s" % (name, "pass" if rc == 0 else "FAIL", seconds))
    failed = sum(1 for _, rc, _ in results if rc != 0)
    print("run_all: %d passed, %d failed" % (len(results) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

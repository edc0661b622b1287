#!/usr/bin/env python3
# =============================================================================
# summary.py : collect test results from the build folder
# =============================================================================
import argparse
import pathlib
import sys

parser = argparse.ArgumentParser()
parser.add_argument("build")
parser.add_argument("tests", nargs="*")
parser.add_argument("--xfail", default="")
args = parser.parse_args()

xfail = set(args.xfail.split())
passed, failed, known = [], [], []
for test in args.tests:
    result = pathlib.Path(args.build, "test", test, "result")
    outcome = result.read_text().strip() if result.exists() else "MISSING"
    if outcome == "PASS":
        passed.append(test)
    elif test in xfail:
        known.append(f"{test} ({outcome})")
    else:
        failed.append(f"{test} ({outcome})")

for line in known:
    print(f"known issue: {line}")
for line in failed:
    print(f"FAILED: {line}")
print(f"{len(passed)} passed, {len(failed)} failed")
sys.exit(1 if failed else 0)

#!/usr/bin/env python3
"""Runs each named test target and prints one summary line."""
import argparse
import os
import subprocess
import sys
import time

parser = argparse.ArgumentParser()
parser.add_argument("--make", default="make")
parser.add_argument("--known", default="dv/tests/known_failures.txt")
parser.add_argument("tests", nargs="*")
args = parser.parse_args()

known = {}
if os.path.exists(args.known):
    for line in open(args.known):
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()

if not args.tests:
    print("no tests registered")
    sys.exit(1)

passed, failed, known_failed, unexpected = [], [], [], []
os.makedirs("build/logs", exist_ok=True)
for name in args.tests:
    start = time.time()
    log = f"build/logs/{name}.log"
    with open(log, "w") as handle:
        rc = subprocess.call(args.make.split() + ["--no-print-directory", f"test-{name}"],
                             stdout=handle, stderr=subprocess.STDOUT)
    elapsed = time.time() - start
    if rc == 0:
        passed.append(name)
        if name in known:
            unexpected.append(name)
        print(f"PASS {name} ({elapsed:.0f} s)")
    elif name in known:
        known_failed.append(name)
        print(f"KNOWN-FAIL {name} ({elapsed:.0f} s): {known[name]}")
    else:
        failed.append(name)
        print(f"FAIL {name} ({elapsed:.0f} s), log {log}")
        with open(log) as handle:
            tail = handle.readlines()[-30:]
        sys.stdout.write("".join("    " + line for line in tail))

for name in unexpected:
    print(f"note: {name} is listed as a known failure but passed")
if known_failed:
    print(f"known failures, listed in {args.known}: {' '.join(known_failed)}")
print(f"{len(passed)} passed, {len(failed)} failed")
sys.exit(1 if failed else 0)

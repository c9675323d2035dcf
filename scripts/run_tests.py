#!/usr/bin/env python3
"""Runs the registered test targets in one parallel make and prints one summary line."""
import argparse
import os
import re
import subprocess
import sys
import time

parser = argparse.ArgumentParser()
parser.add_argument("--make", default="make")
parser.add_argument("--known", default="dv/tests/known_failures.txt")
parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
parser.add_argument("--log", default="build/logs/test.log")
parser.add_argument("--first", default="", help="targets to start ahead of the tests, such as shared builds")
parser.add_argument("--first-jobs", type=int, default=0, help="compile jobs of each --first target")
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

# Each test's own build runs two compile jobs, so the machine is filled by the
# test jobs. The shared builds go first on the command line, because make
# starts goals in order and a dozen tests wait for each of them.
os.makedirs(os.path.dirname(args.log), exist_ok=True)
first = args.first.split()
first_jobs = args.first_jobs or max(2, args.jobs)
command = args.make.split() + ["--no-print-directory", "-k", f"-j{args.jobs}", "--output-sync=target",
                               "JOBS=2", f"FIRST_JOBS={first_jobs}"] + first + \
    [f"test-{name}" for name in args.tests]
start = time.time()
with open(args.log, "w") as handle:
    rc = subprocess.call(command, stdout=handle, stderr=subprocess.STDOUT)
elapsed = time.time() - start
text = open(args.log, errors="replace").read()

passed, failed, known_failed, unexpected = [], [], [], []
for name in args.tests:
    target = re.escape(f"test-{name}")
    broken = re.search(rf"\[[^\]]*\b{target}\] Error", text) or \
        re.search(rf"Target '{target}' not remade", text) or \
        re.search(rf"No rule to make target '{target}'", text)
    if not broken:
        passed.append(name)
        if name in known:
            unexpected.append(name)
        print(f"PASS {name}")
    elif name in known:
        known_failed.append(name)
        print(f"KNOWN-FAIL {name}: {known[name]}")
    else:
        failed.append(name)
        print(f"FAIL {name}")

for target in first:
    if re.search(rf"\[[^\]]*{re.escape(target)}\] Error", text):
        print(f"FAIL build of {target}")
        failed.append(target)

if rc != 0 and not failed and not known_failed:
    failed.append("make")
    print(f"FAIL make exited {rc} without naming a test, log {args.log}")

summaries = [line for line in text.splitlines() if re.match(r"\s*(PASS|FAIL)\b", line)]
print("test summaries:")
for line in summaries:
    print("    " + line.strip())
if failed:
    print(f"full log {args.log}")
for name in unexpected:
    print(f"note: {name} is listed as a known failure but passed")
if known_failed:
    print(f"known failures, listed in {args.known}: {' '.join(known_failed)}")
print(f"make test took {elapsed:.0f} s with {args.jobs} jobs")
print(f"{len(passed)} passed, {len(failed)} failed")
sys.exit(1 if failed else 0)

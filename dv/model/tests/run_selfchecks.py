#!/usr/bin/env python3
import glob
import os
import subprocess
import sys
import time

here = os.path.dirname(os.path.abspath(__file__))
scripts = sorted(glob.glob(os.path.join(here, "check_*.py")))
failed = []
started = time.time()
for script in scripts:
    name = os.path.basename(script)
    result = subprocess.run([sys.executable, script], capture_output=True, text=True, timeout=900)
    sys.stdout.write(result.stdout + result.stderr)
    lines = result.stdout.strip().splitlines()
    if result.returncode != 0 or not lines or not lines[-1].startswith("PASS"):
        failed.append(name)

status = "FAIL" if failed or not scripts else "PASS"
detail = f", failed {' '.join(failed)}" if failed else ""
print(f"{status} model_selfcheck: {len(scripts)} scripts in {time.time() - started:.0f} s{detail}")
sys.exit(0 if status == "PASS" else 1)

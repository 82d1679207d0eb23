#!/usr/bin/env python3
"""Read a cocotb results file; exit 1 on a failure, an error, no test or no file.

A failure of a test listed in dv/known_failures.txt is reported as known and does
not fail the run. A listed test that passes is reported too, so that its line can go.
"""
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

KNOWN = Path(__file__).resolve().parent.parent / "dv" / "known_failures.txt"


def known_failures():
    names = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                names[name] = reason.strip()
    return names


path = sys.argv[1]
try:
    root = ET.parse(path).getroot()
except (OSError, ET.ParseError) as err:
    print(f"results: cannot read {path}: {err}")
    sys.exit(1)
known = known_failures()
passed = failed = skipped = listed = 0
for case in root.iter("testcase"):
    name = f"{case.get('classname')}.{case.get('name')}"
    if case.find("failure") is not None or case.find("error") is not None:
        if name in known:
            listed += 1
            print(f"results: KNOWN FAILURE {name}: {known[name]}")
        else:
            failed += 1
            print(f"results: FAIL {name}")
    elif case.find("skipped") is not None:
        skipped += 1
    else:
        passed += 1
        if name in known:
            print(f"results: {name} is listed as a known failure but passed")
print(f"results: {passed} passed, {failed} failed, {listed} known failures, {skipped} skipped")
sys.exit(1 if failed or passed + listed == 0 else 0)

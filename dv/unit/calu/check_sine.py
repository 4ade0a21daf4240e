#!/usr/bin/env python3
# =============================================================================
# check_sine.py : NCO sine table against the unit document
# =============================================================================

import math
import re
import sys


def main(path):
    entries = {}
    for line in open(path):
        match = re.match(r"\s*8'd(\d+)\s*:\s*o_value = 16'd(\d+);", line)
        if match:
            entries[int(match.group(1))] = int(match.group(2))
    failures = 0
    if sorted(entries) != list(range(256)):
        print(f"check_sine: {len(entries)} entries found, 256 expected")
        return 1
    for i in range(256):
        exact = 32767 * math.sin(math.pi * (2 * i + 1) / 1024)
        if abs(exact - round(exact)) > 0.5 - 1e-6:
            print(f"check_sine: entry {i} is a tie")
            failures += 1
        if entries[i] != round(exact):
            print(f"check_sine: entry {i} is {entries[i]}, expected {round(exact)}")
            failures += 1
    print(f"check_sine: 256 entries, {failures} failure(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))

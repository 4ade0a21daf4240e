#!/usr/bin/env python3
# =============================================================================
# check_twiddle.py : RTL twiddle table against the documented rule
# =============================================================================

import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cmac_model as model  # noqa: E402

ENTRY = re.compile(r"8'd(\d+):\s*\{o_cos, o_sin\} = \{16'd(\d+), 16'd(\d+)\};")


def main(path):
    with open(path) as f:
        entries = {int(m.group(1)): (int(m.group(2)), int(m.group(3)))
                   for m in ENTRY.finditer(f.read())}
    if len(entries) != 256:
        print("check_twiddle: %d entries in %s, expected 256" % (len(entries), path))
        return 1
    bad = [t for t in range(256)
           if entries[t] != (int(model.TW_COS[t]), int(model.TW_SIN[t]))]
    if bad:
        print("check_twiddle: %d entries differ, first %d" % (len(bad), bad[0]))
        return 1
    print("check_twiddle: 256 entries match")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))

#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines with shuf and pick their faults
# =============================================================================

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
LISTS = ROOT / "dv" / "tests" / "lists"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new",
           "test", "waiver"]

# Test that a file's mutants run against, where the unit's default is not
# the one that exercises the file
FILE_TEST = {
    "ak_sched_abort.sv":  "sched_abort_seed_amber",
    "ak_sched_cpl.sv":    "sched_traffic_seed_amber",
    "ak_sched_pick.sv":   "sched_pick_seed_amber",
    "ak_mem_agen.sv":     "mem_modes_seed_amber",
    "ak_mem_bank.sv":     "mem_conc_seed_amber",
    "ak_mem_xbar.sv":     "mem_conc_seed_amber",
    "ak_mem_scalar.sv":   "mem_scalar_seed_amber",
    "ak_dfe_det.sv":      "dfe_detrandom_amber",
    "ak_ctl_decode.sv":   "ctl_random_amber",
    "ak_ctl_rvc.sv":      "ctl_compressed",
    "ak_ctl_div.sv":      "ctl_muldiv",
    "ak_ctl_issue.sv":    "ctl_jobs",
    "ak_ctl_mem.sv":      "ctl_random_amber",
    "ak_ctl_tcm.sv":      "ctl_random_amber",
    "ak_bit_ctl.sv":      "bit_refuse_amber",
    "ak_vit_ctl.sv":      "vit_errors_seed_amber",
}

# Files that a generator writes
GENERATED = {"ak_cmac_twiddle.sv", "ak_calu_sine.sv"}

# Test that each unit's mutants run against
UNIT_TEST = {
    "ctl":   "ctl_random_multi_amber",
    "sched": "sched_chaos_seed_amber",
    "mem":   "mem_rand_own_seed_amber",
    "cmac":  "cmac_random_mix_seed_amber",
    "dfe":   "dfe_random_amber",
    "cfg":   "cfg_windows_seed_amber",
    "bit":   "bit_random_amber",
    "calu":  "calu_suite_seed_amber",
    "vit":   "vit_random_seed_amber",
    "dma":   "dma_kills_seed_birch",
}

# -----------------------------------------------------------------------------
# Operators, tried in this order on a drawn line
# -----------------------------------------------------------------------------

OPERATORS = [
    ("eq_to_ne",    r"(?<![=!<>])==(?!=)",        "!="),
    ("ne_to_eq",    r"!=(?!=)",                   "=="),
    ("and_to_or",   r"&&",                        "||"),
    ("or_to_and",   r"\|\|",                      "&&"),
    ("lt_to_le",    r"(?<![<\s])\s<\s(?![<=])",   " <= "),
    ("gt_to_ge",    r"(?<![>-])\s>\s(?![>=])",    " >= "),
    ("ge_to_gt",    r"\s>=\s",                    " > "),
    ("drop_not",    r"!(?=[A-Za-z_(])",           ""),
    ("bit_and_or",  r"(?<![&|])\s&\s(?![&])",     " | "),
    ("bit_or_and",  r"(?<![|&])\s\|\s(?![|])",    " & "),
    ("plus_minus",  r"(?<![+])\s\+\s(?![+])",     " - "),
    ("minus_plus",  r"(?<![-])\s-\s(?![-])",      " + "),
    ("one_to_zero", r"1'b1",                      "1'b0"),
    ("zero_to_one", r"1'b0",                      "1'b1"),
    ("fill_flip",   r"'0\b",                      "'1"),
    ("invert_if",   r"\bif \((.*)\)(\s*begin)?\s*$", None),
]

# -----------------------------------------------------------------------------
# Line classes
# -----------------------------------------------------------------------------

DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|"
    r"typedef|import|module|endmodule|package|endpackage|function|endfunction|"
    r"task|endtask|generate|endgenerate|genvar|always_ff|always_comb|always_latch|"
    r"always|initial|assign\s*$|begin|end|else|endcase|default|case|unique|"
    r"priority|`|\)|\(|[A-Za-z_][A-Za-z0-9_]*_t\s|[A-Za-z_][A-Za-z0-9_]*\s*#?\s*\(\s*$)")
CHECK = re.compile(r"assert|assume|cover|property|\$error|\$fatal|\$display|"
                   r"\$warning|##|\|->|\|=>|disable iff")
CONSTANT = re.compile(r"^\s*[A-Za-z_][A-Za-z0-9_.\[\]:]*\s*<?=\s*"
                      r"('[01]|\d*'[bdh][0-9a-fA-F_]+|\d+)\s*;\s*$")
CONTROL = re.compile(r"\bif\b|\bcase\b|\?|valid|ready|state|kill|busy|ticket|"
                     r"owner|stall|retry|fast|epoch|count|grant|full|empty|"
                     r"\b(i_|o_)?(req|ack)\b|_(req|ack)(_r|_nxt)?\b")


def candidate_lines(path):
    """Yield (number, text) of lines that hold logic outside assertions."""
    depth_check = False
    in_block_comment = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text
        if in_block_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_block_comment = False
        if "/*" in code:
            in_block_comment = "*/" not in code.split("/*", 1)[1]
            code = code.split("/*", 1)[0]
        code = code.split("//", 1)[0].rstrip()
        if not code.strip():
            continue
        if CHECK.search(code):
            depth_check = not code.rstrip().endswith(";")
            continue
        if depth_check:
            depth_check = not code.rstrip().endswith(";")
            continue
        if DECLARATION.match(code) and not re.search(r"\bif\b|<=|=", code):
            continue
        if re.match(r"^\s*(input|output|logic|localparam|parameter|typedef)\b", code):
            continue
        # Resets and defaults that load a bare constant, loop headers
        if CONSTANT.match(code) or re.match(r"^\s*for\b", code):
            continue
        if re.match(r"^\s*('[01]|\d*'[bdh][0-9a-fA-F_]+|\d+)\s*[,;)]?\s*$", code):
            continue
        yield number, text


def mutate(text):
    """Return (operator, new text) for the first operator that applies."""
    code, _, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        if name == "invert_if":
            match = re.search(pattern, code)
            if match:
                new = code[:match.start()] + f"if (!({match.group(1)})){match.group(2) or ''}"
                return name, new + (("//" + comment) if comment else "")
            continue
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return name, new + (("//" + comment) if comment else "")
    return None


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------

def shuffled(items, seed):
    """Order items with shuf, seeded so that the draw can be repeated."""
    source = ROOT / "build" / "mutants" / f"seed.{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed * 4096).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"],
                            input="\n".join(items) + "\n", text=True,
                            capture_output=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def passing_units(units):
    listed = {path.stem for path in LISTS.glob("*.list")}
    return [unit for unit in units if unit in listed]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", default=sorted(UNIT_TEST))
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="angklung")
    parser.add_argument("--out", type=Path, default=TABLE)
    args = parser.parse_args()

    units = passing_units(args.units)
    missing = sorted(set(args.units) - set(units))
    if missing:
        print(f"draw: no test list for {' '.join(missing)}", file=sys.stderr)
        return 1

    # Candidate lines of every unit, each tagged control or data
    pools = {"control": [], "data": []}
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if path.name.endswith("_pkg.sv") or path.name in GENERATED:
                continue
            for number, text in candidate_lines(path):
                if mutate(text) is None:
                    continue
                kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
                pools[kind].append(f"{path.relative_to(ROOT)}:{number}")

    # Earlier rows stay, and new rows are only added
    rows, taken = [], set()
    if args.out.exists():
        for raw in args.out.read_text().splitlines():
            if raw.startswith("#") or raw.startswith("id\t") or not raw.strip():
                continue
            fields = raw.split("\t")
            rows.append(fields)
            taken.add(f"{fields[3]}:{fields[4]}")
    want = {"control": args.count // 2, "data": args.count - args.count // 2}
    for kind in pools:
        want[kind] -= sum(1 for row in rows if row[2] == kind)

    new_rows = []
    for kind in ("control", "data"):
        for entry in shuffled(pools[kind], f"{args.seed}-{kind}"):
            if want[kind] <= 0:
                break
            if entry in taken:
                continue
            file, number = entry.rsplit(":", 1)
            text = (ROOT / file).read_text().splitlines()[int(number) - 1]
            operator, new = mutate(text)
            unit = Path(file).parts[1]
            test = FILE_TEST.get(Path(file).name, UNIT_TEST[unit])
            new_rows.append([kind, file, number, operator, text, new, test, unit])
            taken.add(entry)
            want[kind] -= 1
        if want[kind] > 0:
            print(f"draw: only {len(pools[kind])} {kind} lines", file=sys.stderr)
            return 1

    next_id = len(rows) + 1
    for kind, file, number, operator, old, new, test, unit in new_rows:
        rows.append([f"m{next_id:02d}", unit, kind, file, number, operator,
                     old.strip(), new.strip(), test, ""])
        next_id += 1

    with open(args.out, "w") as out:
        out.write("# Deliberate test bugs: each row is a one-line fault applied only to a\n")
        out.write("# copy of the RTL by dv/mutants/run.py. Drawn by dv/mutants/draw.py\n")
        out.write(f"# (seed {args.seed}, units {' '.join(units)}). Columns are tab separated.\n")
        out.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(row) + "\n")
    print(f"draw: {len(new_rows)} rows added, {len(rows)} in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

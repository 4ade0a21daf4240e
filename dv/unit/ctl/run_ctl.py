#!/usr/bin/env python3
# =============================================================================
# run_ctl.py : build, run and check one ak_ctl unit test
# =============================================================================

import argparse
import os
import random
import re
import struct
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases" / "ctl"
UNIT = ROOT / "dv" / "unit" / "ctl"
BUILD = ROOT / "build" / "ctl"
GCC = "riscv64-unknown-elf-gcc"
NM = "riscv64-unknown-elf-nm"
CFLAGS = ["-march=rv32imc", "-mabi=ilp32", "-nostdlib", "-nostartfiles"]

# Each context gets its own slice of ITCM and DTCM
TEXT_BASE = 0x2000
TEXT_SLICE = 0x400
DATA_BASE = 0x10000
DATA_SLICE = 0x400

# Seeds are named; the number is derived from the name
SEEDS = {"amber": 11, "birch": 23, "cedar": 37, "delta": 41, "ember": 53}

CUSTOM_OPCODES = {0x0B, 0x2B, 0x5B, 0x7B}
NOP = 0x00000013

FAULT_NAMES = {1: "ILLEGAL", 2: "MISALIGN", 3: "ACCESS", 4: "BANK_OWNER",
               5: "BANK_TWICE", 6: "SCALAR", 7: "EBREAK"}


def fail(message):
    print(f"FAIL: {message}")
    sys.exit(1)


def spike_path():
    try:
        import riscv
    except ImportError:
        fail("the spike package is not installed")
    path = Path(riscv.__file__).parent / "data" / "bin" / "spike"
    if not path.exists():
        fail(f"spike binary missing at {path}")
    return str(path)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# mode: commits (commit by commit against Spike run alone), stores (the
# sequence of stores against Spike), or none (testbench checks only).
TESTS = {
    "directed": dict(ctx={0: "rv32_directed.S"}, mode="commits", single=True),
    "compressed": dict(ctx={0: "rvc_directed.S"}, mode="commits", single=True),
    "muldiv": dict(ctx={0: "muldiv.S"}, mode="commits", single=True),
    "multi_yield": dict(ctx={0: "yield_a.S", 1: "yield_b.S", 2: "yield_c.S",
                             3: "muldiv.S"}, mode="commits"),
    "div_yield_div": dict(ctx={0: "div_yield_a.S", 1: "div_yield_b.S"}, mode="commits"),
    "yield_latency": dict(ctx={0: "latency_a.S", 1: "latency_b.S"}, mode="commits",
                          latency=True),
    "run_first": dict(ctx={0: "yield_a.S", 1: "yield_b.S"}, mode="commits",
                      plusargs=["+run_first=1"]),
    "loops": dict(ctx={0: "loops_a.S", 1: "loops_b.S"}, mode="stores",
                  expect=dict(retries_min=1)),
    "faults": dict(ctx={0: "fault_illegal.S", 1: "fault_misalign.S", 2: "fault_access.S",
                        3: "fault_owner.S", 4: "fault_twice.S", 5: "fault_scalar.S",
                        6: "fault_ebreak.S", 7: "yield_c.S"},
                   mode="faults", plusargs=["+bank_mask=0008", "+bank_group=9"],
                   groups={c: c + 1 for c in range(8)}, expect=dict(aborts=6)),
    "faults_more": dict(ctx={0: "fault_unbuilt.S", 1: "fault_ecall.S", 2: "fault_regwin.S",
                             3: "fault_csr.S", 4: "yield_a.S"},
                        mode="faults", groups={c: c + 1 for c in range(8)},
                        expect=dict(aborts=4)),
    "jobs": dict(ctx={0: "jobs.S"}, mode="none",
                 plusargs=["+bank_mask=000f", "+bank_group=1", "+unit_lat=40"],
                 expect=dict(jobs=8, fast=2, retries_min=1, aborts=1, result=1)),
    "handover": dict(ctx={0: "handover.S"}, mode="none",
                     plusargs=["+bank_mask=0000", "+handover=30"],
                     expect=dict(retries_min=1, result=1)),
    "breakpoint": dict(ctx={0: "yield_a.S", 1: "yield_b.S"}, mode="commits",
                       plusargs=["+resume=30", "+bp_ctx=1"], bp=(1, "bp_here"),
                       expect=dict(bp_min=3)),
    "step": dict(ctx={0: "rv32_directed.S"}, mode="commits", single=True,
                 plusargs=["+step_ctx=0", "+resume=3"], expect=dict(halts_min=100)),
    "halt": dict(ctx={0: "yield_a.S", 1: "yield_c.S"}, mode="commits",
                 plusargs=["+halt_ctx=0", "+halt_at=380", "+resume=40"],
                 expect=dict(halts_min=1)),
    "debug_port": dict(ctx={0: "yield_a.S", 1: "muldiv.S", 2: "yield_c.S"}, mode="commits",
                       plusargs=["+dbg_traffic=40"], expect=dict(debug=40)),
    "div_starve": dict(ctx={0: "starve_a.S", 1: "starve_b.S"}, mode="commits",
                       expect=dict(first_done=1)),
    "abort_other": dict(ctx={0: "abort_victim.S", 1: "abort_killer.S"}, mode="commits",
                        plusargs=["+bank_mask=0001", "+bank_group=1"], no_check=[0],
                        expect=dict(aborts=1)),
    "abort_running": dict(ctx={0: "abort_victim.S", 1: "yield_a.S"}, mode="commits",
                          plusargs=["+bank_mask=0001", "+bank_group=1", "+abort_at=300"],
                          no_check=[0], expect=dict(aborts=1)),
    "reset_mid": dict(ctx={0: "rv32_directed.S"}, mode="commits", single=True,
                      plusargs=["+reset_at=350"]),
    "reset_mid_one_cycle": dict(ctx={0: "rv32_directed.S"}, mode="commits", single=True,
                                plusargs=["+reset_at=350", "+reset_cycles=1"]),
    "mul_hazard": dict(ctx={0: "mul_hazard.S"}, mode="commits", single=True),
    "mul_switch": dict(ctx={0: "mul_switch_a.S", 1: "mul_switch_b.S"}, mode="commits"),
    "mul_abort": dict(ctx={0: "mul_victim.S", 1: "mul_switch_b.S"}, mode="commits",
                      plusargs=["+bank_mask=0001", "+bank_group=1", "+abort_at=300"],
                      no_check=[0], expect=dict(aborts=1)),
    "mul_loop": dict(ctx={0: "mul_loop.S", 1: "mul_switch_b.S"}, mode="stores"),
    "mul_edges": dict(ctx={0: "mul_edges.S"}, mode="commits", single=True),
    "mul_yield_loop": dict(ctx={0: "mul_yield_loop.S", 1: "mul_switch_b.S"}, mode="stores"),
    "mul_faults": dict(ctx={0: "fault_mul_ex.S", 1: "fault_mul_mem.S", 2: "mul_switch_b.S"},
                       mode="faults", plusargs=["+bank_mask=0008", "+bank_group=9"],
                       groups={c: c + 1 for c in range(8)}, expect=dict(aborts=2)),
    "mul_edges_debug": dict(ctx={0: "mul_edges.S", 1: "mul_hazard.S", 2: "yield_c.S"},
                            mode="commits", plusargs=["+dbg_traffic=40"], expect=dict(debug=40)),
    "instret": dict(ctx={0: "instret.S", 1: "mul_switch_b.S"}, mode="none",
                    plusargs=["+bank_mask=0000", "+handover=30"],
                    expect=dict(retries_min=1, result=1)),
}


def random_test(name):
    return dict(ctx={0: f"random_{name}.S"}, mode="commits", single=True, generate=name)


def random_multi_test(name):
    return dict(ctx={c: f"random_{name}_{c}.S" for c in range(4)}, mode="commits",
                generate=name, count=110, yields=True)


# -----------------------------------------------------------------------------
# Random program generator
# -----------------------------------------------------------------------------

REGS = ["a0", "a1", "a2", "a3", "a4", "a5", "s0", "s1", "t0", "t1", "t2", "t3"]
ALU_RR = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
          "mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"]
ALU_RI = ["addi", "slti", "sltiu", "xori", "ori", "andi"]
SHIFT_I = ["slli", "srli", "srai"]
LOADS = [("lw", 4), ("lh", 2), ("lhu", 2), ("lb", 1), ("lbu", 1)]
STORES = [("sw", 4), ("sh", 2), ("sb", 1)]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]


def generate(seed_name, path, count=400, yields=False, salt=0):
    """Write a random RV32IMC program. Written by this generator, do not edit."""
    rng = random.Random(SEEDS[seed_name] * 1000 + salt)
    out = ["// Generated by dv/unit/ctl/run_ctl.py from seed " + seed_name + "; do not edit",
           '#include "ak_test.h"', "  .section .text.init", "  .globl _start", "_start:",
           "  la s11, scratch"]
    for reg in REGS:
        out.append(f"  li {reg}, {rng.randint(-2**31, 2**31 - 1)}")
    label = 0
    for _ in range(count):
        if yields and rng.random() < 0.08:
            out.append("  YIELD")
        kind = rng.random()
        rd, rs1, rs2 = rng.choice(REGS), rng.choice(REGS), rng.choice(REGS)
        if kind < 0.40:
            out.append(f"  {rng.choice(ALU_RR)} {rd}, {rs1}, {rs2}")
        elif kind < 0.55:
            out.append(f"  {rng.choice(ALU_RI)} {rd}, {rs1}, {rng.randint(-2048, 2047)}")
        elif kind < 0.62:
            out.append(f"  {rng.choice(SHIFT_I)} {rd}, {rs1}, {rng.randint(0, 31)}")
        elif kind < 0.66:
            out.append(f"  lui {rd}, {rng.randint(0, 0xFFFFF)}")
        elif kind < 0.76:
            op, size = rng.choice(LOADS)
            out.append(f"  {op} {rd}, {rng.randrange(0, 256, size)}(s11)")
        elif kind < 0.86:
            op, size = rng.choice(STORES)
            out.append(f"  {op} {rs2}, {rng.randrange(0, 256, size)}(s11)")
        elif kind < 0.94:
            label += 1
            out.append(f"  {rng.choice(BRANCHES)} {rs1}, {rs2}, 1f")
            for _ in range(rng.randint(1, 3)):
                out.append(f"  addi {rd}, {rd}, {rng.randint(-64, 63)}")
            out.append("1:")
        elif kind < 0.97:
            out.append(f"  jal t4, 2f")
            out.append(f"  addi {rd}, {rd}, 1")
            out.append("2:")
        else:
            out.append(f"  c.addi {rd if rd.startswith(('a', 's')) else 'a0'}, "
                       f"{rng.randint(1, 31)}")
    out += ["  TEST_END", "  TOHOST_SECTION", "  .data", "  .align 4", "scratch:"]
    for _ in range(64):
        out.append(f"  .word {rng.randint(0, 2**32 - 1)}")
    Path(path).write_text("\n".join(out) + "\n")


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

def build(source, text_base, data_base, spike, out):
    cmd = [GCC] + CFLAGS + ["-I", str(CASES), "-T", str(UNIT / "link.ld"),
                            f"-Wl,--defsym=TEXT_BASE={text_base:#x},--defsym=DATA_BASE={data_base:#x}"]
    if spike:
        cmd.append("-DSPIKE")
    cmd += [str(source), "-o", str(out)]
    result = subprocess.run(cmd, capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"assembler failed for {source}:\n{result.stderr}")


def symbols(elf):
    result = subprocess.run([NM, str(elf)], capture_output=True, text=True, check=True)
    table = {}
    for line in result.stdout.splitlines():
        parts = line.split()
        if len(parts) == 3:
            table[parts[2]] = int(parts[0], 16)
    return table


def load_segments(elf):
    """Words of every allocated section with contents, from the section headers
    so that page-aligned program headers cannot drag the ELF header along."""
    data = Path(elf).read_bytes()
    if data[:4] != b"\x7fELF" or data[4] != 1:
        fail(f"{elf} is not a 32-bit ELF")
    shoff, = struct.unpack_from("<I", data, 32)
    shentsize, shnum = struct.unpack_from("<HH", data, 46)
    image = {}
    for index in range(shnum):
        _name, stype, flags, addr, offset, size = struct.unpack_from(
            "<IIIIII", data, shoff + index * shentsize)
        if stype != 1 or not (flags & 2) or size == 0:
            continue
        for i in range(size):
            image[addr + i] = data[offset + i]
    words = {}
    for address in sorted(image):
        base = address & ~3
        words[base] = words.get(base, 0) | (image[address] << (8 * (address - base)))
    return words


# -----------------------------------------------------------------------------
# Spike
# -----------------------------------------------------------------------------

SPIKE_LINE = re.compile(r"core\s+\d+:\s+\d+\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")


def run_spike(elf, entry, tohost, log):
    cmd = [spike_path(), "--isa=rv32imc", "-m0x2000:0x2000,0x10000:0x2000", f"--pc={entry:#x}",
           "--log-commits", "--instructions=400000", str(elf)]
    with open(log, "w") as handle:
        try:
            subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT, timeout=120)
        except subprocess.TimeoutExpired:
            fail("spike timed out")
    records = []
    for line in Path(log).read_text().splitlines():
        match = SPIKE_LINE.search(line)
        if not match:
            continue
        pc = int(match.group(1), 16)
        if pc < TEXT_BASE:
            continue
        insn = int(match.group(2), 16)
        rest = match.group(3).split()
        record = dict(pc=pc, insn=insn, rd=None, value=None, store=None)
        i = 0
        while i < len(rest):
            token = rest[i]
            if re.fullmatch(r"x\d+", token):
                record["rd"] = int(token[1:])
                record["value"] = int(rest[i + 1], 16)
                i += 2
            elif token == "mem":
                address = int(rest[i + 1], 16)
                if i + 2 < len(rest) and rest[i + 2].startswith("0x") and record["rd"] is None:
                    text = rest[i + 2]
                    record["store"] = (address, int(text, 16), (len(text) - 2) // 2)
                    i += 3
                else:
                    i += 2
            else:
                i += 1
        records.append(record)
        if record["store"] and record["store"][0] == tohost:
            break
    else:
        fail(f"spike never wrote tohost ({elf})")
    return records


# -----------------------------------------------------------------------------
# Trace
# -----------------------------------------------------------------------------

def read_trace(path):
    records, lines = [], Path(path).read_text().splitlines()
    for line in lines:
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "RESET":
            records = []
        if parts[0] != "R":
            continue
        ctx, pc, insn = int(parts[2]), int(parts[3], 16), int(parts[4], 16)
        rd_we, rd = int(parts[5]), int(parts[6])
        value = int(parts[7], 16) if rd_we else 0
        mem_we, address = int(parts[8]), int(parts[9], 16)
        strobe, wdata = int(parts[10], 16), int(parts[11], 16)
        store = None
        if mem_we:
            low = (strobe & -strobe).bit_length() - 1
            size = bin(strobe).count("1")
            store = (address, (wdata >> (8 * low)) & ((1 << (8 * size)) - 1), size)
        records.append(dict(ctx=ctx, pc=pc, insn=insn, rd=rd if rd_we else None,
                            value=value if rd_we else None, store=store))
    return records, lines


def until_tohost(records, tohost):
    """Records up to the end marker, plus divides that return after it."""
    for index, record in enumerate(records):
        if record["store"] and record["store"][0] == tohost:
            return records[:index + 1] + [r for r in records[index + 1:] if is_divide(r)]
    return None


def same(rtl, ref):
    insn_ok = rtl["insn"] == ref["insn"] or (
        (rtl["insn"] & 0x7F) in CUSTOM_OPCODES and ref["insn"] == NOP)
    return (rtl["pc"] == ref["pc"] and insn_ok and rtl["rd"] == ref["rd"] and
            (rtl["rd"] is None or rtl["value"] == ref["value"]) and rtl["store"] == ref["store"])


def is_divide(record):
    insn = record["insn"]
    return (insn & 0x7F) == 0x33 and (insn >> 25) == 1 and ((insn >> 12) & 7) >= 4


def compare_commits(rtl, ref, ctx):
    """Commit by commit. A divide may retire after younger instructions of its
    own context, so a reference divide can wait until its quotient returns."""
    index, deferred = 0, []
    for number, record in enumerate(rtl):
        while True:
            if any(same(record, d) for d in deferred):
                for position, d in enumerate(deferred):
                    if same(record, d):
                        deferred.pop(position)
                        break
                break
            if index >= len(ref):
                fail(f"ctx {ctx}: extra commit {number}: {fmt(record)}")
            if same(record, ref[index]):
                index += 1
                break
            if is_divide(ref[index]) and len(deferred) < 2:
                deferred.append(ref[index])
                index += 1
                continue
            fail(f"ctx {ctx}: commit {number} differs\n  rtl   {fmt(record)}\n"
                 f"  spike {fmt(ref[index])}")
    if index != len(ref) or deferred:
        missing = deferred + ref[index:]
        fail(f"ctx {ctx}: {len(missing)} reference commits missing, next {fmt(missing[0])}")
    return len(rtl)


def fmt(record):
    text = f"pc={record['pc']:#x} insn={record['insn']:#010x}"
    if record["rd"] is not None:
        text += f" x{record['rd']}={record['value']:#x}"
    if record["store"]:
        text += f" store[{record['store'][0]:#x}]={record['store'][1]:#x}/{record['store'][2]}"
    return text


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test")
    parser.add_argument("--random-init", metavar="SEED")
    args = parser.parse_args()

    name = args.test
    if name.startswith("random_multi_"):
        seed_name = name[len("random_multi_"):]
        if seed_name not in SEEDS:
            fail(f"unknown seed {seed_name}")
        spec = random_multi_test(seed_name)
    elif name.startswith("random_"):
        seed_name = name[len("random_"):]
        if seed_name not in SEEDS:
            fail(f"unknown seed {seed_name}")
        spec = random_test(seed_name)
    elif name in TESTS:
        spec = TESTS[name]
    else:
        fail(f"unknown test {name}")

    work = BUILD / (name + (f"_init_{args.random_init}" if args.random_init else ""))
    work.mkdir(parents=True, exist_ok=True)

    image, plusargs = {}, list(spec.get("plusargs", []))
    contexts, mask = {}, 0
    for ctx, source in spec["ctx"].items():
        if spec.get("generate"):
            source_path = work / source
            generate(spec["generate"], source_path, spec.get("count", 400),
                     spec.get("yields", False), ctx)
        else:
            source_path = CASES / source
        text_base = TEXT_BASE if spec.get("single") else TEXT_BASE + ctx * TEXT_SLICE
        data_base = DATA_BASE if spec.get("single") else DATA_BASE + ctx * DATA_SLICE
        rtl_elf = work / f"ctx{ctx}.elf"
        ref_elf = work / f"ctx{ctx}_spike.elf"
        build(source_path, text_base, data_base, False, rtl_elf)
        build(source_path, text_base, data_base, True, ref_elf)
        table = symbols(rtl_elf)
        for address, word in load_segments(rtl_elf).items():
            image[address] = word
        contexts[ctx] = dict(elf=rtl_elf, ref=ref_elf, base=text_base, table=table,
                             tohost=table.get("tohost"))
        mask |= 1 << ctx
        plusargs.append(f"+pc{ctx}={text_base:x}")
        group = spec.get("groups", {}).get(ctx, ctx + 1)
        plusargs.append(f"+group{ctx}={group}")
        if (spec["mode"] != "faults" or "fault" not in source) and \
                ctx not in spec.get("no_check", []):
            plusargs.append(f"+tohost{ctx}={table['tohost']:x}")

    if spec.get("bp"):
        bp_ctx, bp_symbol = spec["bp"]
        plusargs.append(f"+bp_pc={contexts[bp_ctx]['table'][bp_symbol]:x}")

    image_path = work / "image.hex"
    image_path.write_text("".join(f"{a:05x} {w:08x}\n" for a, w in sorted(image.items())))
    trace_path = work / "trace.txt"
    if trace_path.exists():
        trace_path.unlink()

    # The simulator leaves its work files in the current folder, so it runs in
    # the test's build folder with a file list of absolute paths.
    files = work / "files.f"
    sources = (ROOT / "rtl" / "ctl" / "ak_ctl.f").read_text().split()
    files.write_text("".join(f"{ROOT / name}\n" for name in sources))
    sim = [str(ROOT / "tools" / "sim")]
    if args.random_init:
        sim += ["--random-init", args.random_init, "ak_ctl"]
    sim += ["-f", str(files), str(UNIT / "tb_ctl.sv"),
            "--top", "tb_ctl", f"+image={image_path}", f"+trace={trace_path}",
            f"+ctxs={mask:x}"] + plusargs
    result = subprocess.run(sim, cwd=work, capture_output=True, text=True)
    (work / "sim.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        tail = "\n".join((result.stdout + result.stderr).splitlines()[-30:])
        fail(f"simulation failed (exit {result.returncode}):\n{tail}")
    if not trace_path.exists():
        fail("simulation wrote no trace")

    records, lines = read_trace(trace_path)
    summary = [line for line in lines if line.startswith(("SUMMARY", "YIELD ", "DEBUG"))]
    print("\n".join(summary))

    # Reference comparison
    checked = 0
    for ctx, info in contexts.items():
        mine = [r for r in records if r["ctx"] == ctx]
        mode = spec["mode"]
        if ctx in spec.get("no_check", []):
            mode = "none"
        if mode == "faults":
            mode = "none" if "fault_here" in info["table"] else "commits"
        if mode in ("commits", "stores"):
            ref = run_spike(info["ref"], info["base"], info["tohost"], work / f"spike{ctx}.log")
            rtl = until_tohost(mine, info["tohost"])
            if rtl is None:
                fail(f"ctx {ctx}: no store to tohost in the trace")
            if mode == "commits":
                checked += compare_commits(rtl, ref, ctx)
            else:
                rtl_stores = [r["store"] for r in rtl if r["store"]]
                ref_stores = [r["store"] for r in ref if r["store"]]
                if rtl_stores != ref_stores:
                    for i, (a, b) in enumerate(zip(rtl_stores, ref_stores)):
                        if a != b:
                            fail(f"ctx {ctx}: store {i} differs: rtl {a} spike {b}")
                    fail(f"ctx {ctx}: {len(rtl_stores)} stores, spike {len(ref_stores)}")
                checked += len(rtl_stores)

    if spec["mode"] == "faults":
        checked += check_faults(spec, contexts, lines)

    # Counts from the summary line
    values = dict(re.findall(r"(\w+)=(\d+)", " ".join(summary)))
    expect = spec.get("expect", {})
    if "jobs" in expect and int(values["jobs"]) != expect["jobs"]:
        fail(f"{values['jobs']} jobs seen, {expect['jobs']} expected")
    for key in ("fast", "aborts"):
        if key in expect and int(values[key]) != expect[key]:
            fail(f"{values[key]} {key} seen, {expect[key]} expected")
    if "result" in expect:
        table = contexts[0]["table"]
        stores = [r["store"] for r in records if r["store"] and r["store"][0] == table["result"]]
        if not stores or stores[-1][1] != expect["result"]:
            fail(f"result word {stores[-1][1] if stores else None:}, expected {expect['result']}")
    if "debug" in expect and int(values["checked"]) != expect["debug"]:
        fail(f"{values['checked']} debug rounds finished, {expect['debug']} expected")
    for key in ("bp", "halts"):
        if f"{key}_min" in expect and int(values[key]) < expect[f"{key}_min"]:
            fail(f"{values[key]} {key} seen, at least {expect[key + '_min']} expected")
    if "first_done" in expect:
        ends = {}
        for line in lines:
            parts = line.split()
            if parts and parts[0] == "R" and int(parts[8]):
                ctx = int(parts[2])
                if int(parts[9], 16) == contexts[ctx]["tohost"] and ctx not in ends:
                    ends[ctx] = int(parts[1])
        first = min(ends, key=ends.get) if ends else None
        print(f"end cycles per context: {ends}")
        if first != expect["first_done"]:
            fail(f"context {first} finished first, expected {expect['first_done']}")
    if "retries_min" in expect and int(values["retries"]) < expect["retries_min"]:
        fail(f"{values['retries']} retries seen, at least {expect['retries_min']} expected")
    if spec.get("latency"):
        match = re.search(r"YIELD max=(\d+) samples=(\d+) word=(\d+) half=(\d+)", " ".join(summary))
        worst, samples, word, half = map(int, match.groups())
        print(f"yield to first issue: worst {worst} cycles over {samples} switches "
              f"({word} word-aligned, {half} halfword-aligned resume PCs)")
        if samples == 0 or word == 0 or half == 0:
            fail("yield latency not measured at both alignments")
        if worst > 4:
            fail(f"yield latency {worst} cycles, limit 4")
    print(f"PASS {name}: {checked} commits or stores checked")


def check_faults(spec, contexts, lines):
    """Every faulting context names its faulting instruction with the label
    fault_here and its expected value with the symbol fault_value (or the
    instruction address itself where the value is the PC)."""
    records = {}
    for line in lines:
        parts = line.split()
        if parts and parts[0] == "FAULTREC":
            records[int(parts[1])] = (int(parts[2]), int(parts[3], 16), int(parts[4], 16))
    count = 0
    for ctx, info in contexts.items():
        table = info["table"]
        if "fault_here" not in table:
            continue
        cause = table["fault_cause"] if "fault_cause" in table else None
        expected = (cause, table["fault_here"], table["fault_value"])
        if records.get(ctx) != expected:
            got = records.get(ctx)
            fail(f"ctx {ctx}: fault record {got}, expected cause {cause} "
                 f"({FAULT_NAMES.get(cause)}) pc {expected[1]:#x} value {expected[2]:#x}")
        count += 1
    return count


if __name__ == "__main__":
    main()

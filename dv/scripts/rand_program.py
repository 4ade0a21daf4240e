#!/usr/bin/env python3
# =============================================================================
# rand_program.py : random multi-context scalar programs for the controller
# =============================================================================
"""Writes one assembly file with a random program for each of K contexts.

Context k starts at ITCM 0x800 k. The contexts pass a token around a ring
with post and wait, and each runs a random block of RV32IMC instructions,
loads and stores to its own DTCM buffer, short forward branches, hardware
loops and yields while it holds the token. At the end every context stores
its registers to its buffer. The program has no self-check: the testbench
compares it commit by commit, and the DTCM image, with the reference model.
"""

import argparse
import random
import sys

CODE_STRIDE = 0x800
DATA_BASE = 0x10000
DATA_STRIDE = 0x200
MBOX_STATE = 0x11F00
EV_SW = 0x80

POOL = ["t0", "t1", "t2", "t3", "t4", "t5", "t6", "a0", "a1", "a2", "a3", "a4",
        "a5", "a6", "a7", "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10"]
ALU_RR = ["add", "sub", "and", "or", "xor", "sll", "srl", "sra", "slt", "sltu",
          "mul", "mulh", "mulhu", "mulhsu", "div", "divu", "rem", "remu"]
ALU_RI = ["addi", "andi", "ori", "xori", "slti", "sltiu"]
SHIFT_RI = ["slli", "srli", "srai"]
LOADS = [("lw", 4), ("lh", 2), ("lhu", 2), ("lb", 1), ("lbu", 1)]
STORES = [("sw", 4), ("sh", 2), ("sb", 1)]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
MULTIPLY = ["mul", "mulh", "mulhsu", "mulhu"]


class Writer:
    def __init__(self, rng, multiply_heavy=False):
        self.rng = rng
        self.lines = []
        self.labels = 0
        self.multiply_heavy = multiply_heavy

    def emit(self, text):
        self.lines.append("  " + text)

    def label(self, prefix):
        self.labels += 1
        return f"{prefix}_{self.labels}"

    def reg(self):
        return self.rng.choice(POOL)

    def straight(self):
        """One instruction that never changes control flow."""
        rng = self.rng
        kind = rng.choices(["rr", "ri", "shift", "lui", "load", "store"],
                           weights=[8, 4, 2, 1, 3, 3])[0]
        if kind == "rr":
            self.emit(f"{rng.choice(ALU_RR)} {self.reg()}, {self.reg()}, {self.reg()}")
        elif kind == "ri":
            self.emit(f"{rng.choice(ALU_RI)} {self.reg()}, {self.reg()}, {rng.randint(-2048, 2047)}")
        elif kind == "shift":
            self.emit(f"{rng.choice(SHIFT_RI)} {self.reg()}, {self.reg()}, {rng.randint(0, 31)}")
        elif kind == "lui":
            self.emit(f"lui {self.reg()}, {rng.randint(0, 0xFFFFF)}")
        elif kind == "load":
            name, size = rng.choice(LOADS)
            self.emit(f"{name} {self.reg()}, {rng.randrange(0, 128, size)}(s0)")
        else:
            name, size = rng.choice(STORES)
            self.emit(f"{name} {self.reg()}, {rng.randrange(0, 128, size)}(s0)")

    def block(self, length):
        rng = self.rng
        count = 0
        while count < length:
            choice = rng.random()
            if choice < 0.08:
                skip = self.label("skip")
                self.emit(f"{rng.choice(BRANCHES)} {self.reg()}, {self.reg()}, {skip}")
                for _ in range(rng.randint(1, 3)):
                    self.straight()
                self.lines.append(f"{skip}:")
            elif choice < 0.12:
                self.hardware_loop()
            elif choice < 0.14:
                self.emit("ak_yield")
            elif self.multiply_heavy and choice < 0.50:
                self.multiply_use()
            else:
                self.straight()
            count += 1

    def multiply_use(self):
        """A multiply, 0 to 4 instructions, then a use of its product."""
        rng = self.rng
        product = self.reg()
        self.emit(f"{rng.choice(MULTIPLY)} {product}, {self.reg()}, {self.reg()}")
        for _ in range(rng.randint(0, 4)):
            if rng.random() < 0.1:
                self.emit("ak_yield")
            else:
                self.straight()
        other = self.reg()
        first, second = (product, other) if rng.random() < 0.5 else (other, product)
        use = rng.choice(["rr", "multiply", "store", "branch"])
        if use == "rr":
            self.emit(f"{rng.choice(ALU_RR[:10])} {self.reg()}, {first}, {second}")
        elif use == "multiply":
            self.emit(f"{rng.choice(MULTIPLY)} {self.reg()}, {first}, {second}")
        elif use == "store":
            name, size = rng.choice(STORES)
            self.emit(f"{name} {product}, {rng.randrange(0, 128, size)}(s0)")
        else:
            skip = self.label("use")
            self.emit(f"{rng.choice(BRANCHES)} {first}, {second}, {skip}")
            self.straight()
            self.lines.append(f"{skip}:")

    def hardware_loop(self):
        """Level 0 loop of 2 to 5 plain instructions, count 0 to 4."""
        rng = self.rng
        body = rng.randint(2, 5)
        start = self.label("loop")
        last = self.label("last")
        self.emit(f"li s11, {rng.randint(0, 4)}")
        self.emit(".option push")
        self.emit(".option norvc")
        self.lines.append(f"{start}:")
        self.emit(f"ak_loop 0, s11, {4 * body}")
        for index in range(body):
            if index == body - 1:
                self.lines.append(f"{last}:")
            kind = rng.choice(["rr", "ri"])
            if self.multiply_heavy and index == body - 1:
                self.emit(f"{rng.choice(MULTIPLY)} {self.reg()}, {self.reg()}, {self.reg()}")
            elif kind == "rr":
                self.emit(f"{rng.choice(ALU_RR[:10])} {self.reg()}, {self.reg()}, {self.reg()}")
            else:
                self.emit(f"addi {self.reg()}, {self.reg()}, {rng.randint(-64, 63)}")
        self.emit(".option pop")
        self.emit(f"ak_loop_check {start}, {last}, {4 * body}")


def context_code(writer, ctx, contexts, rounds, length):
    rng = writer.rng
    base = DATA_BASE + DATA_STRIDE * ctx
    lines = writer.lines
    lines.append(f"  .org {CODE_STRIDE * ctx:#x}")
    lines.append(f"ctx{ctx}_entry:")
    writer.emit(f"li s0, {base:#x}")
    for reg in POOL:
        writer.emit(f"li {reg}, {rng.getrandbits(32):#x}")

    # Memory is not cleared by reset, so the buffer is written before any load
    for offset in range(0, 128, 4):
        writer.emit(f"sw {rng.choice(POOL)}, {offset}(s0)")
    writer.emit(f"li s1, {rounds}")
    loop = f"ctx{ctx}_round"
    lines.append(f"{loop}:")
    if ctx != 0:
        writer.emit(f"li a0, {EV_SW}")
        writer.emit("ak_wait a0, a0")
    writer.block(length)
    if contexts > 1:
        writer.emit(f"li a1, {(ctx + 1) % contexts}")
        writer.emit("ak_post a1")
    if ctx == 0 and contexts > 1:
        writer.emit(f"li a0, {EV_SW}")
        writer.emit("ak_wait a0, a0")
    writer.emit("addi s1, s1, -1")
    writer.emit(f"bnez s1, {loop}")

    # Registers out, done flag, and the last context reports to the host
    for index, reg in enumerate(POOL):
        writer.emit(f"sw {reg}, {128 + 4 * index}(s0)")
    writer.emit("li a0, 1")
    writer.emit(f"sw a0, {DATA_STRIDE - 4}(s0)")
    if ctx == contexts - 1:
        writer.emit(f"li a0, {MBOX_STATE:#x}")
        writer.emit("li a1, 2")
        writer.emit("sw a1, 0(a0)")
    park = f"ctx{ctx}_park"
    lines.append(f"{park}:")
    writer.emit("ak_wait x0, x0")
    writer.emit(f"j {park}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--contexts", type=int, default=2, choices=range(1, 9))
    parser.add_argument("--rounds", type=int, default=3)
    parser.add_argument("--length", type=int, default=40, help="instructions a block")
    parser.add_argument("--multiply-heavy", action="store_true",
                        help="multiplies with a use of the product 0 to 4 instructions later")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    writer = Writer(random.Random(args.seed), args.multiply_heavy)
    writer.lines += [
        "/* Generated by dv/scripts/rand_program.py, "
        f"--seed {args.seed} --contexts {args.contexts} "
        f"--rounds {args.rounds} --length {args.length}"
        f"{' --multiply-heavy' if args.multiply_heavy else ''} */",
        '#include "ak_isa.h"',
        "  .section .text.start, \"ax\"",
        "  .globl _start",
        "_start:",
    ]
    for ctx in range(args.contexts):
        context_code(writer, ctx, args.contexts, args.rounds, args.length)
    with open(args.out, "w") as handle:
        handle.write("\n".join(writer.lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())

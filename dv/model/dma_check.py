#!/usr/bin/env python3
# =============================================================================
# dma_check.py : model DMA descriptors against NumPy byte images
# =============================================================================

import argparse
import sys
import zlib

import numpy as np

import ak_job

BANK = 9
MEMORY_BASE = 0x4000_0000
MEMORY_BYTES = 0x8000

failures = 0


def fail(text):
    global failures
    failures += 1
    print("FAIL", text)


def bank_addresses(base, step, count):
    """Linear (step 1) or strided addresses of the memory unit document."""
    return [base + e * step for e in range(count)]


def check_moves(rng):
    for _ in range(12):
        count = int(rng.integers(1, 1025))
        to_bank = int(rng.integers(0, 2))
        step = 1 if rng.integers(0, 2) or count > 300 else int(rng.integers(2, 4))
        base = int(rng.integers(0, 1024 - (count - 1) * step))
        offset = 16 * int(rng.integers(0, (MEMORY_BYTES - 4 * count) // 16 + 1))
        memory = rng.integers(0, 256, MEMORY_BYTES, dtype=np.uint8)
        banks = rng.integers(0, 2 ** 32, (16, 1024), dtype=np.uint32)
        mode = 0 if step == 1 else 1
        desc = ak_job.desc(BANK, base=base, count=count & 0x3FF, step=0 if step == 1 else step, mode=mode,
                           direction=to_bank)
        image, system, status, results = ak_job.run_dma(0, [desc], [MEMORY_BASE + offset], banks, memory,
                                                        MEMORY_BASE)
        addresses = bank_addresses(base, step, count)
        # little-endian words at A + 4e
        words = memory[offset:offset + 4 * count].view("<u4")
        want_banks = banks.copy()
        want_memory = memory.copy()
        if to_bank:
            want_banks[BANK, addresses] = words
        else:
            want_memory[offset:offset + 4 * count] = banks[BANK, addresses].astype("<u4").view(np.uint8)
        if status != 0 or results != [count, 0]:
            fail(f"move N={count} to_bank {to_bank}: status {status} results {results}")
        if not np.array_equal(image, want_banks) or not np.array_equal(system, want_memory):
            fail(f"move N={count} to_bank {to_bank} step {step}: images differ "
                 f"({int(np.sum(image != want_banks))} bank words, {int(np.sum(system != want_memory))} bytes)")


def check_errors_and_refusals():
    memory = np.arange(MEMORY_BYTES, dtype=np.uint32).astype(np.uint8)
    banks = np.zeros((16, 1024), np.uint32)
    desc = ak_job.desc(BANK, count=64, direction=1)
    cases = {
        "op 1": (1, [desc], [MEMORY_BASE]),
        "slot 1 named": (0, [desc, ak_job.desc(10)], [MEMORY_BASE]),
        "slot 0 not named": (0, [None, ak_job.desc(10)], [MEMORY_BASE]),
        "address not a multiple of 16": (0, [desc], [MEMORY_BASE + 8]),
        "past the top of the address space": (0, [desc], [0xFFFF_FF10]),
    }
    for name, (op, descs, params) in cases.items():
        image, system, status, results = ak_job.run_dma(op, descs, params, banks, memory, MEMORY_BASE)
        if status != 4 or results != [0, 0] or not np.array_equal(image, banks) or not np.array_equal(system, memory):
            fail(f"refused {name}: status {status} results {results}")

    # a transfer that runs off the end of the memory image meets DECERR:
    # the beats before it are moved, the rest is not
    start = MEMORY_BYTES - 16 * 5
    image, system, status, results = ak_job.run_dma(0, [desc], [MEMORY_BASE + start], banks, memory, MEMORY_BASE)
    want = banks.copy()
    want[BANK, :20] = memory[start:start + 80].view("<u4")
    if status != 1 or results != [0, 0] or not np.array_equal(image, want):
        fail(f"error response: status {status} results {results}, expected 1 with 20 words moved")

    # a bank window smaller than the stream is a bounds fault
    image, system, status, results = ak_job.run_dma(0, [ak_job.desc(BANK, count=64, hi=31, direction=1)],
                                                    [MEMORY_BASE], banks, memory, MEMORY_BASE)
    if status != 2 or results != [0, 0]:
        fail(f"bounds: status {status} results {results}, expected 2")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="amber")
    args = parser.parse_args()
    rng = np.random.default_rng(zlib.crc32(args.seed.encode()))
    check_errors_and_refusals()
    check_moves(rng)
    print(f"dma_check: {failures} failure(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

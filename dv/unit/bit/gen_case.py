#!/usr/bin/env python3
# =============================================================================
# gen_case.py : ak_bit unit test cases and their expected results
# =============================================================================

import argparse
import pathlib
import random
import sys

import bit_ref as ref

SEEDS = {"amber": 11, "birch": 23, "cedar": 37, "dune": 41, "elm": 53}

HEADER_WORDS = 8
JOB_WORDS = 32
BANK_WORDS = 1024
NUM_BANK = 16

# Banks of the three groups, so that jobs of different groups never share a bank.
# The first of each group holds tables and prepared inputs and is never written,
# the last takes the output of jobs that are killed or fault and is never read.
GROUP_BANKS = {1: [0, 1, 2, 3, 4, 5], 2: [6, 7, 8, 9, 10], 3: [11, 12, 13, 14, 15]}

ACT_NONE = 0
ACT_KILL = 1
ACT_RESET = 2
ACT_DROPPED = 3

ISSUE_AFTER = 0
ISSUE_AT_ONCE = 1


class Case:
    def __init__(self, rng):
        self.rng = rng
        self.banks = [[rng.getrandbits(32) for _ in range(BANK_WORDS)] for _ in range(NUM_BANK)]
        self.init = [list(bank) for bank in self.banks]
        self.care = [[1] * BANK_WORDS for _ in range(NUM_BANK)]
        self.jobs = []
        self.backpressure = 0
        self.cpl_backpressure = 0
        self.budget = 0
        self.rate = 0
        self.used = set()
        self.prepared = {group: 0 for group in GROUP_BANKS}

    # -------------------------------------------------------------------------
    # Descriptors and regions
    # -------------------------------------------------------------------------

    def region(self, bank, count):
        base = self.rng.randrange(0, BANK_WORDS - count + 1)
        return base

    def desc(self, bank, base, count, direction, lo=0, hi=1023):
        word0 = ((count % 1024) << 21) | base
        word1 = (direction << 27) | (bank << 20) | (hi << 10) | lo
        return word0, word1

    def read_words(self, bank, base, count):
        return [self.banks[bank][(base + i) % BANK_WORDS] for i in range(count)]

    # -------------------------------------------------------------------------
    # Jobs
    # -------------------------------------------------------------------------

    def add(self, op, param, group, slots, issue=ISSUE_AFTER, fast=0, action=ACT_NONE, offset=0,
            expect_cpl=1, override=None):
        """slots: {slot: (bank, base, count, dir)} as issued. override: forced status."""
        param = [p & 0xFFFFFFFF for p in (list(param) + [0, 0, 0, 0])[:4]]
        valid = [0, 0, 0, 0]
        dirs = [0, 0, 0, 0]
        counts = [0, 0, 0, 0]
        words = [0] * 8
        for slot, (bank, base, count, direction, lo, hi) in slots.items():
            valid[slot] = 1
            dirs[slot] = direction
            counts[slot] = count % 1024
            words[2 * slot], words[2 * slot + 1] = self.desc(bank, base, count, direction, lo, hi)
            self.used.add(bank)
        mask = ref.check(op, valid, dirs, counts, param)
        status, results = ref.CST_ERROR, (mask, 0)
        if mask == 0:
            in_bank, in_base, in_count = slots[ref.SLOT_IN][:3]
            tab = None
            if ref.SLOT_TAB in slots:
                tab_bank, tab_base, tab_count = slots[ref.SLOT_TAB][:3]
                tab = self.read_words(tab_bank, tab_base, tab_count)
            out, results = ref.run(op, param, self.read_words(in_bank, in_base, in_count), tab)
            status = ref.CST_DONE
            if ref.SLOT_OUT in slots:
                out_bank, out_base, out_count = slots[ref.SLOT_OUT][:3]
                assert len(out) == out_count
                for i, value in enumerate(out):
                    address = (out_base + i) % BANK_WORDS
                    self.banks[out_bank][address] = value
                    if action != ACT_NONE or override is not None:
                        self.care[out_bank][address] = 0
        if override is not None:
            status, results = override, (0, 0)
        if action != ACT_NONE:
            status, results = 1, (0, 0)
        if action in (ACT_RESET, ACT_DROPPED):
            expect_cpl = 0
        record = [op, *param, sum(v << s for s, v in enumerate(valid)), *words, group, fast,
                  status, results[0] & 0xFFFFFFFF, results[1] & 0xFFFFFFFF, action, offset, issue,
                  expect_cpl]
        self.jobs.append(record + [0] * (JOB_WORDS - len(record)))

    def pick_banks(self, group, number):
        return self.rng.sample(GROUP_BANKS[group][1:-1], number)

    def prepared_region(self, group, count):
        """Words in the group's read-only bank for inputs written here, or None."""
        start = self.prepared[group]
        if start + count > BANK_WORDS:
            return None
        self.prepared[group] = start + count
        return GROUP_BANKS[group][0], start

    def poke(self, bank, word, value):
        self.banks[bank][word] = value & 0xFFFFFFFF
        self.init[bank][word] = value & 0xFFFFFFFF

    def random_job(self, group, op=None, issue=ISSUE_AFTER, fast=0, action=ACT_NONE, offset=0,
                   expect_cpl=1, size=None):
        rng = self.rng
        op = op or rng.choice([1, 2, 3, 4, 5, 6])
        if op == ref.OP_DEINT_TAB and self.prepared[group] >= BANK_WORDS:
            op = ref.OP_DEINT_RC
        banks = self.pick_banks(group, 2)
        if action != ACT_NONE:
            banks[1] = GROUP_BANKS[group][-1]
        if op == ref.OP_DEINT_RC:
            while True:
                esize = rng.choice([0, 0, 1, 2, 3])
                rows = rng.randrange(1, 80)
                cols = rng.randrange(1, 40)
                total = rows * cols << esize
                if size is not None:
                    rows, cols, esize, total = size
                if 0 < total <= ref.MAX_LLR and ref.ceil_div(rows << esize, 16) * cols <= ref.BUFFER_ROWS:
                    break
                if size is not None:
                    raise ValueError(f"shape {size} is refused by the unit")
            param = [rows | (cols << 11) | (esize << 22)]
            words = ref.ceil_div(total, 4)
            slots = {0: (banks[0], self.region(banks[0], words), words, 0, 0, 1023),
                     1: (banks[1], self.region(banks[1], words), words, 1, 0, 1023)}
        elif op == ref.OP_DEINT_TAB:
            room = BANK_WORDS - self.prepared[group]
            total = min(size or rng.randrange(1, 700), 2 * room)
            tab_words = ref.ceil_div(total, 2)
            tab_bank, tab_base = self.prepared_region(group, tab_words)
            words = ref.ceil_div(total, 4)
            perm = list(range(total))
            rng.shuffle(perm)
            for j in range(total):
                if rng.random() < 0.05:
                    perm[j] = rng.randrange(total, 65536)
            for w in range(tab_words):
                low = perm[2 * w]
                high = perm[2 * w + 1] if 2 * w + 1 < total else rng.getrandbits(16)
                self.poke(tab_bank, tab_base + w, low | (high << 16))
            param = [total]
            slots = {0: (banks[0], self.region(banks[0], words), words, 0, 0, 1023),
                     1: (banks[1], self.region(banks[1], words), words, 1, 0, 1023),
                     2: (tab_bank, tab_base, tab_words, 0, 0, 1023)}
        elif op == ref.OP_DESCRAMBLE:
            degree = rng.randrange(1, 33)
            poly = (1 << (degree - 1)) | (rng.getrandbits(degree - 1) if degree > 1 else 0)
            recover = rng.randrange(2)
            n = size or rng.randrange(max(1, degree), 3000)
            param = [n | (recover << 16), poly, rng.getrandbits(32)]
            words = ref.ceil_div(n, 32)
            in_base = self.region(banks[0], words)
            slots = {0: (banks[0], in_base, words, 0, 0, 1023),
                     1: (banks[1], self.region(banks[1], words), words, 1, 0, 1023)}
        elif op == ref.OP_CRC:
            width = rng.randrange(1, 33)
            refin = rng.randrange(2)
            refout = rng.randrange(2)
            n = size or rng.randrange(1, 3000)
            if not refin:
                n = max(8, n - n % 8)
            poly = rng.getrandbits(width) | 1
            init = rng.getrandbits(32)
            xorout = rng.getrandbits(32)
            param = [n | (width << 16) | (refin << 22) | (refout << 23), poly, init, xorout]
            words = ref.ceil_div(n + width, 32)
            in_bank, in_base = banks[0], self.region(banks[0], words)
            region = self.prepared_region(group, words) if rng.random() < 0.6 else None
            if region is not None:
                # message with its correct CRC after it
                in_bank, in_base = region
                data = [rng.getrandbits(32) for _ in range(words)]
                value, _ = ref.crc(ref.words_to_bits(data, n + width), n, width, poly, init, refin,
                                   refout, xorout)
                for i in range(width):
                    position = n + i
                    bit = (value >> i) & 1
                    data[position // 32] = (data[position // 32] & ~(1 << (position % 32))) \
                        | (bit << (position % 32))
                for i, value in enumerate(data):
                    self.poke(in_bank, in_base + i, value)
            slots = {0: (in_bank, in_base, words, 0, 0, 1023)}
        elif op == ref.OP_PACK:
            n = size or rng.randrange(1, 4097)
            param = [n | (rng.randrange(8) << 16)]
            slots = {0: (banks[0], self.region(banks[0], ref.ceil_div(n, 4)), ref.ceil_div(n, 4), 0, 0, 1023),
                     1: (banks[1], self.region(banks[1], ref.ceil_div(n, 32)), ref.ceil_div(n, 32), 1, 0, 1023)}
        else:
            n = size or rng.randrange(1, 4097)
            param = [n | (rng.randrange(32) << 16)]
            slots = {0: (banks[0], self.region(banks[0], ref.ceil_div(n, 32)), ref.ceil_div(n, 32), 0, 0, 1023),
                     1: (banks[1], self.region(banks[1], ref.ceil_div(n, 4)), ref.ceil_div(n, 4), 1, 0, 1023)}
        self.add(op, param, group, slots, issue=issue, fast=fast, action=action, offset=offset,
                 expect_cpl=expect_cpl)

    # -------------------------------------------------------------------------
    # Output
    # -------------------------------------------------------------------------

    def write(self, out):
        out.mkdir(parents=True, exist_ok=True)
        header = [len(self.jobs), self.backpressure, self.cpl_backpressure, self.budget,
                  sum(1 << b for b in self.used), self.rate, 0, 0]
        words = header + [w for job in self.jobs for w in job]
        (out / "case.hex").write_text("".join(f"{w & 0xFFFFFFFF:08x}\n" for w in words))
        (out / "bank_init.hex").write_text(
            "".join(f"{w:08x}\n" for bank in self.init for w in bank))
        (out / "bank_expect.hex").write_text(
            "".join(f"{w:08x}\n" for bank in self.banks for w in bank))
        (out / "bank_care.hex").write_text(
            "".join(f"{w:x}\n" for bank in self.care for w in bank))


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------


def scenario_random(case, rng):
    case.backpressure = 30
    case.cpl_backpressure = 30
    for index in range(24):
        group = rng.choice([1, 2, 3])
        issue = ISSUE_AT_ONCE if rng.random() < 0.3 else ISSUE_AFTER
        fast = 1 if issue == ISSUE_AFTER and rng.random() < 0.3 else 0
        case.random_job(group, issue=issue, fast=fast)


def scenario_ops(case, rng):
    """Every op with edge shapes, no backpressure."""
    case.random_job(1, ref.OP_DEINT_RC, size=(75, 16, 0, 1200))
    case.random_job(2, ref.OP_DEINT_RC, size=(1, 1, 0, 1))
    case.random_job(3, ref.OP_DEINT_RC, size=(3, 5, 3, 120))
    case.random_job(1, ref.OP_DEINT_RC, size=(128, 16, 0, 2048))
    case.random_job(2, ref.OP_DEINT_RC, size=(2, 7, 2, 56))
    case.random_job(3, ref.OP_DEINT_TAB, size=1)
    case.random_job(1, ref.OP_DEINT_TAB, size=2048)
    for n in (1, 31, 32, 33, 900, 1023):
        case.random_job(rng.choice([1, 2, 3]), ref.OP_DESCRAMBLE, size=max(n, 32))
    for n in (1, 8, 32, 64, 900, 993):
        case.random_job(rng.choice([1, 2, 3]), ref.OP_CRC, size=n)
    for n in (1, 16, 17, 4096):
        case.random_job(rng.choice([1, 2, 3]), ref.OP_PACK, size=n)
        case.random_job(rng.choice([1, 2, 3]), ref.OP_UNPACK, size=n)
    # catalogue CRC-32 of "123456789" with the CRC after it
    bank, base = case.prepared_region(3, 4)
    message = b"123456789"
    words = [0] * 4
    for i, byte in enumerate(message):
        words[i // 4] |= byte << (8 * (i % 4))
    value = 0xCBF43926
    words[2] |= (value & 0xFFFFFF) << 8
    words[3] = value >> 24
    for i, w in enumerate(words):
        case.poke(bank, base + i, w)
    case.add(ref.OP_CRC, [72 | (32 << 16) | (1 << 22) | (1 << 23), 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF],
             3, {0: (bank, base, 4, 0, 0, 1023)})
    assert case.jobs[-1][17] == 0xCBF43926 and case.jobs[-1][18] == 1


def scenario_refuse(case, rng):
    """Each refused configuration, then a good job of another group at once."""
    bad = [
        (0x07, [1], {0: (0, 0, 1, 0, 0, 1023), 1: (1, 0, 1, 1, 0, 1023)}),
        (0x00, [1], {0: (0, 0, 1, 0, 0, 1023)}),
        (ref.OP_CRC, [8 | (8 << 16) | (1 << 22), 7], {0: (0, 0, 1, 0, 0, 1023), 1: (1, 0, 1, 1, 0, 1023)}),
        (ref.OP_CRC, [8 | (8 << 16) | (1 << 22), 7], {0: (0, 0, 1, 1, 0, 1023)}),
        (ref.OP_CRC, [8 | (8 << 16) | (1 << 22), 7], {0: (0, 0, 2, 0, 0, 1023)}),
        (ref.OP_CRC, [8 | (33 << 16) | (1 << 22), 7], {0: (0, 0, 2, 0, 0, 1023)}),
        (ref.OP_CRC, [9 | (8 << 16), 7], {0: (0, 0, 1, 0, 0, 1023)}),
        (ref.OP_CRC, [0 | (8 << 16) | (1 << 22), 7], {0: (0, 0, 1, 0, 0, 1023)}),
        (ref.OP_DESCRAMBLE, [64, 0], {0: (0, 0, 2, 0, 0, 1023), 1: (1, 0, 2, 1, 0, 1023)}),
        (ref.OP_DESCRAMBLE, [4 | (1 << 16), 0x40], {0: (0, 0, 1, 0, 0, 1023), 1: (1, 0, 1, 1, 0, 1023)}),
        (ref.OP_DESCRAMBLE, [40000, 0x40], {0: (0, 0, 1, 0, 0, 1023), 1: (1, 0, 1, 1, 0, 1023)}),
        (ref.OP_DEINT_RC, [0 | (4 << 11)], {0: (0, 0, 1, 0, 0, 1023), 1: (1, 0, 1, 1, 0, 1023)}),
        (ref.OP_DEINT_RC, [64 | (64 << 11)], {0: (0, 0, 1024, 0, 0, 1023), 1: (1, 0, 1024, 1, 0, 1023)}),
        (ref.OP_DEINT_RC, [200 | (10 << 11)], {0: (0, 0, 500, 0, 0, 1023), 1: (1, 0, 500, 1, 0, 1023)}),
        (ref.OP_DEINT_RC, [4 | (4 << 11)], {0: (0, 0, 4, 0, 0, 1023), 1: (1, 0, 4, 1, 0, 1023),
                                           2: (2, 0, 4, 0, 0, 1023)}),
        (ref.OP_DEINT_TAB, [4], {0: (0, 0, 1, 0, 0, 1023), 1: (1, 0, 1, 1, 0, 1023)}),
        (ref.OP_DEINT_TAB, [3000], {0: (0, 0, 750, 0, 0, 1023), 1: (1, 0, 750, 1, 0, 1023),
                                    2: (2, 0, 1500, 0, 0, 1023)}),
        (ref.OP_PACK, [5000], {0: (0, 0, 1250, 0, 0, 1023), 1: (1, 0, 157, 1, 0, 1023)}),
        (ref.OP_UNPACK, [0], {0: (0, 0, 1, 0, 0, 1023), 1: (1, 0, 1, 1, 0, 1023)}),
        (ref.OP_PACK, [32], {0: (0, 0, 8, 0, 0, 1023), 1: (1, 0, 1, 1, 0, 1023), 3: (3, 0, 1, 0, 0, 1023)}),
    ]
    for op, param, slots in bad:
        case.add(op, param, 1, slots)
        assert case.jobs[-1][16] == ref.CST_ERROR, (op, param)
        case.random_job(2, issue=ISSUE_AT_ONCE)
    case.backpressure = 20


def scenario_kill(case, rng):
    """A long job killed at a random time, another group's job queued behind it."""
    case.cpl_backpressure = 20
    for round_index in range(6):
        victim = rng.choice([ref.OP_DEINT_RC, ref.OP_DEINT_TAB, ref.OP_DESCRAMBLE, ref.OP_UNPACK])
        size = {ref.OP_DEINT_RC: (75, 16, 0, 1200), ref.OP_DEINT_TAB: 500,
                ref.OP_DESCRAMBLE: 3000, ref.OP_UNPACK: 3000}[victim]
        case.random_job(2, victim, size=size, action=ACT_KILL, offset=rng.randrange(2, 120))
        # a queued job of the killed group, dropped without a completion
        if round_index % 2:
            case.random_job(2, ref.OP_DESCRAMBLE, size=900, issue=ISSUE_AT_ONCE, action=ACT_DROPPED)
        case.random_job(3, issue=ISSUE_AT_ONCE)
    case.backpressure = 25


def scenario_reset(case, rng):
    """Reset in mid-job, a job offered in the first cycle after reset, then more jobs."""
    case.random_job(1, ref.OP_DEINT_RC, size=(75, 16, 0, 1200), action=ACT_RESET,
                    offset=rng.randrange(5, 150))
    case.random_job(2, ref.OP_CRC, size=900)
    case.random_job(3, ref.OP_DESCRAMBLE, size=900)
    case.random_job(1, ref.OP_DESCRAMBLE, size=2000, action=ACT_RESET, offset=rng.randrange(5, 60))
    case.random_job(2, ref.OP_CRC, size=rng.randrange(1, 500))
    case.random_job(3, ref.OP_DEINT_TAB, size=300)


def scenario_bounds(case, rng):
    """A window that the generator leaves, then a good job of another group."""
    for op in (ref.OP_DEINT_RC, ref.OP_DESCRAMBLE, ref.OP_CRC, ref.OP_PACK):
        if op == ref.OP_DEINT_RC:
            param, words_in, words_out = [75 | (16 << 11)], 300, 300
        elif op == ref.OP_DESCRAMBLE:
            param, words_in, words_out = [900, 0x48, 5], 29, 29
        elif op == ref.OP_CRC:
            param, words_in, words_out = [900 | (24 << 16) | (1 << 22), 0x864CFB], 29, 0
        else:
            param, words_in, words_out = [1024], 256, 32
        slots = {0: (1, 100, words_in, 0, 100, 100 + words_in // 2)}
        if words_out:
            slots[1] = (5, 0, words_out, 1, 0, 1023)
        case.add(op, param, 1, slots, override=ref.CST_BOUNDS)
        case.care[5] = [0] * BANK_WORDS
        case.random_job(2, issue=ISSUE_AT_ONCE)


def scenario_rate(case, rng, shapes=None):
    """Deinterleaver shapes, long and short columns and rows, without stalls."""
    case.rate = 4
    shapes = shapes or [(75, 16, 0), (3, 16, 0), (2, 64, 0), (4, 48, 0), (1, 128, 0), (300, 1, 0),
                        (150, 2, 0), (13, 4, 1), (5, 40, 0), (40, 5, 0), (2, 30, 2), (25, 3, 1),
                        (1, 128, 3), (128, 1, 3), (7, 9, 2), (4, 4, 0), (7, 100, 0), (100, 7, 0),
                        (6, 50, 0), (50, 6, 0), (3, 70, 1), (70, 3, 1)]
    for rows, cols, esize in shapes:
        case.random_job(rng.choice([1, 2, 3]), ref.OP_DEINT_RC,
                        size=(rows, cols, esize, rows * cols << esize))


def scenario_rate_stride4(case, rng):
    """Columns or rows of four LLRs whose other side is not a multiple of four."""
    scenario_rate(case, rng, [(4, 50, 0), (50, 4, 0), (4, 31, 0), (31, 4, 0)])


def scenario_budget(case, rng):
    """Deinterleave 1,200 LLRs, descramble and CRC 900 bits, issued back to back."""
    case.budget = 450
    case.random_job(1, ref.OP_DEINT_RC, size=(75, 16, 0, 1200), issue=ISSUE_AFTER)
    case.random_job(1, ref.OP_DESCRAMBLE, size=900, issue=ISSUE_AT_ONCE)
    case.random_job(1, ref.OP_CRC, size=900, issue=ISSUE_AT_ONCE)


SCENARIOS = {"random": scenario_random, "ops": scenario_ops, "refuse": scenario_refuse,
             "kill": scenario_kill, "reset": scenario_reset, "bounds": scenario_bounds,
             "budget": scenario_budget, "rate": scenario_rate,
             "rate_stride4": scenario_rate_stride4}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("seed", choices=sorted(SEEDS))
    parser.add_argument("out")
    args = parser.parse_args()
    rng = random.Random(SEEDS[args.seed] * 1000 + sorted(SCENARIOS).index(args.scenario))
    case = Case(rng)
    SCENARIOS[args.scenario](case, rng)
    case.write(pathlib.Path(args.out))
    return 0


if __name__ == "__main__":
    sys.exit(main())

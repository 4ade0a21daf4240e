#!/usr/bin/env python3
# =============================================================================
# top_case.py : bit accelerator top-level cases and their check
# =============================================================================

# gen writes cases.txt (commands for tb_top's bit test) and expect.json;
# check compares results.txt, written by the testbench, with expect.json.

import argparse
import json
import pathlib
import random
import sys

import bit_ref as ref
import gen_case

TABLE = {1: 0x11100, 2: 0x11480}
RESULT = {1: 16, 2: 100}
DONE = {1: 1, 2: 2}
CTX = {1: 0, 2: 1}
MAX_TABLE_JOBS = 20
JOB_WORDS = 11

VARIANT = {ref.OP_DEINT_RC: 0, ref.OP_DEINT_TAB: 1, ref.OP_DESCRAMBLE: 2, ref.OP_CRC: 3,
           ref.OP_PACK: 4, ref.OP_UNPACK: 5}
REFUSED_OP = 6
REFUSED_SLOTS = 7
UNIT_BIT = 4


class TopCase(gen_case.Case):
    """Inputs come only from each group's prepared bank, so a task that is
    aborted and run again from its start gives the same results."""

    def region(self, bank, count):
        return self.rng.randrange(0, gen_case.BANK_WORDS - count + 1)

    def __init__(self, rng):
        super().__init__(rng)
        self.second = {group: 0 for group in gen_case.GROUP_BANKS}

    def pick_banks(self, group, number):
        return self.rng.sample(gen_case.GROUP_BANKS[group][2:], number)

    def input_region(self, group, count, table):
        """The prepared bank, or the second read-only bank when the table is there."""
        if not table:
            return self.prepared_region(group, count)
        start = self.second[group]
        if start + count > gen_case.BANK_WORDS:
            return None
        self.second[group] = start + count
        return gen_case.GROUP_BANKS[group][1], start

    def random_job(self, group, op=None, size=None, **kwargs):
        before = len(self.jobs)
        super().random_job(group, op=op, size=size, **kwargs)
        record = self.jobs[before]
        # move the input to the prepared bank, under a fresh copy of its words
        word0, word1 = record[6], record[7]
        count = ((word0 >> 21) & 0x7FF) or 1024
        bank = (word1 >> 20) & 15
        base = word0 & 0x3FF
        if bank != gen_case.GROUP_BANKS[group][0]:
            region = self.input_region(group, count, record[0] == ref.OP_DEINT_TAB)
            if region is None:
                self.jobs.pop()
                return False
            new_bank, new_base = region
            for i in range(count):
                self.poke(new_bank, new_base + i, self.init[bank][(base + i) % 1024])
            self.jobs.pop()
            self.rebuild(record, new_bank, new_base)
        return True

    def rebuild(self, record, in_bank, in_base):
        slots = {}
        for slot in range(3):
            if record[5] >> slot & 1:
                word0, word1 = record[6 + 2 * slot], record[7 + 2 * slot]
                bank = (word1 >> 20) & 15
                base = word0 & 0x3FF
                count = ((word0 >> 21) & 0x7FF) or 1024
                direction = (word1 >> 27) & 1
                if slot == 0:
                    bank, base = in_bank, in_base
                slots[slot] = (bank, base, count, direction, 0, 1023)
        self.add(record[0], record[1:5], record[14], slots)


def generate(test, seed_name, out):
    rng = random.Random(gen_case.SEEDS[seed_name] * 7919 + len(test))
    case = TopCase(rng)
    groups = [1] if test == "bit_budget" else [1, 2]
    per_group = {1: [], 2: []}

    if test == "bit_budget":
        case.random_job(1, ref.OP_DEINT_RC, size=(75, 16, 0, 1200))
        case.random_job(1, ref.OP_DESCRAMBLE, size=900)
        case.random_job(1, ref.OP_CRC, size=900)
        per_group[1] = list(range(len(case.jobs)))
    else:
        for group in groups:
            for index in range(10):
                op = rng.choice([1, 2, 3, 4, 5, 6])
                if op in (ref.OP_PACK, ref.OP_UNPACK):
                    size = rng.randrange(1, 1500)
                elif op == ref.OP_DEINT_TAB:
                    size = rng.randrange(1, 300)
                else:
                    size = None
                if case.random_job(group, op, size=size):
                    per_group[group].append(len(case.jobs) - 1)
            # one refused job of each kind
            for variant in (REFUSED_OP, REFUSED_SLOTS):
                bank = gen_case.GROUP_BANKS[group][2]
                op = 0x7F if variant == REFUSED_OP else ref.OP_CRC
                slots = {0: (bank, 0, 1, 0, 0, 1023), 1: (bank + 1, 0, 1, 1, 0, 1023)}
                case.add(op, [8 | (8 << 16) | (1 << 22), 7], group, slots)
                per_group[group].insert(rng.randrange(len(per_group[group]) + 1), len(case.jobs) - 1)

    commands = []
    expect = {"results": {}, "banks": {}}
    for group in groups:
        jobs = per_group[group]
        assert len(jobs) <= MAX_TABLE_JOBS
        mask = 0
        table = [len(jobs), 0]
        for number, index in enumerate(jobs):
            record = case.jobs[index]
            op = record[0]
            variant = VARIANT.get(op, REFUSED_OP)
            if op == ref.OP_CRC and record[5] & 2:
                variant = REFUSED_SLOTS
            for slot in range(3):
                if record[5] >> slot & 1:
                    mask |= 1 << ((record[7 + 2 * slot] >> 20) & 15)
            table += [variant] + record[6:12] + record[1:5]
            status = record[16]
            expect["results"][str(RESULT[group] + 3 * number)] = [
                (1 << 31) | (status << 4) | UNIT_BIT, record[17], record[18]]
        table[1] = mask
        for offset, word in enumerate(table):
            commands.append(f"dtcm {TABLE[group] + 4 * offset:x} {word & 0xFFFFFFFF:x}")

    # every word that the jobs read is in the two read-only banks of a group
    for group in groups:
        for bank, used in ((gen_case.GROUP_BANKS[group][0], case.prepared[group]),
                           (gen_case.GROUP_BANKS[group][1], case.second[group])):
            for word in range(used):
                commands.append(f"bank {bank} {word} {case.init[bank][word]:x}")

    for group in groups:
        commands.append(f"ctx {CTX[group]} {group}")
    for group in groups:
        commands.append(f"start {CTX[group]}")
    if test == "bit_abort":
        delay = rng.randrange(200, 2500)
        commands.append(f"delay {delay}")
        commands.append(f"abort 1 {DONE[1]}")
        commands.append(f"post {CTX[1]}")
    for group in groups:
        commands.append(f"wait {DONE[group]} 1")
    if test == "bit_budget":
        commands.append("budget 450")

    # output regions of every job that completes
    for group in groups:
        for index in per_group[group]:
            record = case.jobs[index]
            if record[16] != ref.CST_DONE or not record[5] & 2:
                continue
            word0, word1 = record[8], record[9]
            bank = (word1 >> 20) & 15
            base = word0 & 0x3FF
            count = ((word0 >> 21) & 0x7FF) or 1024
            commands.append(f"dump {bank} {base} {count}")
            for i in range(count):
                expect["banks"][f"{bank} {(base + i) % 1024}"] = case.banks[bank][(base + i) % 1024]
    for group in groups:
        commands.append(f"mbox {RESULT[group]} {3 * len(per_group[group])}")

    out.mkdir(parents=True, exist_ok=True)
    (out / "cases.txt").write_text("\n".join(commands) + "\n")
    (out / "expect.json").write_text(json.dumps(expect))


def check(out):
    expect = json.loads((out / "expect.json").read_text())
    errors = 0
    seen_banks = {}
    seen_mbox = {}
    for line in (out / "results.txt").read_text().splitlines():
        fields = line.split()
        if fields[0] == "bank":
            seen_banks[f"{fields[1]} {fields[2]}"] = int(fields[3], 16)
        elif fields[0] == "mbox":
            seen_mbox[int(fields[1])] = int(fields[2], 16)
        elif fields[0] == "span":
            print(f"bit jobs: {fields[1]} cycles from the first issue to the last completion")
    for base, words in expect["results"].items():
        base = int(base)
        got = [seen_mbox.get(base + i) for i in range(3)]
        if got != words:
            print(f"result at mailbox {base}: {got}, expected {[hex(w) for w in words]}")
            errors += 1
    for key, value in expect["banks"].items():
        if seen_banks.get(key) != value:
            if errors < 20:
                print(f"bank {key}: {seen_banks.get(key)}, expected {value:08x}")
            errors += 1
    if not expect["results"]:
        print("no results to check")
        errors += 1
    print(f"{'PASS' if errors == 0 else 'FAIL'}: {len(expect['results'])} results, "
          f"{len(expect['banks'])} bank words, {errors} errors")
    return 0 if errors == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["gen", "check"])
    parser.add_argument("test")
    parser.add_argument("seed", choices=sorted(gen_case.SEEDS))
    parser.add_argument("out")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    if args.action == "gen":
        generate(args.test, args.seed, out)
        return 0
    return check(out)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# dma_model_check.py : DMA descriptors of the unit testbench against the model
# =============================================================================
"""Reads the record that tb_dma writes with +dump and runs every completed
descriptor through the reference model (dv/model, ak_job.run_dma). Status and
result words must agree, and for CST_DONE the bank or system memory words
that the RTL produced must equal the model's. Descriptors stopped by an
error response (CST_ABORTED) are left out."""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import ak_job  # noqa: E402


def words_of(line, tag):
    fields = line.split()
    if not fields or fields[0] != tag:
        raise ValueError(f"expected a {tag} line, read {line[:40]!r}")
    # Unknown words are those of a refused descriptor's unwritten source
    return [int(word, 16) if "x" not in word else 0 for word in fields[1:]]


def records(path):
    lines = [line for line in Path(path).read_text().splitlines() if line.strip()]
    index = 0
    while index < len(lines):
        head = lines[index].split()
        if head[0] != "D" or len(head) != 12:
            raise ValueError(f"line {index + 1}: not a descriptor line")
        record = dict(zip(["id", "to_bank", "bank", "base", "words", "hi"], map(int, head[1:7])))
        record["addr"] = int(head[7], 16)
        record.update(zip(["op", "dvalid", "status", "result0"], map(int, head[8:12])))
        record["source"] = words_of(lines[index + 1], "S")
        index += 2
        record["result"] = None
        if record["status"] == 0:
            record["result"] = words_of(lines[index], "R")
            index += 1
        yield record


def check(record):
    n = record["words"]
    addr = record["addr"]
    bank = record["bank"]
    first = ak_job.desc(bank, base=record["base"], count=n, hi=record["hi"], direction=record["to_bank"])
    second = ak_job.desc(bank ^ 1, base=record["base"], count=n, hi=record["hi"],
                         direction=record["to_bank"])
    descs = [first if record["dvalid"] & 1 else None, second if record["dvalid"] & 2 else None]
    while descs and descs[-1] is None:
        descs.pop()

    # System memory from 16 bytes before the first word to 16 bytes after
    # the last, holding the testbench's guard pattern around the source
    base = (addr - 16) & 0xFFFF_FFF0
    count = (4 * n + 32 + (addr - base) + 15) // 16 * 4
    memory = np.array([~(base + 4 * k) & 0xFFFF_FFFF for k in range(count)], dtype="<u4")
    first_word = (addr - base) // 4
    banks = np.zeros((16, 1024), dtype=np.uint32)
    if record["to_bank"]:
        memory[first_word:first_word + n] = record["source"]
    else:
        banks[bank, record["base"]:record["base"] + n] = record["source"]

    image, system, status, results = ak_job.run_dma(record["op"], descs, [addr], banks,
                                                    memory.view(np.uint8), base)
    problems = []
    if status != record["status"] or results[0] != record["result0"]:
        problems.append(f"status {record['status']} result {record['result0']}, "
                        f"model status {status} result {results[0]}")
    if record["status"] == 0 and status == 0:
        if record["to_bank"]:
            model = image[bank, record["base"]:record["base"] + n].tolist()
            if len(model) != len(record["result"]):
                problems.append(f"{len(record['result'])} bank words read back, {len(model)} written")
            elif model != record["result"]:
                bad = next(k for k in range(n) if model[k] != record["result"][k])
                problems.append(f"bank word {record['base'] + bad}: RTL {record['result'][bad]:08x}, "
                                f"model {model[bad]:08x}")
        else:
            model = system.view("<u4")[first_word - 4:first_word + n + 4].tolist()
            if len(model) != len(record["result"]):
                problems.append(f"{len(record['result'])} memory words read back, {len(model)} "
                                "in the model")
            elif model != record["result"]:
                bad = next(k for k in range(len(model)) if model[k] != record["result"][k])
                problems.append(f"memory word {bad - 4}: RTL {record['result'][bad]:08x}, "
                                f"model {model[bad]:08x}")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    args = parser.parse_args()
    checked = 0
    failed = 0
    for record in records(args.dump):
        # An error response comes from the subordinate, which the model
        # does not see
        if record["status"] == 1:
            continue
        checked += 1
        for problem in check(record):
            failed += 1
            print(f"FAIL descriptor {record['id']}: {problem}")
    print(f"dma model check: {checked} descriptors, {failed} disagreements")
    if checked == 0 or failed:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

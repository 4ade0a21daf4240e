#!/usr/bin/env python3
# =============================================================================
# ctl_replay.py : controller unit-test trace checked by the reference model
# =============================================================================

import argparse
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
UNIT = ROOT / "dv" / "unit" / "ctl"
CASES = ROOT / "dv" / "tests" / "cases" / "ctl"
BUILD = ROOT / "build" / "model" / "ctl"
REPLAY = ROOT / "build" / "model" / "ak_model_replay"

# Tests whose contexts only yield, divide, loop and fault: the unit
# testbench's own scheduler then decides nothing the model needs to be told
# beyond its aborts and the banks it holds for other groups.
TESTS = ("loops", "multi_yield", "div_yield_div", "div_starve", "faults", "faults_more",
         "random_multi_amber", "random_multi_birch", "random_multi_cedar")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=TESTS)
    args = parser.parse_args()

    for needed in (REPLAY, UNIT / "run_ctl.py", UNIT / "tb_ctl.sv"):
        if not needed.exists():
            print(f"ctl_replay: {needed} missing", file=sys.stderr)
            return 2
    sys.dont_write_bytecode = True
    sys.path.insert(0, str(UNIT))
    import run_ctl  # noqa: E402

    if args.test.startswith("random_multi_"):
        spec = run_ctl.random_multi_test(args.test[len("random_multi_"):])
    else:
        spec = run_ctl.TESTS[args.test]
    work = BUILD / args.test
    work.mkdir(parents=True, exist_ok=True)

    # programs, image and context arguments
    image, plusargs, contexts = {}, list(spec.get("plusargs", [])), []
    mask = 0
    for ctx, source in spec["ctx"].items():
        text_base = run_ctl.TEXT_BASE if spec.get("single") else run_ctl.TEXT_BASE + ctx * run_ctl.TEXT_SLICE
        data_base = run_ctl.DATA_BASE if spec.get("single") else run_ctl.DATA_BASE + ctx * run_ctl.DATA_SLICE
        elf = work / f"ctx{ctx}.elf"
        source_path = CASES / source
        if spec.get("generate"):
            source_path = work / source
            run_ctl.generate(spec["generate"], source_path, spec.get("count", 400), spec.get("yields", False), ctx)
        run_ctl.build(source_path, text_base, data_base, False, elf)
        table = run_ctl.symbols(elf)
        image.update(run_ctl.load_segments(elf))
        group = spec.get("groups", {}).get(ctx, ctx + 1)
        mask |= 1 << ctx
        plusargs += [f"+pc{ctx}={text_base:x}", f"+group{ctx}={group}"]
        if spec["mode"] != "faults" or "fault" not in source:
            plusargs.append(f"+tohost{ctx}={table['tohost']:x}")
        contexts.append(f"{ctx}:{text_base:x}:{group}")
    options = dict(arg[1:].split("=", 1) for arg in plusargs if "=" in arg)
    bank_mask = int(options.get("bank_mask", "0"), 16)
    banks = [f"bank:{b}:{options.get('bank_group', '1')}" for b in range(16) if bank_mask >> b & 1]
    image_path = work / "image.hex"
    image_path.write_text("".join(f"{a:05x} {w:08x}\n" for a, w in sorted(image.items())))
    trace_path = work / "trace.txt"
    if trace_path.exists():
        trace_path.unlink()

    # simulation, run in the work folder because the simulator leaves files there
    files = work / "files.f"
    sources = (ROOT / "rtl" / "ctl" / "ak_ctl.f").read_text().split()
    files.write_text("".join(f"{ROOT / name}\n" for name in sources))
    command = [str(ROOT / "tools" / "sim"), "-f", str(files), str(UNIT / "tb_ctl.sv"), "--top", "tb_ctl",
               f"+image={image_path}", f"+trace={trace_path}", f"+ctxs={mask:x}"] + plusargs
    result = subprocess.run(command, cwd=work, capture_output=True, text=True)
    (work / "sim.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0 or not trace_path.exists():
        print(f"ctl_replay: simulation failed (exit {result.returncode}), see {work / 'sim.log'}")
        return 1

    # replay
    # the unit testbench's register bus answers an error from offset 0x800 on
    replay = subprocess.run([str(REPLAY), str(image_path), str(trace_path)] + banks + ["regerr:800"] + contexts,
                            capture_output=True, text=True)
    print(replay.stdout.strip())
    if replay.stderr:
        print(replay.stderr.strip(), file=sys.stderr)
    return replay.returncode


if __name__ == "__main__":
    sys.exit(main())

# Angklung-BBP

Angklung-BBP is a programmable baseband processor IP that receives a
four-antenna OFDM stream and a narrowband single-carrier stream at the same
time from one instruction stream. An RV32IMC controller with eight hardware
task contexts issues long vector jobs, one per cycle, to execution units that
work concurrently on their own data banks. Banks pass between units by
reconnecting a crossbar, never by copying, and every bank has one owner.

## Block diagram

```
 sample ports (5) ──► ak_dfe ──capture──┐
 gain words (4)  ◄──  detect, AGC       │
                                        ▼
            ┌──────────── ak_mem: 16 banks x 1,024 complex words ─────────────┐
            │  address generators, ownership tags, tickets, bank crossbar      │
            └──▲──────────▲───────────▲──────────▲─────────▲──────────▲───────┘
               │          │           │          │         │          │
            ak_cmac0   ak_cmac1    ak_calu     ak_vit    ak_bit     ak_dma ──► AXI4
               ▲          ▲           ▲          ▲         ▲          ▲
               └──────────┴─── jobs ──┴──────────┴─────────┴──────────┘
                                      │
          ak_sched ◄──────────────► ak_ctl (RV32IMC, 8 contexts, ITCM, DTCM)
          EDF pick, events,            │
          abort, watchdog           ak_cfg ◄── APB4, o_irq
```

## Features

The following table lists the units and which of them are built. Only built
units are in `rtl/ak_top.f`.

| Unit | Function | Built |
|---|---|---|
| ak_ctl | RV32IMC five-stage controller, eight contexts, two-level zero-overhead loops, 16 KB ITCM, 8 KB DTCM, vector issue | yes |
| ak_sched | Eight contexts, 32 task groups, EDF pick, events, timers, abort, deadline watchdog | yes |
| ak_mem | 16 banks with sub-bank skew, address generators, ownership and tickets, crossbar | yes |
| ak_cmac (x2) | Radix-4 FFT, dot product, correlation, complex vector multiply, matrix-vector | one instance (CMAC0) |
| ak_calu | Complex add and subtract, magnitude, max search, NCO rotation, CORDIC, soft demapper | no |
| ak_dfe | Five sample ports, two capture channels with detector, AGC and noise floor | yes |
| ak_vit | K=7 64-state soft Viterbi decoder | no |
| ak_bit | Deinterleaver, descrambler, CRC, bit packing | no |
| ak_dma | 128-bit AXI4 manager with per-context descriptor queues | no (AXI outputs held idle) |
| ak_cfg | APB4 registers, interrupts, run control, per-task counters | yes |

## Build and test

The checks run from the repository root:

```
make lint test elab
```

`make lint` runs Verilator and slang on the whole design and on each unit,
`make test` runs every test list in parallel and prints `N passed, N failed`,
and `make elab` has synthesis read the whole design and refuse latches,
combinational loops and undriven or multiply driven nets. Outside CI,
`make model` runs the protocol models, `make formal` the proofs,
`make sqnr` the FFT SQNR sweep, `make mutants` the mutant table and
`make synth` the synthesis of the whole design. `.ci/run` installs what the
checks need and runs the three CI targets.

The tools, their versions and the tool that runs each step are listed in
`tools/README.rst`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, reset, address map, instruction set extension, abort, meeting requests |
| `doc/registers.rst` | Register map |
| `doc/units/` | One document per unit |
| `doc/protocol.rst` | Model-checked ownership, ticket and issue rules |
| `doc/formal.rst` | Formal proofs |
| `doc/verification.rst` | Test plan, cover points and known issues |
| `doc/design_review.rst` | Design review findings and their tests |

## Measured results

The following table gives measured figures against the requirements'
targets, with the make target that measured each.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Yield in ID to the next context's first instruction in EX | 4 cycles | 3 cycles, both resume alignments | `make test TESTS=top_yield_latency` |
| Yield in ID to the live crossbar connection of that context's first job | 4 cycles | 4 cycles | `make test TESTS=top_yield_latency` |
| Abort request to every bank, unit slot and context released | 64 cycles | 12 cycles at most | `make test TESTS='top_*'` |
| FFT SQNR, every size, full scale to 48 dB below | 60 dB | 65.0 dB worst case | `make sqnr` |
| Combined workload, 200 seeds | 0 deadline misses | not run (accelerators not built) | |
| Clock at the ASAP7 slow corner, whole design | 360 MHz (2.78 ns) | met by 8 ps, synthesis estimate only, no layout | `make synth` |

`make synth` reports about 430,000 cells, 75,000 of them registers, with the
64 sub-bank macros and the three ITCM and DTCM macros placed. Layout
(`make pnr`) and the equivalence check have not been run. Failing and open
items are listed in `dv/tests/known_issues.txt`, which `doc/verification.rst`
includes.

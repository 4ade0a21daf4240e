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

The following table lists the units. Every unit is built and runs at the top
level, and every one is in `rtl/ak_top.f`.

| Unit | Function | Built |
|---|---|---|
| ak_ctl | RV32IMC five-stage controller, eight contexts, two-level zero-overhead loops, 16 KB ITCM, 8 KB DTCM, vector issue | yes |
| ak_sched | Eight contexts, 32 task groups, EDF pick, events, timers, abort of a set of groups in one sequence, deadline watchdog | yes |
| ak_mem | 16 banks with sub-bank skew, address generators, ownership and tickets, crossbar | yes |
| ak_cmac (x2) | Radix-4 FFT, dot product, correlation, complex vector multiply with optional sums over lane pairs or all four lanes, matrix-vector | yes (CMAC0 and CMAC1) |
| ak_calu | Complex add, subtract, copy, squared magnitude, max search with index, NCO rotation, CORDIC, soft demapper (BPSK to 256-QAM, 6-bit LLRs) | yes |
| ak_dfe | Five sample ports, two capture channels with detector, AGC and noise floor, search point for the next detection | yes |
| ak_vit | K=7 64-state soft Viterbi decoder, programmable generators and puncturing, modulo metrics, sliding traceback, chained blocks with contiguous output | yes |
| ak_bit | Deinterleaver, descrambler with seed recovery, CRC, bit packing | yes |
| ak_dma | 128-bit AXI4 manager with per-context descriptor queues | yes |
| ak_cfg | APB4 registers, interrupts, run control, per-task counters | yes |

A job whose configuration a unit refuses completes at once with status 4
and never holds the unit. Open items, failing tests and missed targets are
listed in `dv/tests/known_issues.txt`.

## Build and test

The checks run from the repository root:

```
make lint test elab
```

`make lint` runs Verilator and slang on the whole design and on each unit,
`make test` runs every test list in parallel and prints `N passed, N failed`,
and `make elab` has synthesis read the whole design and refuse latches,
combinational loops and undriven or multiply driven nets. `.ci/run` installs
what the checks need and runs the three CI targets. `make coverage-ci` runs
the unit lists and the tests that the plan's cover points name on a Verilator
coverage build and checks line and branch coverage against 90 % and every
cover point (`make coverage` runs every list; `doc/verification.rst` section
4.1). It is not yet in `.ci/run`, because its run time has not been measured
on an idle machine (known issue coverage_ci_time).

`make test` also runs each formal proof task as a line of its own
(`dv/tests/lists/formal.list`) and the reset tests of the top level from
all-ones, all-zeros and random start in Verilator and the simulator
(`dv/tests/lists/reset.list`).

The class-based top-level testbench (`dv/tb`, `tb.list`) runs each unit's
features through firmware written for the test, with the reference model
checking every retired instruction, completion and register read, and with
monitors for bank ownership and for every capture sample. The detector is
tested on the team's OFDM and narrowband framings
(`make test TESTS='tb_dfe_framing_*'`), and a task's output is checked
identical alone and under random preemption for the MAC and ALU clusters,
the bit accelerator and whole and chained Viterbi blocks
(`make test TESTS='tb_preempt_*'`), VMUL lane sums on both clusters
(`make test TESTS='tb_*lane_sums*'`), and a Viterbi save killed in mid-save
with the chain restarted (`make test TESTS=tb_vit_killed_save_shears`).

Outside CI, `make model` runs the protocol models, `make formal` the proofs,
`make sqnr` the FFT SQNR sweep, `make mutants` the mutant table, `make synth`
the synthesis of the whole design and `make timing` its path report.
`make pnr` lays out every unit in turn (`make pnr-<unit>` one), checks each
routed netlist equal to its RTL, and `make gate-reset` and `make gate-fft` run
the synthesized netlist of the whole design in the simulator.
`make vit-ber` runs the Viterbi bit-error-rate sweep, `make calu-bounds` the
ALU cluster's error bounds, and `make vit-synth`, `make calu-synth`,
`make synth-bit` and `make dma-synth` synthesize one unit alone, and
`make synth-margin-<unit>`, `make cmac-margin` and `make calu-margin` build one
unit 278 ps below the period for `tools/timing.sh`.
`make coverage` runs the unit and top-level lists on a Verilator build and
reports the RTL's line and branch coverage against 90 %.
`make workload` runs the combined workload's 200 seeds on the reference model,
`make workload-design` runs them on the design through the testbench, and
`make workload-budget` gives the per-symbol cycle budget from the design's
traces (dv/workload/README.rst).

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
| `dv/model/README.rst` | Reference model, its job entry points and its tests |
| `dv/tb/README.rst` | Class-based top-level testbench |
| `dv/workload/README.rst` | Framings, reference receivers, receive programs and workload runs |

## Measured results

The following table gives measured figures against the requirements'
targets and the units' own stated figures, with the make target that
measured each. Synthesis figures are the synthesis tool's estimates at the
ASAP7 slow corner. Layout is unit by unit, because the whole design is about
815,000 cells: each unit is laid out from `syn/config.mk` with `UNIT` set and
one SDC, and ak_mem also by its parts (`make pnr-mem_bank`).

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Yield in ID to the next context's first instruction in EX | 4 cycles | 3 cycles, both resume alignments | `make test TESTS=top_yield_latency` |
| Yield in ID to the live crossbar connection of that context's first job | 4 cycles | 4 cycles | `make test TESTS=top_yield_latency` |
| Abort request to every bank, unit slot and context released | 64 cycles | 14 cycles at most at the top level with 18 groups failing in one cycle and two more requests during that sequence; 48 cycles in the scheduler testbench with 26 groups in one sequence and acknowledges at their bound | `make test TESTS='top_*'`, `make test TESTS='sched_abort*'` |
| Bank owner change to the capture channel's reaction (ak_dfe.rst 3.2) | bind 2, hand-over 2, ring back 1 edge | 2, 2 and 1 edges in every full-rate round | `make test TESTS='dfe_owner_delay*'` |
| Abort with eight DMA reads in flight | 64 cycles | 9 cycles, the other context issued 10 bursts meanwhile | `make test TESTS=top_dma_dr11_abort_eight_reads` |
| DMA kill acknowledge, every context's head holding a port | 8 cycles (interface section 8) | 8 cycles, 7 with a from-bank head | `make test TESTS=dma_kill_eight_heads_seed_amber` |
| Abort squash point (interface section 8) | exact | bank store and load met in IF, ID, EX, MEM before and after acceptance, and WB over 40 aborts; banks change owner 3 cycles after the first kill cycle | `make test TESTS=top_abort_squash_stages` |
| Leaving reset from all ones, all zeros and a random state, APB access in the first cycle | access completes | completes, registers at reset values, after a reset from the start state and three during traffic | `make test TESTS='reset_*'` |
| FFT SQNR, every size, full scale to 48 dB below | 60 dB | 65.0 dB worst case | `make sqnr` |
| Other stream's job after a refused job on CMAC0 | on time | 42 cycles, the same as on an idle cluster | `make test TESTS='top_bad_job*'` |
| Viterbi job of 900 bits at rate 3/4, save and restore included | 1,000 cycles | 1,000 cycles in the unit testbench, whose stream model now takes a reload one cycle late as ak_mem does, and 998 from issue to `vwait` at the top | `make test TESTS='vit_throughput'`, `make test TESTS='vit_top_decode*'` |
| Viterbi bit-error rate against a floating-point decoder | within 0.5 dB (ak_vit.rst) | within it at all 12 points, rate 5/6 at 4.5 dB by 4 % | `make vit-ber` |
| Deinterleave 1,200 LLRs, descramble and CRC 900 bits | 450 cycles | 284 cycles, first issue to last completion | `make test TESTS=bit_budget` |
| DMA, 1,024 words, subordinate always ready | one 128-bit beat per cycle | 256 beats in 255 cycles each way | `make test TESTS=dma_rate_seed_amber` |
| NCO spur, CORDIC angle at magnitude 256 and up, demapper LLR error (ak_calu.rst) | -56 dBc, 2 LSB, 0.5 LSB | -59.1 dBc, 1.07 LSB, 0.5 LSB | `make calu-bounds` |
| Combined workload, 200 seeds | 0 deadline misses | not shown over 200 seeds on the design: all 80 seeds run pass with no miss and every payload delivered (0 to 79; smallest packet-end slack 2,079 cycles, seed 47; 0 to 57 before this landing's timing changes, 47 and 58 to 79 after them), the other 120 not run; on the reference model 199 of 200 pass with no miss (seed 130 loses one OFDM payload to a CRC failure) | `make workload-design-seed WL_CASE=n`, `make workload` |
| OFDM cycles per symbol, unit by unit | 2,304 cycles | median per data symbol over the 26 seeds, ticket waits included: CMAC0 1,186, CMAC1 1,220, CALU 1,429, VIT 703, BIT 266, controller 1,220 (982 instructions); with the three ALU adds of the combining, before the program uses lane sums; symbols processed within the 2,592-cycle symbol time | `make workload-budget` |
| Formal proofs at two contexts and four banks | every proof decided | all 11 tasks proved (ownership with ticket order and progress, one task per bank; abort stages; scheduler pick and progress), 82 s on 8 cores at a load of 36 | `make formal`, `make test TESTS='formal_*'` |
| Protocol models | each under 5 minutes | ownership 249,825 states in 18 to 37 s, issue pipeline 235,838 states in 103 to 177 s, 285 s for the whole target under load | `make model` |
| Line and branch coverage of the RTL, Verilator's points, and the plan's cover points | 90 %, every cover point | 98.6 % of lines and 97.2 % of branches over the CI subset, every unit at 93.8 % or more, all 31 cover points hit (the reset-during-access point only once tb_reset_mid_traffic_basalt's counts were added, and that test is now in the subset), no exclusions; measured on the design before this landing's unit changes were merged; a stopped run of every list merged with it gave 98.7 % and 97.3 % | `make coverage-ci`, `make coverage` |
| Layout, units alone at the WC and BC corners | every net routed, no router violation, no negative setup or hold slack at 2.78 ns | ak_cfg, ak_sched, ak_dma, ak_cmac, ak_dfe, ak_vit, ak_bit and one ak_mem bank with its four macros pass; ak_calu misses hold at BC by 9.2 ps and ak_ctl by 10.5 ps after detailed routing; ak_mem at full size (288,486 cells, 64 macros) did not finish global routing in two hours; measured on the RTL before this landing's unit changes | `make pnr`, `make pnr-<unit>` |
| Routed netlist against its RTL | proved equal | proved for the nine units and the bank that were routed | `make pnr` |
| Synthesized netlist, capture and FFT job through the ports | passes | passes, SQNR 69.35 dB as on the RTL | `make synth`, `make gate-fft` |
| Synthesized netlist started from X, control outputs after reset | known | known from the second edge in reset, at all 242 edges checked | `make gate-reset` |
| Clock, whole design | 360 MHz (2.78 ns) | met by 7 ps by the synthesis estimate, 813,367 cells; the harsher netlist timing of data paths of that build finds negative endpoints in ak_ctl (681 under 278 ps, worst -246.8 ps, EX into MEM through the multiplier) and ak_sched (worst -102.0 ps, the controller's EX into doomed_r), none in the other units (ak_mem worst 6.2 ps); built with the SDC before the reset port lost its delays for layout | `make synth`, `make timing` |
| Clock, whole design aimed 278 ps (10 %) below the period | 2.78 ns with 278 ps to spare | met by 332 ps by the estimate, 816,008 cells; the netlist timing of data paths finds no negative endpoint, and endpoints under 278 ps in ak_ctl (59, worst 103.7 ps, EX into MEM through the multiplier), ak_sched (12, worst 149.5 ps, from the controller's WB stage), ak_bit (251, worst 260.4 ps), ak_calu (6, worst 249.4 ps) and ak_cmac (2, worst 260.2 ps), none in ak_mem | `make synth-margin`, `make timing-margin` |
| Clock, units alone | 2.78 ns | ak_vit met by 61 ps, ak_calu by 162 ps, ak_bit by 72 ps, ak_dma by 38 ps | `make vit-synth`, `make calu-synth`, `make synth-bit`, `make dma-synth` |
| Units alone aimed 278 ps below the period, netlist timing of data paths | no endpoint under 278 ps | none in ak_vit (worst 350 ps), ak_bit (378 ps, before its deinterleaver change of this landing), ak_dma (344 ps), ak_calu (359.6 ps), ak_cmac (327.9 ps, with lane sums), ak_dfe (404.1 ps, with the search point), ak_sched (370.6 ps) and ak_cfg (468.1 ps); ak_mem 20.1 ps with 72 endpoints, all inside the address generator; ak_ctl 169.6 ps with 72 (multiplier, loop counters) | `make synth-margin-<unit>` then `tools/timing.sh`, `make cmac-margin`, `make calu-margin` |

Both receive chains run end to end on the design at their real deadlines:
the cases tb_ofdm_single, tb_nb_single and combined_short (a back-to-back
second packet and a narrowband burst) deliver every payload equal to the
reference receiver's
(`make workload-design-seed WL_CASE=dv/tests/cases/workload/combined_short.json`).
Failing and open items are listed in
`dv/tests/known_issues.txt`, which `doc/verification.rst` includes.

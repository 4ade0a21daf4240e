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
| ak_vit | K=7 64-state soft Viterbi decoder, programmable generators and puncturing, modulo metrics, sliding traceback of 89 to 104 steps at one bit per cycle, chained blocks with contiguous output | yes |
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
combinational loops and undriven or multiply driven nets. `make coverage-ci`
runs the set of tests in `dv/tests/coverage_ci.txt` (the unit lists and the
tests that the plan's cover points name) on a Verilator coverage build and
checks line and branch coverage against 90 % and every cover point
(`make coverage` runs every list; `doc/verification.rst` section 4.1).
`.ci/run` installs what the checks need and runs
`make -k lint test elab coverage-ci`.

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
800,000 cells: each unit is laid out from `syn/config.mk` with `UNIT` set and
one SDC. ak_mem is laid out at a reduced size of four banks (`BANKS = 4`,
16 of its 64 macros, the same sub-bank map, crossbar ports and address
generators) and by its parts (`make pnr-mem_bank`, `make pnr-mem_scalar`).

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Yield in ID to the next context's first instruction in EX | 4 cycles | 3 cycles, both resume alignments | `make test TESTS=top_yield_latency` |
| Yield in ID to the live crossbar connection of that context's first job | 4 cycles | 4 cycles | `make test TESTS=top_yield_latency` |
| Abort request to every bank, unit slot and context released | 64 cycles | 14 cycles at most at the top level with 20 groups failing in one cycle and two more requests during that sequence; 48 cycles in the scheduler testbench with 26 groups in one sequence and acknowledges at their bound; 56 cycles from a controller abort request at the worst stated bounds, now that the scheduler registers that request | `make test TESTS='top_abort*'`, `make test TESTS='sched_abort*'`, `make test TESTS=review_sched_worst_release` |
| Bank owner change to the capture channel's reaction (ak_dfe.rst 3.2) | bind 2, hand-over 2, ring back 1 edge | 2, 2 and 1 edges in every full-rate round | `make test TESTS='dfe_owner_delay*'` |
| Abort with eight DMA reads in flight | 64 cycles | 9 cycles, the other context issued 10 bursts meanwhile | `make test TESTS=top_dma_dr11_abort_eight_reads` |
| DMA kill acknowledge, every context's head holding a port | 8 cycles (interface section 8) | 8 cycles, 7 with a from-bank head | `make test TESTS=dma_kill_eight_heads_seed_amber` |
| Abort squash point (interface section 8) | exact | bank store and load met in IF, ID, EX, MEM before and after acceptance, and WB over 40 aborts; banks change owner 3 cycles after the first kill cycle | `make test TESTS=top_abort_squash_stages` |
| Leaving reset from all ones, all zeros and a random state, APB access in the first cycle | access completes | completes, registers at reset values, after a reset from the start state and three during traffic | `make test TESTS='reset_*'` |
| FFT SQNR, every size, full scale to 48 dB below | 60 dB | 65.0 dB worst case, on this landing's RTL | `make sqnr` |
| Other stream's job after a refused job on CMAC0 | on time | 42 cycles, the same as on an idle cluster | `make test TESTS='top_bad_job*'` |
| Viterbi job of 900 bits at rate 3/4, save and restore included | 1,200 cycles (architecture section 9) | 1,031 cycles in the unit testbench and 1,029 from issue to `vwait` at the top, with the traceback of 89 to 104 steps | `make test TESTS='vit_throughput'`, `make test TESTS='vit_top_decode*'` |
| Viterbi bit-error rate against a whole-block traceback on the same 6-bit inputs, at 1e-4 | within 0.15 dB at rates 1/2 to 5/6 | 0.000 dB at every rate (Eb/N0 3.460, 3.873, 4.501 and 5.009 dB), at least 100 errors a point, on the bit-exact model that the Viterbi top-level tests hold the RTL to | `make vit-ber` |
| Deinterleave 1,200 LLRs, descramble and CRC 900 bits | 450 cycles | 284 cycles, first issue to last completion | `make test TESTS=bit_budget` |
| DMA, 1,024 words, subordinate always ready | one 128-bit beat per cycle | 256 beats in 255 cycles each way | `make test TESTS=dma_rate_seed_amber` |
| NCO spur, CORDIC angle at magnitude 256 and up, demapper LLR error (ak_calu.rst) | -56 dBc, 2 LSB, 0.5 LSB | -59.1 dBc, 1.07 LSB, 0.5 LSB | `make calu-bounds` |
| Combined workload, 200 seeds | 0 deadline misses | not shown over 200 seeds on the design: with this landing's programs, 151 seeds and the cases tb_nb_single and tb_ofdm_single pass with no miss and every payload delivered (seeds 0 to 23, 95 to 129 and 131 to 150 on commit cfea0bb, the others on commits 290a099 and 57dd729; seeds 0, 6, 18, 121, 122 and 150 identical before and after the scheduler change, dv/workload/README.rst section 7.3); smallest slack: OFDM header 1,747 cycles, seed 18; data symbol 2,019, seed 150; packet end 2,937, seed 55; narrowband header 1,006, seed 121; narrowband burst 18,746, seed 122; seed 183 fails on a receive-program read of never-written ring words (known issues); seeds 72 to 79, 151 to 182 and 184 to 191 were not run with them; on the reference model all 200 seeds pass with no miss | `make workload-design`, `make workload` |
| OFDM cycles per symbol, unit by unit | 2,304 cycles | median (largest) per data symbol over the 177 windows of the design seeds above, ticket waits included: CMAC0 1,070 (1,137), CMAC1 1,112 (1,190), CALU 1,248 (1,317), VIT 770 (1,596), BIT 276 (595), controller 1,269 (1,365; 985 instructions); combining by VMUL lane sums on both MAC clusters; symbols processed within the 2,592-cycle symbol time | `make workload-budget` |
| Formal proofs at two contexts and four banks | every proof decided | all 11 earlier tasks proved (ownership with ticket order and progress, one task per bank; abort stages; scheduler pick and progress) as lines of `make test` on this landing's RTL, in the `.ci/run` above; the four run control tasks (`runctl.leave`, `.order`, `.halting` proved, `runctl.reach` reaching every case) pass on the RTL with the leave order fixed | `make formal`, `make test TESTS='formal_*'`, `make test TESTS='*runctl*'` |
| Mutants, one-line faults planted on a copy of the RTL (deliberate test bugs, `dv/mutants/mutants.tsv`) | each killed by its test, at most two waived | 44 rows on this landing's RTL: 40 killed, 3 proved equivalent (m18, m38, m42), m39 waived with its reason | `make test TESTS='mutant_*'`, `make mutants` |
| Protocol models | each under 5 minutes | ownership 249,825 states in 18 to 37 s, issue pipeline 235,838 states in 103 to 177 s, 285 s for the whole target under load; the models are independent of the RTL and were not run again for this landing | `make model` |
| Line and branch coverage of the RTL, Verilator's points, and the plan's cover points | 90 %, every cover point | 98.7 % of lines and 97.2 % of branches over the CI set of 256 runs on this landing's RTL, every unit at 93.8 % or more, all 31 cover points hit, no exclusions; the step ran in about 21 minutes inside a `.ci/run` of 52 minutes in a clean clone with background work at the lowest priority, against the aim of half an hour for the whole of `.ci/run` | `make coverage-ci`, `.ci/run` |
| Layout, units alone at the WC and BC corners | every net routed, no router violation, no negative setup or hold slack at 2.78 ns | met by every unit on this landing's RTL: ak_ctl (WC setup 106.6 ps, BC hold 10.4 ps), ak_sched, ak_mem with BANKS = 4 (WC setup 503.0 ps), ak_cmac, ak_calu (BC hold 7.1 ps), ak_dfe, ak_vit, ak_bit, ak_dma, ak_cfg and ak_mem_scalar; hold is repaired again on the routed wires; the 16-bank ak_mem is not laid out | `make pnr-<unit>` |
| Routed netlist against its RTL | proved equal | proved for all ten units (ak_mem with BANKS = 4) and ak_mem_scalar | `make pnr-<unit>` |
| Synthesized netlist, capture and FFT job through the ports | passes | passes, SQNR 69.35 dB as on the RTL, on the netlist of this landing's RTL built with the committed SDC | `make synth`, `make gate-fft` |
| Synthesized netlist started from X, control outputs after reset | known | known, on the same netlist | `make gate-reset` |
| Clock, whole design | 360 MHz (2.78 ns) | no negative setup endpoint in the netlist timing, worst +13.4 ps, 795,546 cells (commit 1613154); endpoints under 278 ps in ak_ctl (59), ak_dfe (2) and ak_calu (1); synthesis at the period has a late derate of a tenth on register paths (`tools/README.rst`) | `make synth`, `make timing` |
| Clock, whole design aimed 278 ps (10 %) below the period | 2.78 ns with 278 ps to spare | worst -5.9 ps in the netlist timing of data paths, in the controller's multiplier (16 endpoints) | `make synth-margin`, `make timing-margin` |
| Clock, units alone | 2.78 ns | ak_vit met by 14 ps (38,763 cells, with the deeper traceback), ak_calu by 162 ps, ak_bit by 72 ps, ak_dma by 38 ps | `make vit-synth`, `make calu-synth`, `make synth-bit`, `make dma-synth` |
| Units alone aimed 278 ps below the period, netlist timing of data paths | no endpoint under 278 ps | none in ak_mem (377.3 ps), ak_sched (354.4 ps), ak_vit (340 ps), ak_cmac (330.0 ps), ak_bit (378 ps), ak_dma (344 ps), ak_calu (359.6 ps), ak_dfe (404.1 ps) and ak_cfg (468.1 ps); ak_ctl 172.4 ps with 53 endpoints (multiplier, product sum); ak_bit, ak_dma, ak_calu, ak_dfe and ak_cfg from earlier runs on unchanged RTL | `make synth-margin-<unit>` then `tools/timing.sh`, `make cmac-margin`, `make calu-margin` |

Both receive chains run end to end on the design at their real deadlines:
with this landing's programs the cases tb_nb_single and tb_ofdm_single and
the design seeds in the table deliver every payload equal to the reference
receiver's (`make workload-design`). The case combined_short
(a back-to-back second packet and a narrowband burst) passed with the
earlier programs and was not run again.
Failing and open items are listed in
`dv/tests/known_issues.txt`, which `doc/verification.rst` includes.

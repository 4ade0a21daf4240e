.. ============================================================================
.. verification.rst : test plan, cover points and known issues
.. ============================================================================

==============================
Angklung-BBP Verification Plan
==============================

1 Approach
==========

Every unit is checked against the specification, never against its own RTL.
A transaction-level reference model written from the specification is
instruction-accurate for the controller and bit-exact for the clusters and
the front end. Spike (``--isa=rv32imc --log-commits``) checks scalar programs
commit by commit, and NumPy and SciPy hold the FFT and other kernels to their
error bounds. The hardest units have their own testbench, and the top-level
testbench runs receive programs assembled with ``riscv64-unknown-elf-gcc``
using ``.insn`` for the custom instructions.

Tests are self-checking. Each is one line ``name: command`` in a list under
``dv/tests/lists``, runs from the repository root within three minutes on one
core, and passes on exit status zero. Random tests run on fixed seeds with
readable names, which the command maps to numbers. Every testbench must have
a cycle watchdog and run with assertions on in the simulator. Concurrent
assertions hold across a reset of one cycle, whichever clock edge drives it:
a check that reads the previous edge also needs ``$past(i_rst_n)``, and a
check that reaches past its start edge, or compares an output gated by
``i_rst_n`` with a register, samples ``i_rst_n`` in its antecedent, because
``disable iff`` reads the current value. Tests from a random
initial state start the simulator with every register of the named module
random (``tools/sim --random-init``). Testbenches compare results and
responses with case equality (``===``, ``!==``), so an unknown value fails
the compare in the simulator.

2 Running
=========

The following table lists the make targets that run checks.

.. list-table:: Check targets
   :header-rows: 1

   * - Target
     - Runs
     - In CI
   * - ``make lint``
     - Verilator ``-Wall`` and slang on ``rtl/ak_top.f`` and on each unit's
       file list, with the waivers of ``rtl/lint``
     - yes
   * - ``make test``
     - Every test list in parallel, longest runs first, one log per test in
       ``build/tests``, each run reported with its wall clock and CPU
       seconds, closing with ``N passed, N failed``. A failing test listed in
       section 6 is reported as known and does not fail the target. A test
       that runs past three minutes, or a list line that does not parse,
       fails.
     - yes (through ``make ci-runs``)
   * - ``make elab``
     - Synthesis reads the whole design and refuses latches, combinational
       loops, and undriven or multiply driven nets
     - yes
   * - ``make model``
     - The protocol models of ``doc/protocol.rst`` and their failing
       variants
     - no
   * - ``make formal``
     - The proofs of ``doc/formal.rst`` at two contexts, four groups and four
       banks: abort, pick, scheduler, and ownership with ticket order and
       progress, one task per bank. Every task is also a line of
       ``formal.list``, so ``make test`` runs them
     - yes (through ``make test``)
   * - ``make coverage-ci``
     - The runs of ``dv/tests/coverage_ci.txt`` on a Verilator build, with
       the line and branch coverage of the RTL against 90 % and every cover
       point, as described in section 4.1
     - yes (through ``make ci-runs``)
   * - ``make ci-runs``
     - The tests of ``make test`` and the runs of ``make coverage-ci`` in
       one pool, then the coverage report (section 4.1). ``make -j3 ci``
       adds lint and elab beside it.
     - yes
   * - ``make coverage``
     - The same over every unit and top-level list
     - no
   * - ``make sqnr``
     - FFT SQNR at every size and scaling point
     - no
   * - ``make mutants``
     - The mutant table of section 5
     - yes (each row through ``mutants.list`` in ``make test``)
   * - ``make synth``, ``make timing``
     - Synthesis of the whole design at the slow corner, and the path report
       of its netlist with every endpoint under a tenth of the period
     - no
   * - ``make synth-margin``, ``make timing-margin``
     - The same with the design aimed a tenth of the period below 2.78 ns
     - no
   * - ``make pnr``
     - Synthesis, layout at both corners, hold repair on the routed wires
       and equivalence of each routed netlist, unit by unit. ak_mem is laid
       out with ``BANKS = 4`` (four of its 16 banks), and its scalar path
       also alone (``make pnr-mem_scalar``)
     - no
   * - ``make gate-reset``, ``make gate-fft``
     - The synthesized netlist of the whole design in the simulator
       (``dv/gate/tb_gate.sv``): control outputs known after reset from an
       unknown start, and a capture and FFT job through the ports checked
       against the port samples and a double-precision FFT. The netlist has
       no traces, so the reference model is not used.
     - no
   * - ``make vit-ber``
     - The Viterbi decoder's bit-exact model against a whole-block
       traceback on the same soft inputs, every rate down to a bit-error
       rate of 1e-4 with at least 100 errors a point
     - no
   * - ``make calu-bounds``
     - The ALU cluster's error bounds of ak_calu.rst against double
       precision, every seed at full length
     - no
   * - ``make workload``
     - The combined workload's 200 seeds on the reference model, with job
       times estimated from the unit documents
     - no
   * - ``make workload-design``
     - The same seeds on the design through the top-level testbench
       (``WL_DESIGN_SEEDS``, ``WL_DESIGN_JOBS``)
     - no
   * - ``make workload-budget``
     - Work per OFDM data symbol and unit from the design runs' traces
     - no
   * - ``make tb-long``
     - The top-level feature tests of section 3.4 with more rounds, wider
       tables and both clusters, and the framing detector runs on more
       seeds, on the seeds of ``TB_LONG_SEEDS``
     - no

A subset runs with ``make test TESTS='top_*'``.

3 Test plan
===========

3.1 Test lists
--------------

The tests are kept in one list per unit or area under ``dv/tests/lists``.
The following table gives each list, the number of tests it holds and what
they check. Unit documents describe the individual tests. In all, the lists
hold 673 tests.

.. list-table:: Test lists
   :header-rows: 1
   :widths: 14 6 80

   * - List
     - Tests
     - Checks
   * - ``bit.list``
     - 26
     - ak_bit: every operation against a bit-serial reference checked
       against zlib, NumPy and SciPy, and against the reference model,
       random jobs with port stalls, refused configurations, kills, reset in
       a job (also of one cycle), bounds faults, the 450-cycle budget in the unit and at the top
       level, deinterleaver rate over 26 shapes
   * - ``calu.list``
     - 22
     - ak_calu: every ALU operation bit-exact against a NumPy
       implementation of ak_calu.rst, refused configurations, kill and its
       acknowledge bound, reset in a job (also of one cycle), bounds faults,
       beat rate, NCO
       phase carried across a split job, error bounds. At the top level, job
       tables on the three clusters and two units completing for one context
       in one cycle, against the reference model
   * - ``cfg.list``
     - 10
     - ak_cfg: windows, errors, interrupts, shared registers, reset (also of
       one cycle), register header
   * - ``cmac.list``
     - 39
     - ak_cmac: FFT of every size and scaling against the model, vector
       jobs, rounding edges, kill, bounds fault, backpressure, reset in a
       job (also of one cycle), twiddle table, SQNR, VMUL lane sums (pairs and four lanes,
       operand alignment, the reversed antenna layouts, refusals, kill, rate
       through the memory unit)
   * - ``ctl.list``
     - 39
     - ak_ctl: RV32IMC against Spike, compressed instructions, multiply and
       divide, multiply operands and results at 0 to 4 instructions, across
       yields, aborts and loop ends, loops, faults, custom instructions,
       yield latency, divider sharing, ``instret`` reads, run control, reset
       in mid-program (also of one cycle), random multi-context programs replayed against the
       reference model
   * - ``dfe.list``
     - 45
     - ak_dfe: capture with history, release, watermark, held trigger,
       abort, two channels, a port named by both channels (``dfe_overlap_*``),
       the owner-change reactions of ak_dfe.rst 3.2 (``dfe_owner_delay_*``),
       the search point (``dfe_search_*``, ``dfe_detsearch_*``), detector,
       AGC, noise floor, registers kept over a disable, reset, random start
       state
   * - ``dma.list``
     - 35
     - ak_dma: random descriptors in eight contexts with AXI backpressure,
       latency, interleaving, error responses and bounds faults, refused
       configurations, kills at every cycle of a descriptor, abort with
       eight reads in flight, late write responses, reset in mid-traffic (also
       of one cycle) and the quiesce sequence, grant rank, rate, cross-check against the
       reference model, and the DMA design review cases at the top level
   * - ``formal.list``
     - 34
     - The 11 proof tasks of ``doc/formal.rst`` (``formal_*``), and the
       proof properties and ownership invariants as concurrent assertions
       in random simulation (``fv_*_sva_*``, 13 runs)
   * - ``mem.list``
     - 17
     - ak_mem: every address mode, stream rate, concurrent streams, scalar
       path, ownership and tickets under random traffic, registers, reset
       (also of one cycle with a job holding two banks), random start state
   * - ``model.list``
     - 59
     - The reference model: its ISA core against Spike (directed, random and
       multiply-heavy random programs), arithmetic against NumPy, the DPI
       binding in the simulator and Verilator, unit RTL replayed against the
       model (controller, memory streams, capture), each accelerator against
       an independent NumPy or double-precision reference, cross-checks
       against the models of the unit testbenches (``model_*_cross_*``) and
       a whole-system run
   * - ``mutants.list``
     - 43
     - The rows of ``dv/mutants/mutants.tsv`` (deliberate test bugs), each
       applied to a copy of the RTL and run against its drawn test, which
       must fail (40 rows), and the equivalence proofs of the three
       equivalent rows (``mutant_m*_equivalent``), section 5
   * - ``reset.list``
     - 4
     - The top level driven only through its ports, leaving reset from all
       ones, all zeros and a random state in Verilator and the simulator,
       with an APB access in the first cycle, register reset values, window
       write and read-back, and three resets during traffic
   * - ``review.list``
     - 21
     - The cases of the reviews of later changes (``doc/design_review.rst``
       DR-25 to DR-42): aborts met by arm stores, a divide in flight, a
       claim, store and release, two sequences in a row and a switching
       yield, Viterbi continue jobs on altered state areas, RESUME and STEP
       beside a breakpoint, the ALU kill acknowledge, multiply interlocks
       met by a returning quotient, faults, debug traffic and a loop-ending
       yield, the worst abort release of a controller request, and the
       deeper Viterbi traceback's restore lead, state area edge, extreme
       inputs, kills in a pass and held output
   * - ``sched.list``
     - 27
     - ak_sched: pick order, wait and events, abort sequence, deadline miss,
       debug, the controller records registered at the input, registers,
       reset, random traffic (also with a reset of one cycle) and abort storms
   * - ``tb.list``
     - 142
     - The class-based top-level testbench of ``dv/tb``, driven through the
       ports with programs written for each test and the reference model as
       scoreboard: reset outputs and reset in mid-traffic, APB and firmware
       random traffic, and the feature tests of section 3.4
   * - ``top.list``
     - 46
     - White-box integration tests of ``ak_top``: FFT of every size end to
       end, the design review cases of section 2 of ``doc/design_review.rst``
       and the later fixes of section 3.5, the yield latency, workers aborted
       at random, aborts of every group at once and the abort squash point,
       a refused job beside the other stream, and leaving reset from all
       ones, all zeros and a random state
   * - ``top_smoke.list``
     - 1
     - A sanity check of the top-level connections through APB
       (``doc/units/ak_top.rst`` section 7), not a test of the units
   * - ``vit.list``
     - 32
     - ak_vit: whole and chained blocks against a model written from
       ak_vit.rst and the reference model, all-maximum inputs across metric
       wraps, every refused configuration, kills in decode, restore and
       save, reset in a job (also of one cycle), the state area left by a
       stopped save, random start state, backpressure, the
       1,200-cycle job, a quick bit-error-rate check, the false detect
       aborted while the narrowband task holds the decoder, firmware decode
       at the top level
   * - ``workload.list``
     - 31
     - Framings and reference receivers, the receive programs built and run
       on the reference model for chosen seeds, the directed decoy,
       weak-packet and longest-packet cases, and the two single-packet cases
       on the design (``dv/workload/README.rst``)

The reference model runs every unit's jobs bit-exact from the unit
documents. Each accelerator model is also checked against a separate NumPy
implementation (a floating-point Viterbi decoder for the bit-error rate,
catalogue and bitwise CRCs, a register LFSR, a floating-point max-log
demapper within its bound) and against the model that its unit testbench
uses (``model_*_cross_*``).

3.2 Targets
-----------

The following table maps each target of the requirements to the check that
measures it.

.. list-table:: Targets
   :header-rows: 1

   * - Target
     - Limit
     - Measured by
   * - Yield to the next task's first issued instruction, crossbar
       reconnect included
     - 4 cycles
     - ``top_yield_latency``
   * - Abort releases every resource
     - 64 cycles
     - the abort checks of the ``top_*`` tests
   * - FFT SQNR from full scale to 48 dB below
     - 60 dB
     - ``cmac_fft_sqnr``, ``make sqnr``
   * - Combined workload with zero deadline misses on 200 fixed seeds
     - 0 misses
     - ``make workload`` (reference model with estimated job timing) and
       ``make workload-design`` (the design), each passing all 200 seeds
       (``dv/workload/README.rst`` section 7.3)
   * - Viterbi job of 900 bits at rate 3/4, save and restore included
     - 1,200 cycles
     - ``vit_throughput``, ``vit_top_decode_amber``
   * - Deinterleave 1,200 LLRs, descramble and CRC 900 bits
     - 450 cycles
     - ``bit_budget``, ``bit_budget_unit_amber``

3.3 Protocol counterexamples
----------------------------

Each counterexample of the protocol models is a test case. The following
table gives the cases.

.. list-table:: Test cases from the protocol models
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
     - Test
   * - Release behind a claim, abort in between
     - Group g claims a free bank and releases it, both ticketed. The claim
       is served, then g is aborted before the release is served.
     - The release takes effect in ticket order and the bank ends at its
       home. No fault, and no other group sees g as owner after the return.
     - ``top_protocol_claim_release_sweep``, and
       ``top_protocol_claim_release_abort`` with a job of g between the
       claim and the release and another group's claim behind the release
   * - Claim then give, abort before the claim is served
     - Group g claims a bank held behind another group's job and gives it to
       h, both ticketed. g is aborted before the claim is served.
     - The claim and the give take effect in ticket order and h owns the
       bank. h's jobs on it run and its loads do not fault.
     - ``top_protocol_claim_give_abort``,
       ``top_protocol_claim_give_sweep``
   * - Give of the ring, abort of the giver
     - The packet group holds the ring after a trigger and gives it to
       another group behind its own job on the ring, then is aborted before
       the give is served.
     - The give takes effect and the ring stays with the receiver. The ring
       is not returned to the channel.
     - ``top_protocol_ring_give_abort``
   * - Ring returned under a held trigger, abort of the packet group
     - The packet group holds the ring and a second trigger is held. The
       group releases the ring, so the channel hands it straight back, and
       the group is aborted by its own ``abort`` or by a deadline miss so
       that the hand-over would reach ak_mem from t0 - 5 to t0 + 3.
     - The abort ends within 64 cycles and leaves no bank with the group.
       A hand-over taken before ak_mem takes the kill uses the trigger and
       the ring goes home. Otherwise the trigger stays held and hands the
       ring to the restarted group.
     - ``top_protocol_ring_hand_kill_sweep``
   * - Ring given away and back, abort of the packet group
     - The packet group holds the ring and gives it to another group, which
       gives it back, both ticketed. The first give is served, the packet
       group is aborted, and a trigger arrives right after the abort ends.
     - The new packet gets the ring and keeps it. No return owed from the
       abort takes it away.
     - ``top_owed_return_after_convert``
   * - Give under a running job, abort of the giver
     - g runs J1 on bank 5, gives it to h, h queues J2 on bank 5, g is
       aborted.
     - J2 runs with bank 5 owned by h, and h's loads of bank 5 do not fault.
     - ``top_give_under_job_abort``
   * - Back-to-back jobs on one unit and bank
     - A job on unit u and bank b is followed directly by another on the same
       unit and bank, with idle flags at the first.
     - The first starts at once, the second waits in the queue and starts
       after the first completes.
     - ``top_adjacent_jobs_one_bank``

The directed ``top_protocol_*`` tests log the cycle in which each ticket of
the shared bank is taken and served, every change of its owner and final
owner, and the first kill cycle. Each fails unless the operations of its
case are ticketed before the first kill cycle and served before or after it
as the table states.

In the sweep tests g claims the bank behind another group's job and release
and then releases it, gives it to h, or does nothing more
(``top_protocol_claim_only_sweep``). The abort of g is requested 0 to 55
cycles after that job connects. Each round is classed by the bank's tickets
in the cycle after the first kill cycle, in which ak_mem takes the kill, and
the test fails unless some round finds the claim of g waiting and some round
finds it served with the next operation of g waiting. From the first kill
cycle of g to its restart, the sweeps also fail on any connection, port
select, generator load, scalar grant, capture write, stream beat or RAM
cycle of the bank in a cycle in which the bank shows g as its owner.

The ring sweep first measures, with a release and no abort, the cycles from
the post to the return of the ring and from the return to the hand-over
request, which the held trigger sends two cycles after the return. Each
later round is classed by that slot against t0. An ``abort`` that follows
the release with 0 to 5 instructions between them puts the slot on t0 to
t0 - 5. A slot after t0 is not reachable from the program, because the
abort must follow the release, so the later rounds place a deadline miss of
the group through the registers at 6 cycles before to 2 cycles after the
return. A later miss would come after the detect of the hand-over, which
arms the deadline again. The test fails unless some round puts the slot on
t0 + 1, and it ends a round that still has the kill up 1,000 cycles after t0
as a hang.

3.4 Top-level feature tests
---------------------------

The features of the built units are also tested at the top level, through
the class-based testbench of ``dv/tb`` and its ports only. Each test runs a
program written for it from ``dv/tests/cases/fw``, and the scoreboard is fed
by the reference model, which checks every retired instruction, every
completion and every register read. Where a result can be computed from the
unit document alone, the test computes it a second way (address sequences,
detector, noise floor and AGC replicas).

In the CI run of this commit (``.ci/run``, eight jobs on eight cores, the
machine otherwise idle), each ``tb_`` test of ``make test`` took 1.1 to 25.6
s of wall clock. The longest were ``tb_abort_sweep_*`` (18.1 to 25.6 s),
``tb_dfe_framing_*`` (up to 22.6 s) and ``tb_preempt_*`` (9.6 to 18.6 s). On
a machine heavily loaded by other work the longest tests can reach the 180 s
limit of the test runner. At load averages of 66 to 96 on eight cores
``tb_preempt_relay`` was stopped at that limit, and it passed in 258 s when
run alone through ``make tb-run`` at a load of about 57 (known issue
``tb_run_time_under_load``).

The following table lists the tests by feature.

.. list-table:: Top-level feature tests
   :header-rows: 1

   * - Feature
     - Tests (``tb.list``)
     - Checks
   * - Address generators: linear, strided, circular, indirect, bit- and
       digit-reversed, FFT stage, on the read side and the write side
     - ``tb_agen_*``
     - VMUL by one copies through every mode, directed cases first
       (unaligned stride-1 copies at both bank ends, circular windows across
       the bank edge read and written, each mode on each side) and random
       ones after; every bank word against the model and against the
       address sequences of the memory document computed in the testbench
   * - Bounds faults of every mode and argument check
     - ``tb_agen_bounds_*``
     - A faulting read or write of each kind aborts group 1 alone with
       cause BOUNDS, its banks return FREE, the job ahead of it completes,
       the job after it never runs, and group 2 copies on the same cluster
       throughout without an abort and with every word right
   * - MAC cluster operations
     - ``tb_cmac_ops_*``, ``tb_cmac1_ops_*``, ``tb_cmac_both_ops_*``
     - FFT of every size, forward and inverse, with and without the
       headroom pass; DOT, CORR, VMUL and MATVEC at the sizes of the cluster
       document, every matrix shape, both conjugations, random shifts, and
       undefined op codes; on CMAC0, CMAC1 and both; VMUL lane sums with
       G = 2 and 4 at random length, shift, conjugation and alignment,
       linear and in the reversed antenna layouts, followed by plain jobs
       (``tb_cmac*_lane_sums_*``)
   * - Preemption invariance
     - ``tb_preempt_*``, ``tb_preempt_calu_*`` (ALU cluster kernels),
       ``tb_preempt_demap_*`` (DEMAP), ``tb_preempt_bit_*`` (bit
       accelerator), ``tb_preempt_vit_*`` (whole Viterbi blocks),
       ``tb_preempt_vit_chain_*`` (chained Viterbi blocks),
       ``tb_preempt_lane_sums_*`` (VMUL lane sums)
     - A table of MAC jobs, of ALU cluster jobs (ADD, SUB, COPY, MAG2,
       MAX, ROT, CORDIC) with ``+calu``, or of eight jobs with parameter
       words 1 to 3: whole Viterbi blocks of random soft values at the four
       puncturing patterns, terminated or truncated (``+vit``), DEMAP of
       every modulation with and without weights from B at random spacing,
       scale and shift (``+demap``), bit accelerator jobs of all six
       operations at random shapes, polynomials, seeds and widths
       (``+bit``), or blocks cut into 2 to 4 chained jobs whose output base
       the program moves on by the A field of the job before
       (``+vit_chain``); each table is run with a scalar checksum alone
       and then with MAC jobs of another group, timer-woken groups of
       higher rank and, with ``+halt_preempt``, HALT and RESUME at random
       points; banks, result words and checksum identical, every job of the
       DEMAP, bit and chain tables completed DONE or SATURATED, and every
       bank word against the model
   * - DMA through the testbench
     - ``tb_dma_moves_*``, ``tb_dma_error_*``, ``tb_dma_kill_*``
     - Two contexts in groups of their own each move 1 to 1,024 words
       between their own banks and their own system memory window of random
       words, in both directions, under AXI backpressure and latency; every
       move completes DONE with N in result word 0, and banks and windows
       match the model. With ``+dma_error`` the first beat of one context's
       move answers SLVERR: its group alone is aborted with cause DMA, the
       move completes ABORTED or not at all, the other context completes
       every move, and banks and windows match the model. With
       ``+dma_kill`` a 1,024-word move into a bank is aborted by
       ``GRP_CMD`` once it has written part of the bank: it never completes,
       and every word that the model marks unknown holds the old word or the
       moved one, with both kinds present
   * - Scheduler counters
     - ``tb_sched_counters_*``
     - The scheduler checks below with ``+exact_counts``: ``GRP_MIN_SLACK``
       against the absolute deadline less ``TIME`` at the retire of
       ``done`` (within two cycles, because no document names the sampling
       edge), ``CTX_CYCLES`` of a context that runs alone growing by exactly
       the cycles between two reads, and standing still while it is parked
       or HALTED
   * - MAC cluster ranges
     - ``tb_cmac_audit_*``, ``tb_cmac1_audit_*``, ``tb_cmac_both_audit_*``
     - The ends of the ranges of the cluster document on CMAC0, CMAC1 and
       both: CORR with 1,023 taps and with 1,020 lags, MATVEC over 256
       vectors, shifts 0 and 31 with and without conjugation on every
       operation, FFT input headroom 5 to 15, and a DOT of a full-scale
       vector with its own conjugate that must complete SATURATED
   * - Scheduler
     - ``tb_sched_*``
     - Deadline miss aborting its group alone (misses, aborts, cause,
       epoch, MISS and ABORT interrupts and their clear), picks ordered by
       deadline, period class and priority, periodic timer wake-ups at the
       period, posts between contexts, a one-shot timer, slack recorded by
       ``done``, per-context cycle counters
   * - Run control, breakpoints and interrupts
     - ``tb_run_control_*``
     - HALT of a waiting and of a running context, RESUME, STEP retiring
       exactly one instruction, the four breakpoints with and without a
       context match, a waiting context halted through its event, DEBUG and
       SWIRQ status, enable and clear against ``o_irq``
   * - Run control at a leave
     - ``tb_ctx_ctrl_at_leave_*``
     - HALT with STEP and HALT with RESUME written at every cycle of a turn
       of a yielding and of a waiting context. The state that each write
       meets is found from the DEBUG delay of HALT alone and from
       ``CTX_STATUS`` reads. A write in the cycle of a leave must act on the
       state that the leave makes (READY or WAITING), so HALT with STEP
       retires exactly one instruction and HALT with RESUME leaves the
       context READY.
   * - Front end detection and capture
     - ``tb_dfe_detect_*``
     - Noise and a burst shorter than the dwell do not fire, a false packet
       fires and is rejected by the firmware aborting its group, two packets
       fire in their preambles, trigger indexes, pre-trigger history,
       watermark events, the held packet running the ring into overflow,
       every ring word against the samples taken, written plus dropped equal
       to the samples taken, OVERFLOW interrupt, the noise floor before the
       first packet and every fire against a replica of the detector,
       another group running throughout, and with ``+nf_hold`` the
       estimate unchanged while a packet holds the ring
   * - Controller stores to ``CAP_TRIG``
     - ``tb_cap_trig_store_*``
     - Six rounds of a software trigger and a search point stored by the
       controller while port 0 presents a sample at every edge, with the
       ring given back after each round. The trigger index and history base
       that the program loads match the model, which applies each store at
       the edge that took it, and each base is the trigger index less
       ``CAP_PRE``. Run on a copy whose model applies the store at its
       record, the test fails on the first loaded trigger index, six samples
       late
   * - Detection on the workload framings
     - ``tb_dfe_framing_*``
     - The OFDM framing on channel 0 (four antennas, detector on port 0)
       and the narrowband framing on channel 1, from
       ``dv/workload/wl_framing.py``. Packets at 20, 6 and 3 dB SNR each fire
       once in their preamble, and a burst of the preamble shorter than the
       dwell and the noise do not fire. A false fire on noise is rejected by
       the packet task (``detect.c``, energy behind the trigger) with an abort
       while the packet behind it is held and then received, and a decoy
       preamble is rejected the same way. With the gate closed (``GATE``
       48), a preamble at 0 dB is not detected and a packet at 10 dB is, and
       ``DET_NF`` matches the replica before the packet and, held from the
       trigger, at the end. Every fire is held against a replica of the
       detector, and shadow runs of the replica with a dwell of one, without
       hysteresis and without the gate show that each of them decided a
       region. Trigger indexes, accepts and rejects, aborts, the held ring
       against the samples taken, written plus dropped against the samples
       taken, and FAULT and OVERFLOW with their enable and clear against
       ``o_irq``.
   * - AGC
     - ``tb_dfe_agc_*``, ``tb_agc_shared_word_*``
     - Gain words and the number of gain strobes against a replica of the
       AGC, with settling after each change, and a word mapped by both AGCs
       held to the model at every edge
   * - Yield as the last instruction of a hardware loop
     - ``tb_loop_yield_*``
     - Inner loop, outer loop and a pair sharing one end address, each
       yield handing over to a context of higher rank and resuming at the
       loop start
   * - Multiply followed by a use of its product
     - ``tb_mul_use_*``, ``tb_mul_feed_*``
     - Each of mul, mulh, mulhsu and mulhu with the use 0 to 4 instructions
       after it (``mul_use.S``): either ALU source, a compressed move, load
       address, store data and address, ``beq`` and ``bne`` on either side,
       ``jalr`` target, a CSR read and an ALU write to the same register,
       ``instret``, a ``loop`` count, and descriptor words and parameter
       word 0 of a DOT job whose result the model checks. The same
       distances with the operands produced by an ALU operation, a
       compressed move, a load, a CSR read, another multiply and a divide,
       into either source or both (``mul_feed.S``). The register read
       before each case holds a value that no case produces, and every
       record, the case count and the signature are held against the model
   * - Multiply across a context switch and at hardware loop ends
     - ``tb_mul_switch_*``
     - A multiply 0 to 2 instructions before a yield to a context of higher
       rank whose first instruction (its ``wait``) reads the same register
       number and ends its turn with a multiply into it, then the product
       read at once after the resume, for the four multiplies and four
       kinds of use; a multiply as the last instruction of the inner loop,
       of the outer loop, alone as a one-instruction body and at an end
       shared by both levels, read across the back edge; a yield behind a
       multiply at the end of the inner loop, of the outer loop and of both
       at once, the product read at the loop start after the resume. Every
       one of the 60 yields must hand over the controller
   * - Multiply across an abort
     - ``tb_mul_abort_*``
     - Group 1 runs multiplies with uses at distances 0 and 1 and group 2
       another such stream, passing a token. Group 1 is aborted 40 times by
       ``GRP_CMD`` at random points, its restarted context woken by
       ``POST``, and its last run completes. From the retire trace each abort
       is classed by the record two cycles after the first kill cycle: the
       test fails unless some abort met a multiply in MEM (retired) and some
       met one in EX (squashed), and on any record of group 1 younger than
       the squash point. Group 2 is never aborted and every record of both
       contexts is held against the model
   * - Multiply-heavy random programs
     - ``tb_fw_random_mul_*``
     - ``fw_random`` with ``--multiply-heavy``: about a third of the random
       steps are a multiply with a use of its product 0 to 4 instructions
       later, some across a yield, and every hardware loop body ends with a
       multiply
   * - Packet during the longest narrowband task, ring nearly full
     - ``tb_dfe_narrowband_full_*``, ``tb_dfe_framing_ofdm_narrowband_*``
     - The front-end checks above while another group runs a correlation of
       1,008 lags on CMAC0 over and over, with 1,000 samples of history at
       each trigger that the packet task releases on DETECT; every sample
       written or counted as dropped, the narrowband jobs checked by the
       model and never aborted
   * - All-maximum soft inputs across the path-metric wrap
     - ``tb_vit_allmax_*``
     - Two whole rate 1/2 blocks of 900 steps from ``vit_allmax.c``, every
       soft value +31 (terminated from state 0) and -32 (truncated, all
       states equal), so that the 12-bit metrics wrap about fourteen times;
       the output must be all zeros and all ones, checked by the program and
       over APB, and both completion records by the reference model
   * - Circular window across the bank edge during a hand-over
     - ``tb_handover_wrap_*``
     - A circular write, a give behind it, a circular read of the receiver
       queued before the give is served, and scalar reads of both edge
       words that wait for the hand-over

The ``tb_dfe_detect_*`` tests use a preamble of their own with a period of
16 samples. The ``tb_dfe_framing_*`` tests use the workload framings, whose
OFDM short training repeats every 32 samples and whose narrowband preamble
(an 8-symbol pattern at two samples per symbol) every 16, both inside the
detector's delay range. ``dv/tests/cases/tb/detect_stim.py`` builds their
stimulus at 8 LSBs of noise RMS and draws noise and channels until a
detector written from ak_dfe.rst fires once in each planned region, so a
seed always yields the plan. The narrowband port runs at 12 cycles a sample
instead of 180, which shortens the run and changes nothing the detector
sees. The replica cannot follow the noise floor once a ring has been handed
back, because the return is not seen at the ports, so the gate runs end
with the one packet whose ring the task keeps, and the detect and false
runs keep the gate open (``GATE`` 0).

3.5 Fixes of the built units
----------------------------

The following table gives the test of each fix entered in the design review
table after the first landing. Each test fails on the design before its fix.

.. list-table:: Fixes and their tests
   :header-rows: 1

   * - Finding
     - Tests
   * - DR-18, several groups aborted at once
     - ``sched_abort_all_groups_seed_amber``, ``sched_abort_all_groups_seed_birch``,
       ``top_abort_all_groups``
   * - DR-19, kill acknowledge bounds
     - ``a_kill_ack_bound`` in every unit and ak_mem, ``a_kill_bound`` and
       ``a_release_bound`` in ak_sched_abort (active in every test), and the
       proved ``p_abort_bound`` (``formal_abort_release``,
       ``formal_sched_abort_bound``)
   * - DR-20, a refused job does not hold its unit
     - ``cmac_bad_config_seed_amber``, ``cmac_lane_sum_refused_seed_amber``,
       ``top_bad_job_other_stream``, and the refused-configuration tests of
       each new unit
   * - DR-21, owed return after a converted give
     - ``top_owed_return_after_convert``, ``make model``, ``fv_mem_sva_*``
   * - DR-22, noise floor held during a packet
     - ``dfe_nf_during_packet``, ``tb_dfe_detect_nf_hold``
   * - DR-23, leaving reset from any start state
     - ``top_reset_init_ones``, ``top_reset_init_zeros``,
       ``top_reset_init_random_amber``

3.6 Invariant monitors
----------------------

The invariants of the requirements are checked in every top-level test.

.. list-table:: Invariant checks
   :header-rows: 1

   * - Invariant
     - Check
   * - A bank has at most one owner, and only the owner accesses it
     - ``ak_tb_invariant`` holds every retired scalar bank access and every
       completed job against the model's owner of its banks, taken before
       the model is stepped with the record, with the context's group from
       the ``CTX_GROUP`` writes. At the end of every test in which the
       block is quiet, ``BANK_STAT`` of all 16 banks is compared with the
       model's owner.
   * - A task's output is bit-identical however often and wherever it is
       preempted
     - ``tb_preempt_*``, and the model's commit-by-commit comparison of
       every program
   * - No sample lost or duplicated between port and capture bank unless
       the overflow count says so
     - ``ak_capture_monitor`` holds the capture trace of interface section
       10 against the samples presented at the ports: for each lead-port
       strobe of a live channel every port of the channel shows exactly one
       write, to its ring bank at the next index with the sample presented,
       or a drop bit, and nothing is written or dropped without such a
       strobe. ``CAP_WRIDX`` and ``CAP_DROP`` read over APB while the ports
       are quiet, which every test does for each live channel at its end,
       must equal the written and dropped counts. The bank of
       every capture write must have the channel as its home in
       ``bank_stat`` and be owned, by the reference model, by the channel or
       by a group. ``tb_capture_rings*``, ``tb_dfe_detect_*`` and
       ``tb_dfe_framing_*`` also match the ring to the samples taken and
       written plus dropped samples to the samples taken. The monitor also
       reports every owner change in ``bank_stat`` to the model, which ends
       ARMING and HANDING two edges after it (ak_dfe.rst 3.2).

The capture monitor is built when ``rtl/top/ak_top.sv`` carries
``capture_trace`` (``TB_CAPTURE``). On a design without it the run says so
in its log, and the capture invariant rests on the ring contents and
counts only. Retire records of a context whose group is being aborted that
arrive between the first kill cycle and the restart belong to instructions
older than the squash point (interface section 8), so they are held against
the owners at the first kill cycle. The job of an ``issue`` among them is
taken as dropped by the sequence.

3.7 Not yet at the top level
----------------------------

The following items of the plan have no top-level test yet, or only a
partial one.

* The capture monitor checks every top-level test of the class-based
  testbench, since the design carries ``capture_trace``.
* The gate is checked up to the first packet of a run only, because the
  noise floor depends on when a ring comes back, which is not seen at the
  ports.
* The false detect aborted while the narrowband task holds the Viterbi
  decoder runs at the top level as ``vit_top_false_detect_*`` in
  ``vit.list``, with the Viterbi owner's checker, not in ``tb.list``.
* Preemption invariance of chained Viterbi blocks is run with every job at
  least 104 steps long (``+chain_least_steps=104``) and, in
  ``tb_preempt_vit_chain_short_relay``, with first jobs that write no
  output word.
* The longer variants of the preemption tests (span of 512 words, DEMAP,
  bit and chained Viterbi tables with HALT and RESUME) are part of
  ``make tb-long``, outside CI, and were not run for this commit.
* The DMA tests of the class-based testbench (``tb_dma_*``) place the
  SLVERR on the first beat of a move, because the AXI memory answers a
  whole burst by its start address. An error in the middle of a move, a
  DECERR and an error on a write response are not yet run there. The
  ``top_dma_*`` tests of ``top.list`` cover the burst split and the owed
  counts.
* The model counts a DMA abort in ``GRP_ABORTS`` a few cycles before the
  design's register shows it, so ``tb_dma_error_*`` reads the register
  only after the error response and a pause of 200 cycles.

4 Cover points
==============

The following table lists the cover points of the plan and the tests or
model runs that exercise each. The protocol model runs count their cover
points and fail on one never hit. ``dv/tests/cover_points.txt`` gives each
point's evidence in the coverage runs, and ``make coverage`` and
``make coverage-ci`` report every point as hit or missed and fail on a
missed one. A point is hit when each named test passed on the coverage
build, since the test fails unless its case occurs, and, where the table
names one, when a cover property of the top-level testbench was counted.
The stale abort request is counted by ``sched_abort_seed_*``, which checks
that a request of an old epoch and a duplicate start no sequence.

.. list-table:: Cover points
   :header-rows: 1

   * - Point
     - Exercised by
   * - Fast start taken, and fast start refused by an issue in EX or MEM
     - ``top_yield_latency``, ``top_adjacent_jobs_one_bank``, model cover
       points
   * - Void ticket skipped while another group's job holds the bank
     - ``top_dr07_release_claim_abort``, model cover point
   * - Give and claim toward an aborted group served
     - ``top_give_under_job_abort``, model cover points
   * - Completion of an old epoch discarded
     - ``top_fft_kill_queued_*``, model cover point
   * - Stale abort request ignored
     - ``sched_abort_seed_*``, model cover point
   * - Trigger held while the packet group owns the ring, then posted
     - ``dfe_held_calm``, ``top_dr09_false_detect_held``, model cover point
   * - Yield in the last instruction of a hardware loop
     - ``top_dr03_wait_yield_loops``, ``tb_loop_yield_*`` (both levels and
       a shared end)
   * - Queue full at issue, retried
     - ``top_fft4_four_antennas_amber``
   * - Divide finding the divider busy
     - ``ctl_div_starve``, ``ctl_div_yield_div``
   * - Capture write and stream access on one sub-bank
     - ``top_fft_mix_*`` (capture into the ring during its FFT)
   * - Circular address wrapping at a bank edge
     - ``tb_agen_*`` (read and write), ``tb_handover_wrap_*`` (during a
       hand-over); circular mode runs in ``mem_modes_seed_*``
   * - Bounds fault of each address mode and argument, aborting one group
     - ``tb_agen_bounds_*``
   * - Detector fire rejected by firmware and aborted
     - ``tb_dfe_detect_*``, ``tb_dfe_framing_*_false_*`` (a fire on noise
       and a decoy preamble)
   * - Packet trigger held during a false detect, received after the abort
     - ``tb_dfe_framing_*_false_*``
   * - Burst shorter than the dwell not detected
     - ``tb_dfe_detect_*``, ``tb_dfe_framing_*_detect_*`` (a dwell of one
       fires on it in the replica)
   * - Packet detected only through hysteresis
     - ``tb_dfe_framing_*_detect_*`` (without hysteresis the replica misses
       or splits a packet)
   * - Preamble refused by the power gate, packet passed
     - ``tb_dfe_framing_*_gate_*``
   * - Workload framings detected at 3 dB SNR
     - ``tb_dfe_framing_ofdm_detect_cove``, ``tb_dfe_framing_nb_detect_inlet``
   * - FAULT interrupt from an abort of the program's own group, enable and
       clear
     - ``tb_dfe_framing_*_false_*``
   * - 40-bit accumulator saturated in a DOT
     - ``tb_cmac*_audit_*``
   * - Running and halted contexts in ``CTX_CYCLES``
     - ``tb_sched_counters_*``
   * - Capture ring overflow with drops counted
     - ``tb_capture_rings*``, ``tb_dfe_detect_*``
   * - AGC step with settling
     - ``tb_dfe_agc_*``
   * - Undefined op code on a MAC cluster
     - ``tb_cmac_ops_*``
   * - Completion written in the cycle in which its issue retires
     - ``tb_cmac_ops_*``
   * - Breakpoint with and without a context match, single step
     - ``tb_run_control_*``
   * - Pick decided by deadline, by class and by priority
     - ``tb_sched_*``
   * - Reset in mid-traffic and an access in the first cycle after
     - ``tb_reset_mid_traffic_*``, ``cmac_reset_mid_job_*``, ``ctl_reset_mid``,
       and for a reset of one cycle the unit tests ``*one_cycle*``
   * - False detect aborted while the narrowband task holds the Viterbi
       decoder
     - ``vit_false_detect_seed_*``, ``vit_top_false_detect_amber``,
       ``vit_top_false_detect_model_amber``
   * - Packet arriving during the longest narrowband task with the capture
       ring near full
     - ``tb_dfe_narrowband_full_*`` (a correlation of 1,008 lags on CMAC0
       as the narrowband task, 1,000 samples of history in the ring at each
       trigger); the combined workload on the design is in the known issues
   * - All-maximum soft inputs across path-metric renormalization
     - ``vit_wrap_seed_amber`` (metrics wrap several times and are never
       renormalized), ``tb_vit_allmax_*`` at the top level

4.1 Coverage runs and CI time
-----------------------------

The coverage build is Verilator with line, branch and user coverage
(``tools/sim_coverage``, called by ``tools/sim`` when ``AK_COVERAGE_DIR`` is
set). Each testbench is built once per set of sources and their contents and
serves all its runs. Every run's counts are kept in a file named after the
test. The report sums the counts over runs and instances per source line of
``rtl/``, leaves out the lines of ``dv/tests/coverage_exclude.txt``, each
entered with the designer's reason, and fails on a goal or cover point
missed, on an exclusion that matches no point, and on a missing or unparsed
count file. The exclusion file holds no line at present.

In CI, ``.ci/run`` runs ``make lint`` and ``make elab`` beside
``make ci-runs``, which puts every test of ``make test`` on the simulator
and every run of ``make coverage-ci`` on the coverage build into one pool of
``JOBS`` jobs, and then runs the coverage report. The pool starts the
longest runs first, by the CPU seconds recorded in
``dv/tests/run_times.txt`` (a test missing there takes the median of its
list). The Verilator builds of the reset testbenches and the build of the
model library run as jobs of their own ahead of the tests that use them,
outside the per-test limit. The coverage runs of one list wait for the
list's shortest run, which makes the list's testbench build, so no job
holds a build lock while other work waits. Two runs of one test never overlap, because they
write the same output folders. Each set keeps its own verdicts: a failing
test, a failing coverage run that the known issues do not list, a missed
goal or cover point, and a failing lint or elab step each fail
``.ci/run``. ``make test`` and ``make coverage-ci`` still run alone with the
same order.

The runner reports the wall clock and CPU seconds of every run (the CPU time
of the run and every process it waited for), and ``.ci/run`` prints the
start, end, wall clock and CPU time of each step. CPU seconds are the figure
to compare between runs, because the wall clock on the shared machine
follows its load.

The top-level testbench loads the reference model as the shared library of
``dv/model`` (``tools/sim --dpi-lib``). The simulator had compiled the
model's C++ on every run, which took about 20 of the 25 to 38 CPU seconds
of a short run (``tb_reset_outputs`` went from 37.7 to 3.5 CPU seconds,
with the same log). Coverage builds still compile the sources.

``dv/tests/coverage_ci.txt`` names the runs of ``make coverage-ci``. It was
written by the command of ``make coverage-select`` from the per-test counts
of an earlier ``.ci/run``, in which the set of 256 runs then used (the unit
lists whole and the first test of each cover point pattern) reached 98.7 %
of lines and 97.2 % of branches. The selection takes, for each cover point
pattern, the cheapest test that passed, then the runs with the most new
lines and branches per CPU second until 97 % of lines and 95 % of branches
are reached, and it charges each testbench build to the first chosen run
that needs it. No test is removed from a list, and ``make test`` still runs
every test on the simulator.

A random start state in the coverage build (``+verilator+rand+reset+2``)
randomizes every variable of the build, the testbench's included, while the
simulator randomizes only the module that the test names.

The following table gives ``.ci/run`` measured in a clean clone of this
commit with an empty HOME on the shared eight-core machine, with nothing else
running beside it. The packages were already installed, so the first step
only checked them.

.. list-table:: CI run measured (``.ci/run``, 71 coverage runs)
   :header-rows: 1

   * - Step
     - Wall clock
     - CPU time
     - Result
   * - Packages and tool check
     - 3 s
     - 3 s
     - passes
   * - ``make lint``, beside the pool
     - 21 s
     - 16 s
     - passes
   * - ``make elab``, beside the pool
     - 1 s
     - 1 s
     - passes
   * - Pool of ``make ci-runs``, all
     - 695 s
     - 5,500 s
     - passes
   * - Of it, the 673 tests of ``make test``
     - in the pool
     - 2,671 s
     - 668 pass, 5 fail as listed in the known issues
   * - Of it, the 71 coverage runs
     - in the pool
     - 2,806 s
     - 71 pass; 98.7 % of lines, 96.0 % of branches (``ak_cfg`` lowest at
       85.5 % of branches), every cover point hit
   * - ``.ci/run`` in all
     - 698 s (11.6 min)
     - about 5,500 s
     - passes

The pool kept the eight cores busy for most of its length, so the time
follows the CPU seconds, of which the coverage runs of the top-level
testbench and the longest simulator runs are the largest part.


5 Mutants
=========

Thirty one-line faults are planted in copies of the RTL to show that the tests
catch them. They are deliberate test bugs and are never applied to the design.
``dv/mutants/draw.py`` draws the lines once with ``shuf`` across the units
whose tests pass, skipping comments, blank lines and lines that only declare,
takes half of them from control logic, and picks each fault from a fixed list
of operators. It writes ``dv/mutants/mutants.tsv`` with the file, line, old
text, new text and the test that must catch it. The table is committed before
any run. A row leaves it only if it does not build or its line is gone, and
later draws only add rows.

``dv/mutants/run.py --check`` only applies each row and reads the mutated
design, so that rows that do not build or whose line is gone are found before
any test runs. Without it, ``dv/mutants/run.py`` applies each row to a copy of
the RTL under
``build/mutants/<id>``, runs the row's test with its file list pointing at the
copy, and reports the mutant killed or survived. The simulation wrapper
records for every run whether the simulator built the design and ran it to
an end. A row is killed only when its test fails with every simulation built
and ended, so a failing check or the testbench's cycle watchdog kills it. A
design that the simulator refuses, a simulation that ends without a status
and a wall-clock time-out leave the row without a verdict, which fails its
line in ``mutants.list``. A survivor gets a new test or is shown equivalent, and at most two may
be waived with a reason. A unit's rows join CI as lines of a test list in
the form ``mutant_m01: python3 dv/mutants/run.py --id m01``, which passes
only if that mutant is killed.

The first run of the table, with the tests first named in it, killed 20 of
the 30 mutants. For each survivor another existing test was tried, and the
table now names the test that catches it. Two survivors were caught only
after contract assertions were added (leave records carry no wait mask
outside WAIT and RETRY in ak_ctl, and window answers come only to an open
request in ak_cfg). Mutant m18 widens a cast whose extra bits are truncated
away, and eqy proves the changed statement equal to the original
(``dv/mutants/equiv/m18.eqy``). All 30 rows ran in ``make test`` through
``dv/tests/lists/mutants.list``: 29 killed and one proved equivalent.

Each unit built later added its own rows with the same script, numbered on
from the last row, and its rows joined CI in the landing where its own tests
first passed. Rows m31 to m34 (ak_bit) are killed by ``bit_random_amber`` and
``bit_refuse_amber``. Rows m35 to m37 (ak_calu) are killed by
``calu_suite_seed_amber``, and m38 widens a cast whose extra bits are dropped
and is proved equivalent by eqy (``dv/mutants/equiv/m38.eqy``). Rows m40 and
m41 (ak_vit) are killed, m42 is proved equivalent by eqy
(``dv/mutants/equiv/m42.eqy``), and m39 survives every ak_vit test because
both arms of its multiplexer hold the same value wherever it is read. It is
waived without a proof, the first of the two waivers allowed. Rows m43 to m46
(ak_dma) are killed by ``dma_kills_seed_birch``. Rows m05 and m44 left the
table because their lines are gone (the noise-floor update moved to another
detector stage, and the DMA read pop was rewritten). A row whose line has
moved is applied at the one line that still holds its old text. Rows m09 and
m22 follow their lines into ``ak_cmac_mul.sv`` and ``ak_ctl_exec.sv``, where
the same fault reads a renamed signal.

The following table gives the last run of the whole table, after the
controller, scheduler, memory, MAC cluster and Viterbi changes of this
release were merged (``python3 dv/mutants/run.py --jobs 2``, with each
row's test first run unchanged).

.. list-table:: Mutant run
   :header-rows: 1

   * - Verdict
     - Rows
   * - Killed by the drawn test
     - 40
   * - Proved equivalent by eqy
     - 3 (m18, m38, m42)
   * - Survived, waived
     - 1 (m39, the first of the two waivers allowed)
   * - Without a verdict
     - 0

6 Known issues
==============

The following list holds every failing test that stays in the suite, every
missed target and every feature not yet built, one line and a reason each.
It also holds the weaknesses found by reasoning or in the reference model,
and notes on runs and limits that are not failures, each marked as such. ``make test`` reads the same file.

.. include:: ../dv/tests/known_issues.txt
   :literal:

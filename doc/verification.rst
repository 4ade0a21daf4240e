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
a cycle watchdog and run with assertions on in the simulator. Tests from a random
initial state start the simulator with every register of the named module
random (``tools/sim --random-init``).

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
     - Every test list in parallel, one log per test in ``build/tests``,
       closing with ``N passed, N failed``. A failing test listed in section
       6 is reported as known and does not fail the target. A test that runs
       past three minutes, or a list line that does not parse, fails.
     - yes
   * - ``make elab``
     - Synthesis reads the whole design and refuses latches, combinational
       loops, and undriven or multiply driven nets
     - yes
   * - ``make model``
     - The protocol models of ``doc/protocol.rst`` and their failing
       variants
     - no
   * - ``make formal``
     - The proofs of ``doc/formal.rst``
     - no
   * - ``make sqnr``
     - FFT SQNR at every size and scaling point
     - no
   * - ``make mutants``
     - The mutant table of section 5
     - no
   * - ``make synth``
     - Synthesis of the whole design at the slow corner
     - no

A subset runs with ``make test TESTS='top_*'``.

3 Test plan
===========

3.1 Areas
---------

The following table gives the checks of each area and the list that holds
them. Unit documents describe the individual tests.

.. list-table:: Test areas
   :header-rows: 1

   * - Area
     - List
     - Checks
   * - Controller
     - ``ctl.list``, ``model.list``
     - RV32IMC against Spike, compressed instructions, multiply and divide,
       loops, faults, custom instructions, yield latency, divider sharing,
       run control, reset in mid-program, random multi-context programs
       replayed against the reference model
   * - Scheduler
     - ``sched.list``
     - Pick order, wait and events, abort sequence, deadline miss, debug,
       registers, reset, random traffic and abort storms
   * - Memory
     - ``mem.list``
     - Every address mode, stream rate, concurrent streams, scalar path,
       ownership and tickets under random traffic, registers, reset
   * - MAC cluster
     - ``cmac.list``
     - FFT of every size and scaling against the model, vector jobs,
       rounding edges, kill, bounds fault, backpressure, reset in a job,
       twiddle table, SQNR
   * - Front end
     - ``dfe.list``
     - Capture with history, release, watermark, held trigger, abort, two
       channels, detector, AGC, registers, reset
   * - Registers
     - ``cfg.list``
     - Windows, errors, interrupts, shared registers, reset, register header
   * - Top level
     - ``top.list``, ``tb.list``, ``top_smoke.list``
     - Receive programs end to end, the design review cases, reset outputs
       and reset in mid-traffic, APB random traffic, firmware random pairs
   * - Formal repeats
     - ``formal.list``
     - The proof properties as concurrent assertions in random simulation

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
     - no test; the Viterbi, bit, ALU, second MAC and DMA units are not
       built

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
     - ``top_dr07_release_claim_abort`` covers the claim behind a release;
       this order has no directed test yet
   * - Claim then give, abort before the claim is served
     - Group g claims a bank held behind another group's job and gives it to
       h, both ticketed. g is aborted before the claim is served.
     - The claim and the give take effect in ticket order and h owns the
       bank. h's jobs on it run and its loads do not fault.
     - no directed test yet
   * - Give of the ring, abort of the giver
     - The packet group holds the ring after a trigger and gives it to
       another group, then is aborted before the give is served.
     - The give takes effect and the ring stays with the receiver. The ring
       is not returned to the channel.
     - no directed test yet
   * - Ring given away and back, abort of the packet group
     - The packet group holds the ring and gives it to another group, which
       gives it back, both ticketed. The first give is served, the packet
       group is aborted, and a trigger arrives right after the abort ends.
     - The new packet gets the ring and keeps it. No return owed from the
       abort takes it away.
     - no directed test yet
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

4 Cover points
==============

The following table lists the cover points of the plan and the tests or
model runs that exercise each. The model runs count their cover points and
fail on one never hit. The simulation tests check the case but do not count
it, so counting them is left to the coverage target, which is not written
yet.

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
     - model cover point; no simulation test
   * - Trigger held while the packet group owns the ring, then posted
     - ``dfe_held_calm``, ``top_dr09_false_detect_held``, model cover point
   * - Yield in the last instruction of a hardware loop
     - ``top_dr03_wait_yield_loops``
   * - Queue full at issue, retried
     - ``top_fft4_four_antennas_amber``
   * - Divide finding the divider busy
     - ``ctl_div_starve``, ``ctl_div_yield_div``
   * - Capture write and stream access on one sub-bank
     - ``top_fft_mix_*`` (capture into the ring during its FFT)
   * - Circular address wrapping at a bank edge
     - no directed case yet; circular mode runs in ``mem_modes_seed_*``
   * - Reset in mid-traffic and an access in the first cycle after
     - ``tb_reset_mid_traffic_*``, ``cmac_reset_mid_job_*``, ``ctl_reset_mid``
   * - False detect aborted while the narrowband task holds the Viterbi
       decoder
     - not run; the Viterbi unit is not built
   * - Packet arriving during the longest narrowband task with the capture
       ring near full
     - not run; the narrowband workload is not built
   * - All-maximum soft inputs across path-metric renormalization
     - not run; the Viterbi unit is not built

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
copy, and reports the mutant killed or survived. A build error or a
wall-clock time-out is no kill. A stop by the testbench's cycle watchdog is a
kill. A survivor gets a new test or is shown equivalent, and at most two may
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
(``dv/mutants/equiv/m18.eqy``). All 30 rows run in ``make test`` through
``dv/tests/lists/mutants.list``: 29 killed and one proved equivalent. No row
is waived.

6 Known issues
==============

The following list holds every failing test that stays in the suite, every
missed target and every feature not yet built, one line and a reason each.
``make test`` reads the same file.

.. include:: ../dv/tests/known_issues.txt
   :literal:

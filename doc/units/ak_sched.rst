.. ============================================================================
.. ak_sched.rst : task scheduler unit
.. ============================================================================

=================================
ak_sched Task Scheduler
=================================

1 Design
========

ak_sched keeps the state of the eight hardware contexts and the 32-entry
task-group table, takes events and completions from the units, picks the next
context by earliest deadline, watches deadlines and runs the abort sequence.
The controller decides when a context leaves and which context it starts, and
reports both to ak_sched, which is the owner of every context state.

The unit is built from these modules.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``ak_sched``
     - Time, event sources, choices masked with the abort, register response
   * - ``ak_sched_ctx``
     - Context states, pending events, outstanding-job counts, context
       registers
   * - ``ak_sched_group``
     - Task-group table, deadline arming, ``done`` slack, watchdog
   * - ``ak_sched_pick``
     - Deadline keys beside each context, pairwise order, registered choices
   * - ``ak_sched_cpl``
     - Completion arbiter and epoch filter
   * - ``ak_sched_abort``
     - Abort pending set and sequencer
   * - ``ak_sched_timer``
     - Four event timers

2 Ports
=======

All ports are synchronous to ``i_clk``. Types are from ``ak_pkg``.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous active-low reset
   * - ``i_ctl``
     - in
     - ``ctl2sched_t``
     - Leave, run, event clear, post, done, rearm, issue and breakpoint
       records from the controller
   * - ``o_sched``
     - out
     - ``sched2ctl_t``
     - Choices, context vectors, restart, time
   * - ``i_abort_ctl``
     - in
     - ``abort_req_t``
     - Abort requests of the ``abort`` instruction and of faults
   * - ``i_fault``
     - in
     - ``fault_rec_t [8]``
     - Fault record of each context, read through ``CTX_FAULT_*``
   * - ``i_abort_dma``
     - in
     - ``abort_req_t``
     - Abort requests of DMA error responses
   * - ``i_dfe_ev``
     - in
     - ``ev_post_t [4]``
     - Detect and watermark posts, any event in any slot
   * - ``i_mem_ev``
     - in
     - ``ev_post_t [16]``
     - Bank hand-over posts, one slot per bank
   * - ``i_cpl_valid``, ``i_cpl``, ``o_cpl_ready``
     - in, in, out
     - ``[6]``
     - Completion records of the units, valid/ready
   * - ``o_cpl_valid``, ``o_cpl``
     - out
     - ``cpl_t``
     - Forwarded completion, one per cycle, to the result slots
   * - ``o_kill``
     - out
     - ``kill_t``
     - Kill level of the abort sequence
   * - ``i_kill_ack``
     - in
     - ``[7]``
     - Kill acknowledge, bit u of unit u, bit 6 of ak_mem
   * - ``o_rearm_valid``, ``o_rearm_groups``
     - out
     - logic, ``[32]``
     - Re-arm of the capture channels whose packet group is in the set
   * - ``i_reg_req``, ``o_reg_rsp``
     - in, out
     - ``bus_req_t``, ``bus_rsp_t``
     - Register port from ak_cfg
   * - ``i_post_mask``
     - in
     - ``[8]``
     - SW event pulse per context from the ``POST`` register
   * - ``o_irq_set``
     - out
     - ``[6]``
     - Interrupt status pulses (ABORT, MISS, FAULT, DEBUG)
   * - ``o_time``
     - out
     - ``[32]``
     - Free-running time
   * - ``o_quiet``
     - out
     - logic
     - No job outstanding and no abort pending or running
   * - ``o_abort_trace``
     - out
     - ``abort_trace_t``
     - First cycle (set of groups, cause per group) and restart cycle (set
       of groups) of each abort sequence, for the top-level testbench

3 Contexts
==========

3.1 Controller protocol
-----------------------

The controller sends at most one leave and one run per cycle in
``ctl2sched_t``. The controller decides both late in its cycle, so the
scheduler registers the leave, run and breakpoint fields at its input and
applies them to the context state in the next cycle. Everything the unit
shows (``o_sched.ready``, ``halt_req`` and ``step``, the choices, the status
registers) is formed from the state with the registered leave and run
already applied, so it is the same as if the record had been taken at the
edge that ended its cycle. Commands and wakes of the cycle after the record
act after it. The event clear, post, ``done``, ``rearm`` and issue fields
are taken in their own cycle, as sections 3.3 and 3.4 describe. The rules
below are stated in terms of the cycle in which the controller sends a
record. A run (``run_valid``, ``run_ctx``) names the context that the
controller starts issuing from, which must be READY in ``o_sched.ready`` of
that cycle, and it becomes RUNNING. A leave (``leave_valid``, ``leave_ctx``,
``leave_kind``) names the RUNNING context that stops. A yield that switches
sends the leave of the old context and the run of the new one in the same
cycle. A yield that finds ``run_first`` set sends neither. The table gives
the state after a leave.

.. list-table:: Leave kinds
   :header-rows: 1

   * - Kind
     - Next state
     - Woken when
   * - ``LV_YIELD``
     - READY
     -
   * - ``LV_WAIT``
     - WAITING
     - ``pending & leave_mask`` is nonzero
   * - ``LV_VWAIT``
     - WAITING
     - the outstanding-job count of every unit in ``leave_units`` is zero
   * - ``LV_RETRY``
     - WAITING
     - ``pending & leave_mask`` is nonzero. The controller includes the
       RETRY event (bit 15) in the mask.
   * - ``LV_FAULT``
     - WAITING
     - never. The abort that the controller requests restarts the context.
   * - ``LV_HALT``
     - HALTED
     - by ``RESUME`` or ``STEP``

A leave of any kind other than ``LV_FAULT`` makes the context HALTED while
its ``halt_req`` or ``step`` bit is set. A ``RESUME`` written in the cycle
of such a leave withdraws the halt request first, so the leave is taken as
it would be without the request (``LV_HALT`` without ``bp_hit`` as
``LV_YIELD``) and DEBUG is not raised. Apart from that withdrawal, a
``CTX_CTRL`` write in the cycle of a leave that halts the context (for a halt
request, a step, a breakpoint or an ``ebreak``) has no effect, because the
context was still RUNNING when the write arrived. Any other ``CTX_CTRL`` write
in the cycle of a leave acts on the state that the leave gives. A ``HALT``
with ``STEP`` or ``RESUME`` in the cycle of a yield or a wait therefore halts
the context and makes it READY again, with ``step`` set when ``STEP`` comes
without ``RESUME``. This holds also for a leave taken for a halt request that
the same write's ``RESUME`` withdraws, so ``HALT`` with ``RESUME`` there ends
READY. A ``HALT`` written in the cycle in which the controller starts a
READY context finds it RUNNING, so it sets ``HALT_PENDING``.
``o_irq_set`` shows the FAULT and DEBUG pulses of a leave, and the DEBUG
pulse of a ``HALT`` that stops a READY context, two cycles after the cycle
of the leave or the write. A leave for a context that is not RUNNING, and
any leave or run for a parked context, is ignored. Wake conditions are
levels taken from the registered pending bits and counts, so an event that
arrives before the leave wakes the context one cycle after it.

The controller must keep a stepped context (``o_sched.step``) for exactly one
retired instruction and then leave with ``LV_HALT``. While ``halt_req`` of the
RUNNING context is set, the controller leaves with ``LV_HALT`` after the
current instruction.

``restart`` is a one-cycle pulse per context. The controller then loads the
context's PC from ``restart_pc``, x2 from ``restart_sp``, and clears x1 and
x3 to x31, loops, descriptors, parameters and result slots. The fault record
is kept. A START pulse comes with the state READY, and an abort restart with
the state WAITING. A restarted context is never named by ``pick1`` or
``pick2`` in the cycle of its pulse. START does not clear the outstanding-job
counts, because jobs issued before a halt still complete.

3.2 Picking the next context
----------------------------

Each context keeps a copy of its group's armed flag, absolute deadline, class
and priority, refreshed every cycle. Every pair of contexts is compared in
parallel, and the result is registered. The choice stage then forms, from
that order and the current READY vector, the first and second choice, and
whether the RUNNING context ranks ahead of every READY context
(``run_first``). These three are registered again. A change of a group's
deadline reaches the choices after three cycles, and a change of a context's
state after one cycle. The controller masks the registered choices with
``o_sched.ready`` of the current cycle and with the leaving context.

Context i ranks ahead of context j when the first of these rules that
separates them says so:

1. an armed group ranks ahead of an unarmed one,
2. both armed, the deadline with ``(d_i - d_j)`` negative as a signed 32-bit
   number ranks ahead,
3. the lower period class ranks ahead,
4. the higher priority ranks ahead,
5. the lower context number ranks ahead.

Note that deadlines more than 2^31 cycles apart do not form a consistent
order. If no READY context ranks ahead of all the others, ``pick1`` names the
lowest-numbered READY context, and ``pick2`` is formed in the same way from
the rest.

A context whose group has an abort accepted, queued or in progress is left
out of the choices and of ``run_first`` from the second cycle after the
request, which is the earliest cycle in which it can be parked. The mask is
registered before the choice stage, so that no input of the unit reaches the
pairwise compare. A choice that names a parked context is dropped at the
output, and ``run_first`` is low while the running context is parked. The
choices therefore never name a parked context, a yield never hands the
controller to a context that is being aborted, and a running context of such
a group does not keep the controller at a yield. A ``CTX_GROUP`` write reaches
the choices after three cycles, like a deadline.

At a plain yield the yielding context competes as if it were READY.
``run_first`` says that the RUNNING context ranks ahead of every READY
context, and the controller then continues with it. A yield must therefore
never hand the controller to a context of a later deadline.

3.3 Events
----------

Each context has 16 pending-event bits. A post to a group sets the bit in
every context bound to the group. The sources are listed below.

.. list-table:: Event sources
   :header-rows: 1

   * - Event
     - Source
   * - DETECT0/1, WMARK0/1
     - ``i_dfe_ev``, to the group named in the post
   * - JOB
     - A forwarded completion, to its context
   * - DMA
     - A forwarded completion of unit DMA, to its context, together with JOB
   * - BANK
     - ``i_mem_ev``, to the group named in the post
   * - SW
     - ``post`` of the controller or a ``POST`` register bit, to one context
   * - TIMER0 to TIMER3
     - Timer expiry, to the timer's group
   * - RETRY
     - Every context, on a forwarded completion, on a bank post, at the end
       of an abort, and once every 16 cycles

The controller clears the events that a ``wait`` takes with
``ev_clear_valid``. When a post and a clear of one bit meet in a cycle the bit
stays set. START and an abort restart clear every pending bit of the
context.

A detect post also arms its group with absolute deadline = detect cycle +
``GRP_DEADLINE``, two cycles after the post, with ``GRP_DEADLINE`` as it
stands in the cycle of the post. ``rearm`` arms the group with
time + ``rearm_rel``, and ``done`` records the slack and disarms it. Time here
is the cycle of the controller's record, but the table takes both records one
cycle later, in the same stage as a detect, so a ``rearm`` or ``done`` changes
the deadline and armed flag two cycles after the record. ``GRP_CMD`` ARM and
DISARM take the same stage, with time the cycle of the write. The slack of a
``done`` is the deadline in the cycle after the record minus the record's
time, and a register read of ``GRP_MIN_SLACK`` sees the new minimum from the
third cycle after the record, which is the earliest cycle in which a read by
the next instruction can reach the unit.

3.4 Outstanding jobs
--------------------

Each context has a 4-bit count per unit. ``issue_valid`` increments the count
of ``issue_ctx`` and ``issue_unit``, and a forwarded completion decrements
the count of its context and unit. ``o_sched.busy`` is set for every nonzero
count. An abort restart clears the counts of the group's contexts.

4 Completions
=============

The arbiter takes one completion record per cycle, from the lowest-numbered
unit with ``i_cpl_valid`` set. ``o_cpl_ready`` is set for that unit in the
same cycle and may depend on ``i_cpl_valid``. A record whose epoch is not its
group's current epoch, or whose group starts an abort in that cycle, is taken
and discarded. Any other record is forwarded on ``o_cpl`` in the next cycle,
decrements the count and posts JOB. A forwarded record with status
``CST_BOUNDS`` also requests an abort of its group with cause BOUNDS and the
record's epoch. ``o_cpl_ready`` is low during reset.

5 Deadlines and watchdog
========================

The time is a 32-bit count that starts at zero after reset. Every cycle the
watchdog compares each armed group's absolute deadline with the time. A group
whose time minus deadline is positive as a signed 32-bit number has missed.
A deadline written into the table in a cycle is first compared one cycle
later. A deadline set by a ``GRP_CMD`` ARM written in cycle t, a ``rearm``
recorded in cycle t or a detect posted in cycle t is therefore first compared
with the time of cycle t + 2. Every group
that has missed is served in the same cycle: it is disarmed, its
``GRP_MISSES`` is incremented, MISS is raised, and the set of missed groups
requests an abort with cause MISS one cycle later. A group whose abort starts
in that cycle is disarmed by the abort and not counted as a miss. The miss
set needs no epoch, because an armed deadline always belongs to the group's
current epoch.

When several sources write one group's deadline in one cycle, an abort's
first cycle disarms over everything, then a miss disarms, then an arm
(``GRP_CMD`` ARM over ``rearm`` over detect) sets the deadline, and a
``done`` or DISARM applies only when nothing else does.

6 Abort sequence
================

6.1 Requests
------------

Requests come from the controller, the completion arbiter (BOUNDS), the DMA
unit, the watchdog (MISS, a set of groups) and ``GRP_CMD`` (SW). The
controller's request is registered at the input of the unit and is
presented to these rules one cycle after the controller sends it. Every
cycle count of this section and of section 3.2 counts from the cycle in
which a request is presented. The
controller sends the epoch of the requesting context's own group. A
controller request with cause SW (the ``abort`` instruction) may name another
group, so it is taken with the named group's current epoch and is never
stale. A request is dropped when its epoch differs from the group's current
epoch, or when the group is pending or in the running sequence. Requests that
are taken set the group's bit in a pending set of 32 bits, with the cause of
the first source in the order just given.

6.2 Steps
---------

A sequence starts when no sequence runs and the pending set is not empty. It
takes the whole set G and clears it, so requests taken from then on wait for
the next sequence. The sequence takes these cycles, counted from the cycle
after the first request of G is taken (cycle 0).

.. list-table:: Abort sequence
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - The pending set is taken as G.
   * - 1 (first)
     - Every group of G is disarmed and its epoch advanced. ``o_kill`` is
       asserted with the set G and the contexts of G are parked
       (``o_sched.park``). A parked context is not READY and ignores leaves,
       runs and ``CTX_CTRL`` commands.
   * - 2 and later
     - Wait until every bit of ``i_kill_ack`` is set.
   * - n
     - Restart step (``o_abort_trace.restart_valid``). Every context of G
       that is not IDLE is set to WAITING with wait mask ``CTX_WAKE``, its
       pending events and outstanding counts are cleared, and
       ``HALT_PENDING`` and ``STEP`` are cleared. ``GRP_ABORTS`` of each
       group is incremented and its cause recorded. Kill and park are still
       asserted.
   * - n + 1
     - ``restart`` pulses for those contexts, which are now WAITING. Kill and
       park drop, ``o_rearm_valid`` pulses with the set G, and the ABORT
       interrupt status bit is raised.
   * - n + 2
     - The pending set may be taken by the next sequence.

A context of G that is IDLE stays IDLE. A HALTED context of G is restarted
like the others.

6.3 Kill acknowledge
--------------------

Every unit and ak_mem drives its ``i_kill_ack`` bit high while it sees kill
and has finished dropping the work of the groups in the set. The bit may be
combinational or one register behind kill, but no later. The acknowledge is
not looked at in the first cycle of kill, and kill is low for at least two
cycles between two sequences, so an acknowledge of one sequence is never
taken for the next. The sequencer has no time-out. Each unit states its
bound in its own document and asserts it. The following table gives the
bounds, counted from the first kill cycle, as the package constants
``KILL_UNIT_MAX`` and ``KILL_ACK_MAX`` set them.

.. list-table:: Kill acknowledge bounds
   :header-rows: 1

   * - Acknowledge
     - Bound (cycles)
     - Stated in
   * - ak_cmac
     - 2
     - ak_cmac.rst, section on abort
   * - Every other unit
     - at most ``KILL_UNIT_MAX`` = 8, drop pulse of a stopped job included
     - its own document
   * - ak_mem
     - 20 (``MEM_ACK_MAX``), at most ``KILL_ACK_MAX`` = 24
     - ak_mem.rst, section on abort
   * - Unit not built
     - 0, its bit is tied to ``o_kill.valid``
     - ak_top.rst

ak_sched_abort asserts that kill lasts at most ``KILL_ACK_MAX`` + 2 cycles
and that every accepted request reaches its restart step within
2 ``KILL_ACK_MAX`` + 7 cycles.

6.4 Release time
----------------

With every acknowledge arriving one cycle after kill, the restart step comes
4 cycles, and the ``restart`` pulse and the capture re-arm 5 cycles, after the
cycle in which the request is presented. Let W be the number of cycles that
the sequence waits for its acknowledges, at most ``KILL_ACK_MAX``. A sequence
then lasts W + 4 cycles from its first cycle to the cycle in which the next
one can take the pending set. The longest wait is that of a request taken in
the cycle in which another sequence takes its set: it waits W + 4 cycles for
that sequence and 1 + W + 2 cycles in its own, so its contexts are restarted
2W + 7 cycles after the request. With W at most 24 that is 55 cycles, and
56 from the cycle in which the controller sends a request, inside the
64-cycle target, and it does not grow with the number of groups that fail
together.

The scheduler testbench checks the 4 and 5 cycles with immediate
acknowledges, measures every release against the target with acknowledges
delayed by up to 20 cycles, and in ``all`` aborts 26 groups in one sequence
(24 deadlines missing in one cycle, with controller and DMA requests in the
same cycle) with acknowledges at the bound and two more requests arriving
during that sequence (``make test TESTS='sched_abort*'``). A separate test
(``make test TESTS=review_sched_worst_release``) sends a controller request
in the cycle in which a DMA request is taken, so that it is presented as the
DMA request's sequence starts. Every acknowledge comes at ``KILL_ACK_MAX``,
and the test fails unless the release takes exactly the 56 cycles above. The
following table gives the longest release that each test prints.

.. list-table:: Abort release in the scheduler tests
   :header-rows: 1

   * - Test
     - Acknowledges
     - Longest release
   * - ``sched_abort_seed_amber``, ``sched_abort_seed_birch``
     - Delayed by up to 20 cycles
     - 49 and 36 cycles
   * - ``sched_abort_all_groups_seed_amber``,
       ``sched_abort_all_groups_seed_birch``
     - At the bound, 26 groups in one sequence
     - 48 and 47 cycles
   * - ``review_sched_worst_release``
     - At ``KILL_ACK_MAX``, request presented as another sequence starts
     - 56 cycles from the controller's request

7 Reset and registers
=====================

During reset, and in the cycle in which reset is sampled low, ``o_cpl_ready``,
``o_cpl_valid``, ``o_kill``, ``o_rearm_valid``, ``restart`` and the register
port's ``ready`` and ``rvalid`` are low, so no transfer is taken or completed.
Every context is IDLE, every group unarmed with epoch zero, and the time is
zero after reset.

The context, group and timer registers are listed in the register map. The
register port is always ready outside reset and answers every request in the
next cycle. A partial-strobe write is answered with an error and has no
effect.

8 Verification
==============

The unit testbench (``dv/unit/sched``) drives ak_sched alone, with a
behavioural stand-in for the controller, completion queues per unit and kill
acknowledges that arrive after a random number of cycles. Every test has a
cycle watchdog. The tests are listed in ``dv/tests/lists/sched.list`` and run
with ``make test TESTS='sched_*'``. The table lists what each test checks.

.. list-table:: Scheduler tests
   :header-rows: 1

   * - Test
     - Checks
   * - ``pick``
     - ``pick1``, ``pick2`` and ``run_first`` against a reference order that
       ranks by remaining time to the deadline, with random deadlines on both
       sides of the 2^32 wrap, random classes, priorities, bindings and READY
       sets, equal deadlines, and yields of the running context
   * - ``wait``
     - wait and post from every event source, a post and a clear in one
       cycle, ``vwait`` on two units with a stale-epoch completion, DMA
       completion, RETRY, timers one-shot and periodic
   * - ``abort``
     - the 4 and 5-cycle restart and re-arm with prompt acknowledges, the
       release time against 64 cycles with delayed acknowledges, stale and
       duplicate requests, an abort of another group by the ``abort``
       instruction, two groups in one sequence, an abort by a bounds completion,
       random request bursts, choices and ``run_first`` two cycles after a
       request, a context moved into a group being aborted. In every test
       a monitor checks that no choice names a parked context.
   * - ``miss``
     - ``done`` slack, a missed deadline with its count, cause and release,
       the detect arm
   * - ``slack``
     - register reads in every cycle from a record to five cycles after it:
       ``GRP_MIN_SLACK`` after a ``done`` (new minimum from the third cycle,
       unchanged by a larger slack or by a ``done`` of another group, zero
       slack), ``ARMED`` after a ``done`` and a ``rearm``, and ``GRP_ABS``
       after a ``rearm`` and a detect (from the second cycle)
   * - ``all``
     - 24 deadlines missing in one cycle beside controller and DMA
       requests, all 26 groups in one sequence, two requests during it in the
       next sequence, a repeated request ignored, every release within 64
       cycles with acknowledges at the bound
   * - ``debug``
     - cycle counters, halt of a running and of a READY context, single step,
       resume, a fault leave with its interrupt and fault record
   * - ``resume``
     - RESUME withdrawing a pending halt, RESUME in the cycle of the halt
       leave (READY, no DEBUG), HALT and RESUME in one write to a READY and to
       a RUNNING context, STEP keeping a pending halt
   * - ``boundary``
     - a run and a leave shown in the next cycle, ``HALT`` and ``HALT`` with
       ``RESUME`` written in the cycle of a run (RUNNING, pending halt as
       written, no DEBUG), DEBUG for the halt of a READY context, FAULT for a
       fault leave, first kill cycle 3 cycles after a controller request and
       2 after a DMA request
   * - ``corner``
     - ``CTX_CTRL`` written with HALT and STEP, HALT and RESUME, HALT, STEP,
       RESUME, START, START with HALT and STEP, and HALT with RESUME and STEP,
       from two cycles before to two cycles after a leave of every
       kind and a breakpoint, with a halt pending or the step bit set before,
       alone and beside the run of another context, to either context,
       against the cycle-by-cycle reference of ``traffic``, and the same
       writes in each of the first 10 cycles of an abort of the running
       context's group (no effect up to the restart step)
   * - ``regs``
     - register errors and a partial-strobe write without effect
   * - ``reset``
     - reset during an abort with completions pending, handshake outputs low
       in the cycle reset is sampled, no completion or register access taken
       in reset, an access in the first cycle after reset, reset values
   * - ``traffic``
     - random leaves, runs, issues, completions, posts and run control
       against a cycle-by-cycle reference of the context rules, with a reset
       in the middle (two cycles, or ``+reset_cycles`` and, driven just after
       the rising edge, ``+reset_at_edge``)
   * - ``chaos``
     - random traffic with aborts from the controller and the DMA port:
       outstanding counts under the epoch rule, parked contexts, the state
       after each restart, no forwarded completion of an old epoch, release
       time

The ``_random_init`` variants start the unit from a random register state.

The controller's paths into the context states, the pending abort set and
its causes and ``doomed_r`` end at the input registers of sections 3.1 and 6.1.
The whole design at the period (``make synth``, then ``make timing``) has four
scheduler endpoints under the 278 ps margin. Three run from ``u_group.done_r``
into ``done_slack_r`` with 181.3 ps, and one from ``u_group.det_time_r`` into
``abs_r`` with 272.9 ps. The unit alone with the margin (``tools/synth.sh
rtl/sched/ak_sched.f ak_sched 278``, then ``tools/timing.sh ak_sched 278
build/infra/synth_margin/ak_sched.v``) meets with 284.0 ps and has no endpoint
under the margin.

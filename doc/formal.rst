.. ============================================================================
.. formal.rst : formal proofs of bank ownership and scheduler progress
.. ============================================================================

==============================================
Formal Proofs of Ownership and Scheduling
==============================================

1 Design
========

The proofs run on the unchanged RTL at the sizes that the requirements name
for them: two contexts and four banks. The sizes of the RTL come from the
shared package, so ``make formal`` writes a copy of it in
``build/formal/ak_pkg.sv`` in which only the size constants are changed, and
reads every proof with that copy. The changed constants are listed below.
Every other constant, the ports, the tickets and the epochs among them, keeps
its value.

.. list-table:: Package sizes of the proofs
   :header-rows: 1

   * - Constant
     - Design
     - Proofs
   * - ``NUM_CTX``, ``CTX_W``
     - 8, 3
     - 2, 1
   * - ``NUM_GROUP``, ``GROUP_W``
     - 32, 5
     - 4, 2
   * - ``NUM_BANK``, ``BANK_W``
     - 16, 4
     - 4, 2

Each proof instantiates its unit in a harness in ``formal/`` whose inputs name
only the units and ports in the proof and tie every other one idle.
Ownership is proved on ak_mem with its bank datapaths and crossbar cut
(``ak_fv_mem.sv``), so the bank RAM contents are not part of the proof.
Scheduler progress is proved in three harnesses: ak_sched (``ak_fv_sched.sv``),
its pick stage alone (``ak_fv_pick.sv``) and its abort sequencer alone
(``ak_fv_abort.sv``). The run control of ak_sched is proved in a fourth
(``ak_fv_runctl.sv``), whose properties read only the ports of the unit. A harness holds the environment assumptions, a small
shadow model written from the specification, and the properties. Properties
are immediate assertions, the form that the proof tool reads. Each is repeated
as a concurrent assertion in the same harness, and a random testbench runs the
repeats in the simulator at the full sizes of the design (section 6).

The proofs use Yosys with its SystemVerilog frontend under SymbiYosys. Each
proof reads its design with ``formal/<proof>.ys`` and runs the tasks of
``formal/<proof>.sby``, each task keeping a group of the properties. The
engines are abc pdr and k-induction (smtbmc with Yices or Bitwuzla), and
every proof task is a full proof. The only bounded task is the cover task
``runctl.reach`` (section 3.4), which shows within 12 cycles that every case
of the run control properties can occur. The RTL is read with
``SYNTHESIS`` defined, so the units' own concurrent assertions are left to
simulation.

The proof sizes are listed below.

.. list-table:: Proof sizes
   :header-rows: 1

   * - Proof
     - Unit
     - In the proof
     - Tied idle or cut
   * - ``mem_own``
     - ak_mem
     - Banks 0 to 3, groups 0 to 3, both capture channels, all five sample
       ports, units CMAC0 and DMA (ports CMAC0_A, CMAC0_B, CMAC0_D, DMA_TO,
       DMA_FROM), controller and APB scalar ports, BANK_CTRL writes
     - The other units and ports, stream data. The bank datapaths
       (``ak_mem_bank`` with its generator and RAMs) and the crossbar are
       cut, so their outputs (scalar grant, read valid, idle) take any value
       in any cycle
   * - ``sched``, ``sched_abort``, ``sched_pick``
     - ak_sched
     - Contexts 0 and 1, groups 0 and 1, controller leave and run records,
       software posts, re-arm, detects on one channel, controller and DMA
       abort requests, register writes to CTX_CTRL, CTX_GROUP, CTX_WAKE,
       GRP_SCHED, GRP_DEADLINE and GRP_CMD of those contexts and groups,
       all seven kill acknowledges
     - Groups 2 and 3, completions, bank events, timers, fault records
   * - ``runctl``
     - ak_sched
     - Contexts 0 and 1 in group 0, controller leave (every kind, with
       ``bp_hit``), run and post records, CTX_CTRL writes and CTX_STATUS
       reads of both contexts, ``abort`` instructions naming group 0 or 1,
       all seven kill acknowledges
     - Groups 2 and 3, completions, detects, re-arm, bank events, timers,
       DMA requests, fault records, every other register
   * - ``pick``
     - ak_sched_pick
     - Contexts 0 and 1 bound to groups 0 and 1, READY and RUNNING vectors,
       and the armed flag, deadline, period class and priority of both groups,
       all free in every cycle
     - Groups 2 and 3
   * - ``abort``
     - ak_sched_abort
     - Requests of all five sources for groups 0 and 1 with any epoch, the
       epochs of both groups, all seven kill acknowledges
     - Groups 2 and 3

2 Ownership proof
=================

2.1 Environment
---------------

The controller, the units and the sequencer obey the contracts that the
interface specification places on them. The proof assumes the following
and nothing else about the inputs.

.. list-table:: Assumptions of ``mem_own``
   :header-rows: 1

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - Job issue
     - Every named bank has the issuing group as final owner and fewer than
       four tickets, no bank is named twice, and a fast job names only quiet
       banks. Issues of the group being killed are unconstrained
   * - Ownership operation
     - Not in the cycle of a job issue. Claim needs final owner FREE, give and
       release need the issuing group as final owner, and the bank has fewer
       than four tickets. Operations of the group being killed are
       unconstrained
   * - Load and drop
     - Never both on one port in one cycle. Otherwise free, including loads
       and drops that name no ticket
   * - Kill
     - One or more of groups 0 to 3, because the abort sequencer kills
       every group of its pending set in one sequence. The set is held while
       high. Falls only after ``o_kill_ack`` has been seen, and stays low for
       two cycles after it falls. ak_mem acts on the kill one cycle after it
       rises and until one cycle after it falls, and the shadow model follows
       that timing
   * - Ring hand-over
     - Only while the channel has its banks back (``o_chan_home``)
   * - Capture, scalar, BANK_CTRL
     - Free

2.2 Properties
--------------

The shadow model numbers the tickets of each bank as they are issued and
keeps, for each outstanding ticket, its kind, group, target, port, whether
its job was started, and the marks that the first kill cycle gives it. The
properties of the ownership proof are listed below, for each of banks 0 to 3.

.. list-table:: Properties of ``mem_own``
   :header-rows: 1

   * - Property
     - Statement
   * - ``p_owner_kind``, ``p_home_kind``
     - Owner and final owner are FREE, a group or a channel. The home is FREE
       or a channel
   * - ``p_quiet_final``
     - With no ticket outstanding and no return pending, the owner is the
       final owner
   * - ``p_ticket_next``
     - ``ticket_next`` counts exactly the issued tickets
   * - ``p_ticket_bound``
     - At most four tickets are outstanding
   * - ``p_shadow_*``
     - Every outstanding ticket of the unit has the kind, group, target,
       port and marks of the shadow ticket in the same slot, so no ticket is
       lost, duplicated or altered
   * - ``p_serve_step``
     - ``ticket_serve`` holds or advances by one
   * - ``p_serve_order``
     - The serving count passes a ticket only when it is an ownership
       operation, a started job whose port is dropped in that cycle, or a
       job never started that is void or has no port
   * - ``p_progress``
     - The serving ticket is served within two cycles once no unit holds it:
       an ownership operation, a job that will not start (void or without a
       port), or a started job whose port has dropped. The second cycle is
       taken only by an owed return ahead of it, and a unit that loads the
       ticket in that cycle holds it again
   * - ``p_op_effect``
     - A served claim leaves the claiming group as owner, a give the
       receiver, a release the home, and a claim or give toward a killed
       group the home
   * - ``p_conn_job``
     - A bank is connected only for the started, not void job of the ticket
       being served
   * - ``p_conn_owner``
     - A connected bank is owned by the group of the connected job
   * - ``p_scalar_owner``
     - A controller access reaches the bank only while the requesting group
       owns it
   * - ``p_capture_home``
     - A capture write reaches a sub-bank only from a sample port whose
       channel is the bank's home
   * - ``p_kill_ack``
     - When ``o_kill_ack`` is high, no killed group owned a bank in the
       cycle before
   * - ``p_kill_done``
     - After the kill falls, a bank is owned by a group of the kill only if
       a BANK event has handed it to that group since the kill began

Exclusive ownership is the conjunction of ``p_owner_kind``, ``p_conn_job``,
``p_conn_owner``, ``p_scalar_owner`` and ``p_capture_home``: a bank has one
owner tag, and the stream, scalar and capture agents that reach it act for
that owner. Ticket order is ``p_ticket_*``, ``p_shadow_*`` and
``p_serve_*``, and ticket progress is ``p_progress``. A job ticket waits at
the head only for its own unit, which loads it when it starts the job and
drops it when the job ends. The time a unit takes for a job is the unit's own
bound (interface specification, section 8), so ``p_progress`` bounds
everything that ak_mem adds to it.

2.3 Strengthening invariants
----------------------------

The properties above are not inductive on their own, because the induction
step starts from any state that satisfies them, including states in which
the harness and the unit disagree or the tickets contradict the owner tags.
The harness therefore asserts the invariants below. They are proved with the
properties in the same task, so none of them is assumed. The one that carries
the argument is ``p_inv_final``: replaying the outstanding tickets from the
current owner gives the final owner.

.. list-table:: Invariants of ``mem_own``
   :header-rows: 1

   * - Invariant
     - Statement
   * - ``p_link_kill``, ``p_link_ctl``, ``p_link_idle``,
       ``p_link_scalar``, ``p_link_capture``
     - The harness copies of the registered kill, load and drop, scalar
       request and capture write equal the unit's own registers. Ports out of
       the proof never load or drop. No acknowledge is seen or registered in
       the first kill cycle
   * - ``p_inv_free``, ``p_inv_chan``
     - A FREE owner, final owner or home has id 0. A channel owner or final
       owner is the bank's home
   * - ``p_inv_final``
     - Replaying the outstanding tickets from the owner (an operation sets
       the owner it serves to, a to-home mark or a release the home, an owed
       return the home at its ticket if the owner has not moved since the
       kill) ends at the final owner
   * - ``p_inv_jobs``
     - In that replay, every job that is not void meets its own group as
       owner
   * - ``p_inv_slots``
     - Only the serving ticket can be started, and only if it has a port.
       Operations carry no port, start or void mark, and jobs no to-home
       mark. The shadow port numbers are the five ports of the proof. While
       a kill is past its first cycle, the killed groups' jobs are void and
       their claims and the gives toward them are marked to go home. Ahead of an
       owed return whose owner has not moved, the owner's jobs are void
   * - ``p_inv_ret``, ``p_inv_ret_kill``, ``p_inv_ret_head``
     - An owed return lies between the serving and the next ticket. If the
       owner has not moved since, the owner is a killed group and the kill
       is still up. A return at the serving ticket has no started job there
   * - ``p_inv_kill``, ``p_inv_acked``
     - While a kill is past its first cycle, no killed group is a final
       owner unless it holds the bank with no ticket (a ring hand-over), and
       no bank is connected for one. Once an acknowledge has been seen or
       registered, no return of the kill is still to act and a killed group
       owns only banks handed to it since the kill began
   * - ``p_inv_conn``
     - A connected bank's port is the port of its serving ticket, and no
       return is owed at that ticket

2.4 What is left out
--------------------

Data is not proved. The stream datapath, the generators and the RAMs are cut,
so the proof shows which connections and accesses are made, not what they
carry. The ownership of the DMA to-bank port with several banks and the
uniqueness of a port's bank are left to the unit's own assertions. That a
void ticket is eventually skipped and that the acknowledge eventually rises
follow from ``p_progress`` and the units' drop bounds but are not proved as
liveness properties. The latency of a kill is measured by the unit
testbench. The environment lets the ring be handed over to the group under
kill, which the front end does not do, so the proof also covers that case.

3 Scheduler proof
=================

3.1 Environment
---------------

The assumptions of the scheduler proofs are listed below.

.. list-table:: Assumptions of the scheduler proofs
   :header-rows: 1

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - Run record
     - Names a READY context, and only while no context is RUNNING
   * - Kill acknowledges
     - Every acknowledge is high from the 20th cycle of a kill on
       (``ACK_MAX``, the bound of ak_mem, which waits for the other units)
   * - READY, RUNNING, keys (``pick``)
     - At most one context RUNNING. Everything else free
   * - Everything else
     - Free within the contexts and groups of the proof

3.2 Properties
--------------

A context counts as a candidate when it is READY, not parked, and its group
has no abort request accepted or queued (ak_sched document, section 3.2). The
picks are registered, so a pick answers the candidates of the cycle before
and the group keys (armed, absolute deadline, period class, priority) of three
cycles before. The properties are listed below.

.. list-table:: Properties of the scheduler proofs
   :header-rows: 1

   * - Property
     - Statement
   * - ``p_pick_some`` (``sched_pick``, ``pick``)
     - A pick is valid exactly when a context was a candidate in the cycle
       before and is not parked now, so a READY context is named within one
       cycle and the controller never idles with one
   * - ``p_pick_ready`` (``sched_pick``, ``pick``)
     - pick1 names a context that was a candidate
   * - ``p_pick_second``, ``p_pick2_other`` (``sched_pick``, ``pick``)
     - pick2 is valid only when both contexts were candidates, and names the
       other one
   * - ``p_pick_other`` (``sched_pick``)
     - A pick that the controller can take (its context READY in the current
       cycle) never names the RUNNING context, so a yield never hands the
       controller back to the yielding context through a pick
   * - ``p_pick_order`` (``pick``)
     - With both READY, pick1 ranks first by earliest deadline (modulo 2^32,
       unarmed groups last), then lower period class, then higher priority,
       then lower context number
   * - ``p_run_first`` (``pick``)
     - ``run_first`` is set exactly when the RUNNING context ranks ahead of
       the other context or the other is not READY
   * - ``p_parked`` (``sched``)
     - A parked context is named by neither pick
   * - ``p_abort_bound`` (``sched_abort``)
     - An accepted abort request reaches its restart step within 64 cycles

Deadlines exactly 2^31 apart make ``(a - b)`` negative both ways, so the rule
of the specification ranks each context ahead of the other. The design orders
the pair once, context 0 against context 1, and the proof takes the same
order. ``p_pick_order`` of ``ak_fv_sched.sv`` is run in simulation only,
because the 32-bit deadline compare behind three pipeline registers is slow
for pdr. The same order is proved on the pick stage alone.

A context that yields competes as if READY and is named two cycles later if
it ranks first, which ``p_pick_some`` and ``p_pick_order`` cover. Under
earliest deadline first, a context that always ranks behind another READY
context is never picked, so freedom from starvation is not a property of the
design and is not claimed.

3.3 What is left out
--------------------

The watchdog, the completion path, timers, halt and step are in the proof
only as far as they feed the properties. The DR-03 masking of a stale pick
is done by the controller and is not in this proof. The abort sequencer's
steps other than restart and re-arm (disarm, epoch) are left to the unit
tests.

3.4 Run control
---------------

The run control proof holds ak_sched to the order in which a leave and a
``CTX_CTRL`` write of the same cycle act (ak_sched document, section 3.1, and
the register map, section 3). The leave applies first and the commands follow
in the order of their bits, each on the state that the one before left. A
write of HALT with RESUME or STEP in the cycle of a yield or a wait therefore
halts the context that the leave made READY or WAITING and makes it READY
again, and a HALT alone leaves it HALTED.

The harness keeps the controller's own view of the context it issues from,
set by a run record and cleared by a leave or by the park of that context.
The assumptions are the controller contract and the acknowledge bound.

.. list-table:: Assumptions of ``runctl``
   :header-rows: 1

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - Leave record
     - Names the context that the controller runs, never a parked one.
       ``bp_hit`` only with ``LV_HALT``
   * - Run record
     - Names a context shown READY and not parked, while the controller runs
       none or in the cycle of a leave of the other context
   * - Kill acknowledges
     - Every acknowledge is high from the 20th cycle of a kill on
   * - Register port, posts, ``abort``
     - Free. CTX_CTRL takes any of its 16 values

The case of ``p_leave_*`` is the cycle in which the controller leaves context
c while it is RUNNING with no halt pending, no step and no park, with a leave
of kind ``LV_YIELD``, ``LV_WAIT``, ``LV_VWAIT`` or ``LV_RETRY`` and no
``bp_hit``, and CTX_CTRL of c is written. Everything is observed at the ports:
``ready``, ``step``, ``halt_req`` and ``park`` of ``o_sched`` in the next
cycle, and a CTX_STATUS read in the next cycle, answered one cycle after it,
when c is neither written, run nor parked in the cycle of the read. The
properties are listed below with their tasks.

.. list-table:: Properties of ``runctl``
   :header-rows: 1

   * - Property
     - Statement
   * - ``p_leave_halt_go`` (``leave``)
     - HALT with RESUME or STEP: c is READY (or parked), with no halt pending
       and with ``step`` set exactly when STEP is written without RESUME
   * - ``p_leave_halt_go_status`` (``leave``)
     - The same through CTX_STATUS: STATE READY, HALT_PENDING clear, STEP as
       above
   * - ``p_leave_halt_stop``, ``p_leave_halt_stop_status`` (``leave``)
     - HALT without RESUME and STEP: c is not READY, and CTX_STATUS shows
       STATE HALTED with STEP clear
   * - ``p_run_halt``, ``p_run_resume`` (``leave``)
     - With no leave of c in the cycle, HALT without RESUME to a RUNNING c
       sets ``halt_req`` in the next cycle, and RESUME without HALT clears a
       set one. c stays out of ``ready`` in both
   * - ``p_leave_ignored`` (``leave``)
     - RESUME or STEP, without START, in the cycle of a leave that halts for
       a step, a breakpoint or an ``ebreak``: c is not READY
   * - ``p_leave_withdrawn`` (``leave``)
     - RESUME alone in the cycle of an ``LV_YIELD`` or ``LV_HALT`` leave
       taken for a pending halt (no step, no ``bp_hit``): c is READY (or
       parked) with no halt pending
   * - ``p_resume_then_step`` (``order``)
     - HALT, RESUME and STEP together: ``step`` is clear, because STEP finds
       the context READY after RESUME and is ignored
   * - ``p_halting_none`` (``halting``)
     - Any write in the cycle of a non-fault leave that halts the context
       (halt pending, step, breakpoint or ``ebreak``), except one with RESUME
       at a leave taken for a pending halt: c is not READY
   * - ``p_halting_step`` (``halting``)
     - STEP without RESUME and START at a leave taken for a pending halt: c
       is not READY and ``step`` stays clear
   * - ``p_halting_start`` (``halting``)
     - START alone at any halting leave: c is not READY and ``restart`` does
       not pulse

The task ``reach`` runs in cover mode (smtbmc with Yices, depth 12) and
reaches, for both contexts, each case above and the status reads behind
them, so that no property holds only because its case cannot occur.

The harness ties the fault records to zero, so a fault leave is covered only
as a leave kind. The outcome of a write in the cycle of an abort's restart
step, of HALT with RESUME at a leave taken for a pending halt, and the state
of HALT_PENDING and STEP after a fault leave are not stated in the
specification and are not proved. The DEBUG and FAULT pulses of
``o_irq_set`` are left to the unit tests.

4 Abort release time
====================

The 64-cycle release of an accepted abort request is proved on ak_sched_abort
alone as three stage bounds, each an unbounded proof, and once more as a whole.
The only assumption is that every kill acknowledge is high from
``KILL_ACK_MAX`` cycles after the first kill cycle (24, the bound of the
package) until kill falls. The counts below are in cycles. Cycle 0 of a
request is the cycle in which it is accepted (``o_accepted``).

.. list-table:: Stages of an abort sequence
   :header-rows: 1

   * - Stage
     - Properties
     - Bound
   * - Kill: first kill cycle to last kill cycle
     - ``p_kill_first``, ``p_kill_wait``, ``p_kill_len``
     - Kill lasts at most ``KILL_ACK_MAX`` + 2 = 26 cycles
   * - Restart: all acknowledges seen to restart step, restart step to
       restart pulse and re-arm, re-arm to free sequencer
     - ``p_restart_ack``, ``p_restart_kill``, ``p_rearm_next``,
       ``p_rearm_idle``
     - The restart step is the cycle after the acknowledges are all seen and
       the last kill cycle. Re-arm is 1 cycle after it, and the sequencer
       is free 1 cycle after that
   * - Queue: acceptance to first kill cycle of the own sequence
     - ``p_take_idle``, ``p_owed``, ``p_queue_idle``, ``p_queue_kill``,
       ``p_queue_rearm``
     - A pending group with the sequencer free is in the next sequence's
       first cycle. Otherwise it waits for the sequence in progress, so its
       first kill cycle is at most 26 + 3 = 29 cycles after acceptance

The stages add up as follows. The worst case is a request accepted in the
cycle in which another sequence takes the pending set. The other sequence's
kill runs in cycles 1 to at most 26, its re-arm is at most in cycle 27, the
sequencer is free in cycle 28 and takes the request, and the request's own
first kill cycle is at most cycle 29 (queue stage). Its own kill then lasts
at most 26 cycles (kill stage), with the restart step in the last of them, at
most cycle 54, and the restart pulse and re-arm in the cycle after, at most
cycle 55 (restart stage). The release is therefore at most
2 ``KILL_ACK_MAX`` + 7 = 55 cycles, inside 64. ``p_release_seq``,
``p_release_bound`` (55) and ``p_abort_bound`` (64) prove the sum directly in
the task ``abort_release``.

The proof ``sched_abort`` proves the 64-cycle bound once more inside
ak_sched, with the acknowledge bound of 20 cycles of section 3.1.

5 Results
=========

``make formal`` runs every task of every proof in ``formal/`` as a process of
its own, at most eight side by side (``FORMAL_JOBS``), each stopped after
``FORMAL_TIMEOUT`` = 170 seconds so that it stays inside the 180-second limit
of the test runner. The design of each proof is read once and shared by its
tasks. The target fails on any task that does not end in PASS, so a failed or
undecided property or a task stopped at the limit is a failure.
``make formal FORMAL_PROOFS=<proof>`` runs the tasks of one proof and
``make formal-task PROOF=<proof> TASK=<task>`` runs one task. Every task is
also a line of ``dv/tests/lists/formal.list`` (``formal_<proof>_<task>``), so
``make test`` runs the proofs in CI, each line failing unless its task ends
in PASS.

The results below were taken on this RTL on the shared 8-core machine. The
run time is the wall-clock time of the task, with the read of the design
where the task read it. The first figure is from ``make formal
FORMAL_JOBS=2`` at a load average of about 14 from other work, the second
from the ``formal_*`` lines of ``make test`` in a CI run (``.ci/run``, eight
jobs).

.. list-table:: Proof results
   :header-rows: 1

   * - Proof task
     - Properties
     - Engine
     - Result
     - Run time, s
   * - ``pick.order``
     - ``p_pick_*``, ``p_run_first``
     - k-induction (Yices), depth 6
     - Proved
     - 1 and 0.6
   * - ``abort.kill``
     - ``p_kill_*``, ``p_restart_*``, ``p_rearm_*``
     - abc pdr
     - Proved
     - 1 and 0.6
   * - ``abort.queue``
     - ``p_take_idle``, ``p_owed``, ``p_queue_*``
     - abc pdr
     - Proved
     - 1 and 1.1
   * - ``abort.release``
     - ``p_release_*``, ``p_abort_bound``
     - abc pdr
     - Proved
     - 5 and 4.6
   * - ``sched.parked``
     - ``p_parked``
     - abc pdr
     - Proved
     - 2 and 2.6
   * - ``sched_abort.bound``
     - ``p_abort_bound`` in ak_sched
     - abc pdr
     - Proved
     - 8 and 10.1
   * - ``sched_pick.progress``
     - ``p_pick_some``, ``p_pick_ready``, ``p_pick_second``,
       ``p_pick_other``
     - abc pdr
     - Proved
     - 3 and 2.6
   * - ``runctl.leave``
     - ``p_leave_*``, ``p_run_*``
     - abc pdr
     - Proved
     - 2 and 2.1
   * - ``runctl.order``
     - ``p_resume_then_step``
     - abc pdr
     - Proved
     - 1 and 2.1
   * - ``runctl.halting``
     - ``p_halting_*``
     - abc pdr
     - Proved
     - 1 and 2.1
   * - ``runctl.reach``
     - ``c_*``, 22 cover statements
     - smtbmc (Yices), cover, depth 12
     - Every statement reached
     - 2 and 3.6
   * - ``mem_own.bank0`` to ``mem_own.bank3``
     - Every property and invariant of section 2 for one bank, with the
       links
     - k-induction (Bitwuzla), depth 2
     - Proved
     - 9 and 12.1 for bank 0, 6 and 6.1 to 7.1 for the others

``make formal`` proved every task in 30 s of wall clock with two jobs, and
all 15 ``formal_*`` lines passed in the CI run. A task stopped at the
170-second limit fails, so on a heavily loaded machine a proof line can fail
on time alone (known issue ``formal_ci_time``).

The run control proofs reject known faults. With the registered leave
applied after a command of the same cycle, ``runctl.leave`` fails: HALT with
STEP written in the cycle of a yield leaves the context HALTED with its step
lost, and HALT with RESUME in the cycle of a wait leaves it WAITING.
``runctl.order`` fails on a scheduler that steps a context written RESUME
and STEP together.

The ownership proof rejects a known fault. With the owner
check of the abort return removed from a copy of ak_mem_own, before its
per-bank logic moved to ak_mem_own_bank (the earlier rule that
``RETURN_CHECK`` restores in the protocol model), ``mem_own.bank0``
fails: its induction step fails on ``p_inv_final`` and ``p_quiet_final``, and
the task ends undecided, which ``make formal`` counts as a failure.

At the earlier sizes of the design (eight contexts, 32 groups, 16 banks) the
scheduler proofs took 5 minutes each and the ownership proofs stayed
undecided after 10 minutes. The ownership proofs with abc pdr at the proof
sizes, without the invariants of section 2.3, left ``p_serve_order``,
``p_conn_*``, ``p_quiet_final`` and ``p_progress`` undecided after 10
minutes, and k-induction without them fails its step from unreachable
states. Yices took over 5 minutes for the induction step of one bank, which
Bitwuzla decides in about 20 seconds.

6 Simulation repeats
====================

Each property and each invariant of section 2.3 is also written as a
concurrent assertion (``s_*`` in the harness, ``s_progress`` for
``p_progress``). The environment assumptions are concurrent assumptions there,
which the simulator checks against the testbench. The testbenches in
``formal/`` drive random legal traffic for 20,000 cycles, with the units' own
assertions also enabled, and stop on a cycle watchdog. The tests are in
``dv/tests/lists/formal.list`` and are listed below.

.. list-table:: Simulation tests
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``fv_mem_sva_seed_*``
     - Jobs, ownership operations, loads and drops by the serving tickets,
       kills, ring bind, hand-over and unbind, BANK_CTRL writes, capture
       writes to bound banks, controller and APB scalar accesses
   * - ``fv_mem_sva_ring_apart_seed_*``
     - The same, with ring and BANK_CTRL changes never in an issue cycle (a
       testbench setting, no longer a proof)
   * - ``fv_mem_sva_random_init_seed_cedar``
     - As ``ring_apart``, from a random initial state of ak_mem
   * - ``fv_abort_sva_seed_*``
     - Requests of every source for both groups with current and stale
       epochs, watchdog misses, and acknowledges 0 to ``KILL_ACK_MAX``
       cycles into each kill, one in five at the bound
   * - ``fv_pick_sva_seed_*``
     - READY and RUNNING vectors, group moves, and deadlines equal, close,
       2^31 apart or random
   * - ``fv_sched_sva_seed_amber``
     - A controller that runs pick1 and leaves at random, context starts,
       group moves, group table writes, arms, detects, and abort requests
       with current and stale epochs, acknowledged 1 to 19 cycles into each
       kill
   * - ``fv_sched_sva_group_idle_seed_*``
     - The same, with CTX_GROUP written only while the context is IDLE or
       HALTED
   * - ``fv_sched_sva_random_init_seed_cedar``
     - As ``group_idle``, from a random initial state of ak_sched
   * - ``fv_runctl_sva_seed_*``
     - A controller that runs a READY context and leaves it with a random
       kind, breakpoints, CTX_CTRL writes of every value, half of them with
       HALT and most to the running context, CTX_STATUS reads, posts and
       ``abort`` instructions
   * - ``fv_runctl_sva_random_init_seed_cedar``
     - As ``fv_runctl_sva_seed_*``, from a random initial state of ak_sched
   * - ``fv_runctl_sva_strict_seed_amber``
     - The same, with the repeats of the ``order`` and ``halting`` tasks
       (``+order +halting``)
   * - ``fv_runctl_directed_seed_amber``
     - 1,648 directed cases on context 0 against a reference of the context
       rules: every CTX_CTRL value in the cycle before, of and after a leave of
       each kind and a breakpoint, from a context with no halt pending, with
       one and stepping, in the cycle before, of and after a run, in each of
       12 cycles from an ``abort`` of its group (RUNNING, READY and HALTED),
       and to a HALTED context. Each case ends with a CTX_STATUS read and a
       count of START restarts, and ``ready`` is compared in every cycle.
       Cases whose outcome the specification leaves open are run and
       counted, not checked. Each write in the cycle of a leave is also
       compared with the same write one cycle later (CTX_STATUS, DEBUG
       pulses and restarts), except where a halting leave ignores it
   * - ``fv_runctl_directed_strict_seed_amber``
     - The same, with STEP after RESUME and writes at a halting leave checked
       (``+order +halting``)

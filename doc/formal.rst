.. ============================================================================
.. formal.rst : formal proofs of bank ownership and scheduler progress
.. ============================================================================

==============================================
Formal Proofs of Ownership and Scheduling
==============================================

1 Design
========

The proofs run on the unchanged RTL at reduced size. The sizes of the RTL
come from the shared package, so each proof instantiates the unit in a harness
in ``formal/`` whose inputs name only the banks, groups, contexts, units and
ports in the proof and tie every other one idle. Ownership is proved on the
whole of ak_mem (``ak_fv_mem.sv``). Scheduler progress is proved in three
harnesses: ak_sched with two contexts (``ak_fv_sched.sv``), its pick stage
alone (``ak_fv_pick.sv``) and its abort sequencer alone
(``ak_fv_abort.sv``). A harness holds the environment assumptions, a small
shadow model written from the specification, and the properties. Properties are immediate
assertions, the form that the proof tool reads. Each is repeated as a
concurrent assertion in the same harness, and a random testbench runs the
repeats in the simulator (section 5).

The proofs use Yosys with its SystemVerilog frontend under SymbiYosys. Each
proof reads its design once (``formal/<proof>.ys``) and runs the tasks of
``formal/<proof>.sby`` on that netlist, each task keeping a group of the
properties. The engines are abc pdr and k-induction (smtbmc with Yices),
which give unbounded results. The one bounded task (``abort_bounded``) is
marked as such in section 4. The RTL is read with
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
     - Banks 4 to 15, the other units and ports, stream data. The bank
       datapaths (``ak_mem_bank`` with its generator and RAMs) and the
       crossbar are cut, so their outputs (scalar grant, read valid, idle)
       take any value in any cycle
   * - ``sched``
     - ak_sched
     - Contexts 0 and 1, groups 0 and 1, controller leave and run records,
       software posts, re-arm, detects on one channel, controller and DMA
       abort requests, register writes to CTX_CTRL, CTX_GROUP, CTX_WAKE,
       GRP_SCHED, GRP_DEADLINE and GRP_CMD of those contexts and groups,
       all seven kill acknowledges
     - Contexts 2 to 7, groups 2 to 31, completions, bank events, timers,
       fault records
   * - ``pick``
     - ak_sched_pick
     - Contexts 0 and 1 bound to groups 0 and 1, READY and RUNNING vectors,
       and the armed flag, deadline, period class and priority of both groups,
       all free in every cycle
     - Contexts 2 to 7, groups 2 to 31
   * - ``abort``
     - ak_sched_abort
     - Requests of all five sources for groups 0 and 1 with any epoch, the
       epochs of both groups, all seven kill acknowledges
     - Groups 2 to 31
   * - ``mem_apart``
     - ak_mem
     - As ``mem_own``, with ring and BANK_CTRL changes never in the cycle of
       a job or operation issue (``FV_RING_APART``)
     - As ``mem_own``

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
     - Group held while high. Falls only after ``o_kill_ack`` has been seen,
       and stays low for two cycles after it falls. ak_mem acts on the kill
       one cycle after it rises and until one cycle after it falls, and the
       shadow model follows that timing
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
   * - ``p_serve_step``
     - ``ticket_serve`` holds or advances by one
   * - ``p_serve_order``
     - The serving count passes a ticket only when it is an ownership
       operation, a started job whose port is dropped in that cycle, or a
       job never started that is void or has no port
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
     - When ``o_kill_ack`` is high, the killed group owned no bank in the
       cycle before
   * - ``p_kill_done``
     - After the kill falls, a bank is owned by the killed group only if a
       BANK event has handed it to that group since the kill began

2.3 What is left out
--------------------

Data is not proved. The stream datapath, the generators and the RAMs are cut,
so the proof shows which connections and accesses are made, not what they
carry. The ownership of the DMA to-bank port with several banks and the
uniqueness of a port's bank are left to the unit's own assertions. Progress
of the tickets (that a void ticket is eventually skipped, that the
acknowledge eventually rises) is not proved. The latency of a kill is
measured by the unit testbench.

3 Scheduler proof
=================

3.1 Environment
---------------

The assumptions of the scheduler proof are listed below.

.. list-table:: Assumptions of ``sched``
   :header-rows: 1

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - Run record
     - Names a READY context, and only while no context is RUNNING
   * - Kill acknowledges
     - Every acknowledge is high from the 20th cycle of a kill on (ACK_MAX).
       The ``abort`` proof makes the same assumption, and its harness also
       drives the watchdog's miss set of both groups freely
   * - READY, RUNNING, keys (``pick``)
     - At most one context RUNNING. Everything else free
   * - Everything else
     - Free within the contexts and groups of the proof

3.2 Properties
--------------

The properties of the scheduler proof are listed below. A context counts as
a candidate when it is READY, not parked, and its group has no abort request
accepted or queued (doc/units/ak_sched.rst 3.2). The picks are registered,
so a pick answers the candidates of the cycle before and the group keys
(armed, absolute deadline, period class, priority) of three cycles before.

.. list-table:: Properties of ``sched``
   :header-rows: 1

   * - Property
     - Statement
   * - ``p_pick_some`` (``pick``)
     - pick1 is valid exactly when a context was READY, so the controller
       never idles with a READY context
   * - ``p_pick_ready`` (``pick``)
     - pick1 names a context that was READY
   * - ``p_pick_second``, ``p_pick2_other`` (``pick``)
     - pick2 is valid exactly when both contexts were READY, and names the
       other one
   * - ``p_pick_order`` (``pick``)
     - With both READY, pick1 ranks first by earliest deadline (modulo 2^32,
       unarmed groups last), then lower period class, then higher priority,
       then lower context number
   * - ``p_run_first`` (``pick``)
     - ``run_first`` is set exactly when the RUNNING context ranks ahead of
       the other context or the other is not READY
   * - ``p_parked`` (``sched``)
     - A parked context is named by neither pick
   * - ``p_abort_bound`` (``abort``, ``sched``)
     - An accepted abort request restarts its group within 64 cycles

Deadlines exactly 2^31 apart make ``(a - b)`` negative both ways, so the rule
of the specification ranks each context ahead of the other. The design orders
the pair once, context 0 against context 1, and the proof takes the same
order. The in-context pick properties of ``ak_fv_sched.sv`` (``p_pick_*``,
with the abort mask) are run in simulation only, because the proof of the
whole scheduler did not finish its netlist step in the time available.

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
steps other than restart (disarm, epoch, re-arm of capture) are left to the
unit tests.

4 Results
=========

``make formal`` runs every proof in ``formal/`` and fails on any failed or
undecided property. The results below were taken from its proofs run one by
one (``make formal FORMAL_PROOFS=<proof>`` runs one) on the RTL of this
release. None is bounded unless the table says so. A failure is a fault of
the RTL that is handed to its unit and listed in the known issues.

.. list-table:: Proof results
   :header-rows: 1

   * - Proof task
     - Properties
     - Engine
     - Result
   * - ``pick_order``
     - ``p_pick_*``, ``p_run_first``
     - k-induction, depth 6
     - Proved
   * - ``sched_parked``
     - ``p_parked``
     - abc pdr
     - Proved
   * - ``sched_abort``
     - ``p_abort_bound`` in ak_sched
     - abc pdr
     - Proved with the pending set in the whole scheduler, two contexts
       (the one-group-per-sequence sequencer was undecided after 20 minutes)
   * - ``abort_bound``
     - ``p_abort_bound`` in the sequencer alone
     - abc pdr
     - Proved in 39 s on the sequencer with the pending set (the earlier
       one-group-per-sequence sequencer was undecided after 15 minutes)
   * - ``abort_bounded``
     - ``p_abort_bound`` in the sequencer alone
     - bounded model check to depth 100
     - No counterexample to depth 100 (98 s). A bounded result covers only
       requests accepted in the first 36 cycles after reset; the task is
       kept as a quick check beside ``abort_bound``
   * - ``mem_own_kill``
     - ``p_kill_ack``, ``p_kill_done``
     - abc pdr
     - Proved
   * - ``mem_own_owners``
     - ``p_owner_kind``, ``p_home_kind``, ``p_quiet_final``, ``p_conn_job``,
       ``p_conn_owner``
     - abc pdr
     - ``p_owner_kind``, ``p_home_kind`` and ``p_conn_job`` proved. In the
       first run ``p_quiet_final`` failed (ring or BANK_CTRL change with a
       ticket in one cycle) and ``p_conn_owner`` failed with a counterexample
       that was not analysed. After ak_mem was changed to apply ring bind and
       unbind against the same cycle's tickets, a rerun found no
       counterexample in 30 minutes, with 9 of 20 assertion outputs proved
       and the rest undecided when it was stopped, so the task counts as
       failed
   * - ``mem_own_tickets``
     - ``p_ticket_*``, ``p_serve_*``, ``p_op_effect``
     - abc pdr
     - ``p_ticket_next``, ``p_ticket_bound`` and ``p_serve_step`` proved.
       ``p_op_effect`` failed in the first run. ``p_serve_order`` failed
       through a fault of the harness, which is fixed. The property now
       allows a release whose bank is unbound in the same cycle to end FREE.
       A rerun on the changed ak_mem found no counterexample in 30 minutes
       and was stopped with the rest undecided, so the task counts as failed
   * - ``mem_own_access``
     - ``p_scalar_owner``, ``p_capture_home``
     - abc pdr
     - Both proved, ``p_scalar_owner`` after ak_mem was changed to check
       the owner again in the access cycle. The first run failed on an
       access made after the owner changed
   * - ``mem_apart_*``
     - As ``mem_own_tickets`` and ``mem_own_owners``
     - abc pdr
     - ``p_quiet_final`` and ``p_op_effect`` fail here too, so neither
       depends only on a ring change in an issue cycle. The rest was
       undecided when the run was stopped after 15 minutes

The ``mem_own`` and ``mem_apart`` proofs were not rerun after the last change
of ak_mem_own (an owed return tied to the owner at the kill, a give toward a
group under kill ticketed as a release); their simulation repeats
(``fv_mem_sva_*``) pass on it.

The 64-cycle release is proved in stages. ``abort_bound`` proves, without a
bound on depth, that the sequencer restarts every accepted request within 64
cycles when every acknowledge is high from the 20th cycle of a kill on. The
scheduler document (section 6.4) shows the same sum for any acknowledge
bound W: a request waits W + 4 cycles for a sequence in progress and W + 3 in
its own, 2W + 7 in all, which stays within 64 for W up to 28. The other stage
is each unit's acknowledge bound (2 cycles for ak_cmac, 20 for ak_mem), which
is asserted in the units (``a_kill_ack_bound``) and checked in every
simulation but not yet proved; ``mem_own_kill`` proves that the acknowledge
comes, not its bound.

The proofs were run on a shared machine with a load of 20 to 60 on 8 cores.
There the read step of ak_mem took 1.5 to 13 minutes and each ``mem_own``
task about 8 minutes, so these proofs do not meet the aim of about 3 minutes
each. ``pick`` and ``sched_parked`` take seconds.

5 Simulation repeats
====================

Each property is also written as a concurrent assertion (``s_*`` in the
harness). The environment assumptions are concurrent assumptions there,
which the simulator checks against the testbench. The testbenches
``formal/tb_fv_mem.sv`` and ``formal/tb_fv_sched.sv`` drive random legal
traffic for 20,000 cycles, with the units' own assertions also enabled, and
stop on a cycle watchdog. The tests are in ``dv/tests/lists/formal.list``.

.. list-table:: Simulation tests
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``fv_mem_sva_seed_*``
     - Jobs, ownership operations, loads and drops by the serving tickets,
       kills, ring bind, hand-over and unbind, BANK_CTRL writes, capture
       writes to bound banks, controller and APB scalar accesses
   * - ``fv_mem_sva_ring_apart_seed_*``
     - The same, with ring and BANK_CTRL changes never in an issue cycle
   * - ``fv_mem_sva_random_init_seed_cedar``
     - As ``ring_apart``, from a random initial state of ak_mem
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

The property of ``ak_fv_abort.sv`` runs in simulation as ``s_abort_bound``
of ``ak_fv_sched.sv``, on the sequencer inside ak_sched.

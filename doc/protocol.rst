.. ============================================================================
.. protocol.rst : model-checked bank ownership and issue protocol
.. ============================================================================

=====================================
Angklung-BBP Ownership Protocol Model
=====================================

1 Design
========

Bank ownership, ticket ordering and abort are checked in two Murphi models
before the ownership logic of ak_mem is written. The message model follows
jobs and ownership operations from issue to completion as messages between the
controller, the banks, the units, the capture channel and the abort sequencer,
with any interleaving. The pipeline model follows the same protocol cycle by
cycle from ID to the start of the job, with the registered flags, the fast
start, the queue and the registered ticket compare. Both are in
``dv/protocol`` and run with ``make model``, which builds each model with
Rumur, compiles the verifier with ``-O2 -mcx16``, and fails on any error, an
unhit cover point or a run past five minutes. Each model also has a switch
that restores the earlier rule, and ``make model`` requires that variant to
fail.

The rules checked here are those of the interface specification (sections
6.4, 6.5, 8 and 9) with the decisions of section 4 below, which the
specification must carry.

2 Message model
===============

2.1 Contents
------------

The model ``ownership.m`` holds two task groups, two banks, two units and one
capture channel. Bank 1 is the capture ring, with the channel as its home, and
group 0 is the channel's packet group. Each group issues, in any order, jobs
naming one or two banks to either unit, ``claim``, ``give`` and ``release``.
Each bank holds its owner tag, its pending owner (the owner after every
ticketed operation), its ticketed operations in order and a flag for a
connected stream port. Each unit has a two-slot queue and one running job.

The following table lists the events of the model.

.. list-table:: Message model events
   :header-rows: 1

   * - Event
     - Effect
   * - Issue
     - Checks the pending owner and the ticket bound, takes one ticket per
       named bank, and queues the job or stores the operation at the bank
   * - Start
     - A unit starts any queued job whose tickets are all served, keeping
       issue order within a group
   * - Complete
     - The running job ends, normally or stopped by kill, frees its banks and
       advances each of their serving counts. A completion of an old epoch
       leaves the outstanding count alone.
   * - Serve
     - A bank applies the ownership operation at its serving ticket, or skips
       a void ticket
   * - Trigger
     - Hands the ring to the packet group if the channel owns it, otherwise
       holds the trigger until the ring comes back
   * - Abort request
     - Carries an epoch. A stale request, or one for a group being aborted,
       is dropped.
   * - Abort
     - First step advances the epoch, disarms the deadline and the channel,
       parks and kills. The return step runs once the victim has no queued or
       running job, and the restart step clears the counts and re-arms.

2.2 Checks
----------

A message that the receiving state does not expect stops the check. These are
a claim served on a bank that is not free, a give or release served for a
group that is not the owner, a return that meets another owner, a completion
whose ticket is not the one served, a void mark on a ticket that is not the
job's, an ownership change while a job is connected, and a ring hand-over with
tickets outstanding. The properties below are checked in every state or
event.

.. list-table:: Message model properties
   :header-rows: 1

   * - Property
     - Form
   * - Single owner
     - A running job accesses only banks owned by its group in its epoch. A
       scalar access needs the current owner and never meets another group's
       job. A bank is connected to at most one port.
   * - Order
     - A job starts only on its own, served ticket, so jobs and ownership
       operations on a bank take effect in ticket order
   * - Counts
     - Outside an abort of the group, its outstanding count equals its jobs
       of the current epoch, and no completion decrements it below zero
   * - Pending owner
     - With no ticket outstanding, the pending owner equals the owner
   * - Deadline
     - A group being aborted has no armed deadline
   * - Progress
     - From any state, once no new work is issued, every ticket is served and
       every job finishes. A state from which only rules that change nothing
       are enabled is reported as a deadlock.

Cover points show that the abort cases are reached: a void ticket skipped, a
claim of an aborted group served, a give by and a give toward an aborted group
served, an abort return served, a held trigger posted, an old-epoch completion
discarded and a stale abort request dropped.

3 Pipeline model
================

The model ``issue_pipeline.m`` advances one clock cycle per step. The inputs of
each cycle are the instruction entering ID, the unit whose running job
completes, and an abort of group 0. Within the cycle the following happen in
order: a completion frees its bank and advances the serving count, void
tickets are skipped, ownership operations at the serving ticket take effect,
each idle unit starts its oldest queued job whose registered ticket compare
matched, kill drops and stops the aborted group's jobs, the instruction in EX
takes its ticket and either starts at once (fast start) or enters the queue,
and the instruction in ID decides fast start. The flags are then registered
from the new state for the next cycle. These are a unit idle with an empty
queue, a bank with no outstanding ticket whose owner and pending owner are
the group, and a queued job whose ticket is served.

The same start checks apply as in the message model. In addition, a fast
start must find its unit idle with an empty queue, a unit never starts a
second job, and a queued job never starts in the cycle in which its unit
completes. Cover points show that fast starts happen and that the EX
comparison blocks some of them.

4 Decisions
===========

The checks pass only with the following rules, which go into the
specification.

1. **Abort return in ticket order.** When the abort of g reaches its return
   step, every bank whose pending owner is g in an epoch before the abort
   receives a return operation that takes the bank's next ticket. Operations
   that g ticketed before the abort, gives and releases included, therefore
   take effect in ticket order, and only banks whose final pending owner is g
   go home. The pending owner of such a bank becomes its home at once, so
   other groups can claim it behind the return. The return may take one
   ticket past the bound of four, which a 3-bit count still holds.
2. **Stale operations become releases.** A claim or give toward an aborted
   group that is still waiting for its ticket is served as a release to home,
   and so is a give toward a group that another group issues while the
   group's kill is up, as if it had been served just before the kill
   (``CONVERT_STALE``). This is the design's rule. The alternative that keeps
   the owner tag with its old epoch also passes the model, but the design
   does not implement it.
3. **Returns check the owner.** In the first step of the abort of g, every
   bank that g owns receives a return that takes the bank's next ticket.
   When served, the return sends the bank home only if g still owns it under
   its old epoch, and otherwise it is skipped (``RETURN_CHECK``). The
   pending owner of every bank whose pending owner is g becomes its home at
   once, because every operation toward g will be served as a release.
4. **Return behind the victim's tickets.** The return is ticketed behind
   every ticket that g already holds, so it is served only after g's stopped
   jobs have completed and its void tickets have been skipped. A stopped
   job's completion still advances the serving counts, and a completion of
   an old epoch leaves the outstanding count alone.
5. **Ring hand-over when quiet.** A trigger hands the ring over only when
   the channel owns it with no ticket outstanding, an owed return included
   (``HAND_QUIET``). Any other trigger is held and posted when the ring is
   back in that state and the channel is armed. The channel is disarmed from
   the first cycle of its packet group's abort until the last.
6. **Fast start blocked by EX.** Fast start is blocked when the instruction
   in EX in the same cycle, which the registered flags do not show yet, is a
   job naming the same unit, or a job or ownership operation naming the same
   bank. The model's flags lag by one cycle. Where the flags lag by more, the
   comparison must cover every stage in the lag (the controller compares EX
   and MEM).
7. **No start in the completion cycle.** A unit starts a queued job at the
   earliest in the cycle after its running job completes, because the ticket
   compare is registered.

5 Counterexamples
=================

Each earlier or alternative rule fails its model, and ``make model`` keeps it
failing. The traces are test cases in the verification plan.

.. list-table:: Counterexamples of the earlier rules
   :header-rows: 1

   * - Switch
     - Trace
     - Failure
   * - ``FIX_ABORT_ORDER`` and ``CONVERT_STALE`` false (banks owned by g go
       home at the return step, and operations toward g become releases)
     - Two traces were found in different runs. In the first, group 0 claims
       bank 0 and then releases it, both ticketed, the claim is served, group
       0 is aborted, the return step sends bank 0 home at once, and the
       release is then served. In the second, group 0 claims bank 0 and gives
       it to group 1, group 0 is aborted, the claim is served as a release to
       home, and the give is then served.
     - A release or give served for a group that is not the owner, so a
       give that another group relies on is lost
   * - ``FIX_FAST_START`` false (fast start reads the registered flags only)
     - Group 0 claims bank 0. Two jobs of group 0 on unit 0 and bank 0 follow
       back to back. The first reads idle flags in ID and starts in EX. The
       second is in ID in that same cycle, reads the same flags and also
       starts in EX.
     - The unit starts a second job while the first runs.
   * - ``HAND_QUIET`` false (a trigger hands the ring over whenever the
       channel owns it)
     - Group 0 holds the ring after a trigger and gives it to group 1, and
       group 1 gives it back, both ticketed. The first give is served. Group
       0 is aborted, and the second give, now toward an aborted group, is
       served as a release, so the ring is back with its channel while the
       return of group 0's ring is still owed on it. The abort ends, the
       channel is re-armed and a new trigger hands the ring to group 0.
     - Ring handed over with a ticket outstanding. The owed return would
       then take the ring from the new packet.
   * - ``RETURN_CHECK`` false (a return sends the bank home whoever owns it)
     - Group 0 owns a bank and gives it to group 1, ticketed behind a job.
       Group 0 is aborted, so the bank owes a return behind the give. The
       give is served and the return then takes the bank from group 1.
     - Abort return takes a bank from another group.

Each trace is a directed test on the design, named in the verification
plan (section 3.3).

6 Results
=========

The following table gives a run of ``make model`` on the 8-core machine,
shared with other work at a load average of about 13. The six checkers are
compiled side by side and then run one after another, each on every core.
The time of a checker is its own report of the state search, in whole
seconds. The whole target took 15 s of wall clock, about half of it in
compiling the checkers. The checker runs several threads, so a
counterexample found first is short but not always the shortest.

.. list-table:: Model results (``make model``)
   :header-rows: 1

   * - Run
     - Result
     - States
     - Time
   * - ``ownership``
     - no error, every cover point hit
     - 249,825
     - 1 s
   * - ``ownership`` with ``FIX_ABORT_ORDER`` and ``CONVERT_STALE`` false
     - counterexample (release served by a group that does not own the bank)
     -
     -
   * - ``ownership`` with ``HAND_QUIET`` false
     - counterexample (ring handed over with tickets outstanding)
     -
     -
   * - ``ownership`` with ``RETURN_CHECK`` false
     - counterexample (abort return takes a bank from another group)
     -
     -
   * - ``issue_pipeline``
     - no error, every cover point hit
     - 235,838
     - 6 s
   * - ``issue_pipeline`` with ``FIX_FAST_START`` false
     - counterexample
     -
     -

7 Limits
========

Both models are cut down to finish within five minutes. The ownership model
keeps two outstanding tickets per bank, plus the return, where it kept three
before. With three it reached 4,525,041 states in 161 s when run alone and
ran past the five-minute limit inside ``make model`` on the loaded machine.
That run found no error, so no counterexample is lost by the cut, and every
switch variant still fails with two tickets. Two is the smallest bound at
which a second ticket waits behind the serving one on a bank, which each
counterexample of section 5 needs. The message model leaves out the
following.

* Only group 0 is aborted, once. Groups differ only in the capture channel,
  so a give toward an aborted group is covered by group 1 giving to group 0.
  Epochs do not wrap in the model. The design keeps no epoch in the owner
  tag: a return there is tied to the owner tag that the group held at the
  kill and is dropped once the bank has had another owner, which the model's
  epoch comparison stands for.
* Tickets are kept relative to the serving count, so counter wrap is not
  checked. The issue bound is two outstanding tickets, plus the return.
* One context stands for each group. Yield, wait, events and the controller
  pipeline are left out, and the scalar access is a check only.
* DMA descriptors and DMA error responses are not modelled. Capture writes
  are checked only while the channel owns the ring, so the design's capture
  writes into unreleased ring space after the hand-over are not modelled.
  A job fault of a running job stands for every abort request that carries an
  old epoch.
* Completion and its effect at the banks are one step.
* A trigger while the channel is disarmed is not modelled, so the model
  says nothing about triggers during the packet group's abort.

The pipeline model leaves out the following.

* One group issues jobs, and the other only claims and gives banks, so
  ownership across groups is left to the message model. Release is left out
  because the flags see it like a give.
* Each job names one bank. The queue has one slot and the ticket bound is
  two.
* The kill is held only until the group has no job, and parking, the return
  and the restart are left out.

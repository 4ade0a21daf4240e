.. ============================================================================
.. ak_dma.rst : AXI4 DMA unit specification
.. ============================================================================

==============================
ak_dma AXI4 DMA Unit
==============================

1 Design
========

ak_dma moves data between system memory, reached through a 128-bit AXI4
manager, and the data banks, reached through the two DMA stream ports of the
bank crossbar. A job of the DMA unit is one descriptor. It names one bank
through its descriptor slot 0, whose address generator produces the bank
addresses, and one system memory byte address in its first parameter word.
The direction is the direction of the bank: a descriptor that writes the bank
reads system memory over AR and R, and a descriptor that reads the bank
writes system memory over AW, W and B.

Each of the eight contexts has its own descriptor queue of two entries. The
oldest descriptor of a context, its head, is the only one of that context
that moves data. The heads of different contexts run at the same time, with
these limits:

* a head that writes a bank connects to the DMA to-bank port, which holds any
  number of banks at once, so every context can have one such head running,
* a head that reads a bank connects to the DMA from-bank port, which holds
  one bank, so one such head at a time moves data, and the others wait for
  the port,
* at most eight read bursts and eight write bursts of running descriptors
  are outstanding on AXI in all.

Every AXI burst carries the context number as its ID. The subordinate returns
read data and write responses in order within an ID, so the unit matches each
response to its context without a tag table. Beats and responses still owed
to bursts of aborted descriptors are discarded by a count per ID.

The unit is made of five modules: ``ak_dma`` (top, configuration checks,
kill acknowledge and AXI assertions), ``ak_dma_ctx`` (the queue and head of
one context with its tickets, burst counts and owed counts, instantiated
eight times), ``ak_dma_arb`` (rank, port load and drop, burst issue,
completion and abort request arbiters), ``ak_dma_rd`` (AR, R and the bank
write stage) and ``ak_dma_wr`` (AW, W and B). The types are in
``ak_dma_pkg`` and the file list is ``rtl/dma/ak_dma.f``.

2 Ports
=======

The following table lists the ports. The two stream ports are indexed
to-bank = 0 and from-bank = 1, in ``port_e`` order. The AXI ports have the
names of the top level (section 2.4 of the interface specification).

.. list-table:: ak_dma ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous active-low reset, which also resets the AXI
       interface
   * - ``i_job_valid``
     - in
     - logic
     - A job is offered
   * - ``i_job``
     - in
     - ``job_t``
     - The job
   * - ``o_job_ready``
     - out
     - logic
     - The queue of the context ``i_job.ctx`` has a free entry. A register
       per context, selected by ``i_job.ctx``, low while ``i_rst_n`` is low.
   * - ``o_idle``
     - out
     - logic
     - Registered. No descriptor is queued or running in any context and no
       completion is pending.
   * - ``i_bank_stat[16]``
     - in
     - ``bank_stat_t``
     - Bank status from ak_mem, ``ticket_serve`` used
   * - ``o_strm_req[2]``, ``i_strm_rsp[2]``, ``o_strm_ctl[2]``
     - out, in, out
     - stream types
     - To-bank and from-bank stream ports
   * - ``o_wr_bank``
     - out
     - 4 bits
     - Registered. Bank of the beat on the to-bank port, and the bank whose
       ``wr_ready``, ``idle`` and ``fault`` the port shows
   * - ``o_cpl_valid``, ``o_cpl``, ``i_cpl_ready``
     - out, out, in
     - logic, ``cpl_t``, logic
     - Completion record, held until taken
   * - ``i_kill``, ``o_kill_ack``
     - in, out
     - ``kill_t``, logic
     - Kill of a set of groups and its registered acknowledge (section 6)
   * - ``o_abort``
     - out
     - ``abort_req_t``
     - Registered abort request for an error response (section 5.6)
   * - ``i_stop``
     - in
     - logic
     - No new AXI burst is issued while high (section 7)
   * - ``o_axi_idle``
     - out
     - logic
     - Registered, and one after reset. No AXI transaction is offered or
       outstanding (section 7).
   * - ``o_axi_*``, ``i_axi_*``
     - out, in
     - AXI4
     - AXI4 manager, 32-bit address, 128-bit data, 4-bit ID

3 Jobs
======

3.1 Operation and parameters
----------------------------

The DMA unit has one operation. The op code is the funct7 field of the
``issue`` instruction.

.. list-table:: Operations
   :header-rows: 1

   * - Op
     - Name
     - Descriptors
     - Description
   * - 0x00
     - MOVE
     - slot 0
     - Move N complex words between system memory at byte address A and the
       bank of descriptor slot 0, in the direction of that descriptor

The job's fields are used as shown below. Parameter words 1 to 3 and the
descriptor slots 1 to 3 are not used.

.. list-table:: Job fields
   :header-rows: 1

   * - Field
     - Use
   * - ``desc[0]``
     - The bank stream, in any address mode. ``dir`` = 1 (bank written)
       moves system memory to the bank, ``dir`` = 0 (bank read) moves the
       bank to system memory.
   * - ``desc[0].count``
     - N, the number of complex words, 1 to 1,024, with 0 meaning 1,024
   * - ``param[0]``
     - A, the system memory byte address of the first word, a multiple of 16
   * - ``ctx``
     - Queue, AXI ID and result slot context
   * - ``group``, ``epoch``
     - Kill match, abort request and completion record
   * - ``armed``, ``deadline``
     - Rank of the descriptor (section 4.2)
   * - ``slot``
     - Result slot of the completion record

3.2 Configuration checks
------------------------

A descriptor is refused when any of the following holds:

* the op code is not MOVE,
* ``desc_valid`` is not exactly 0001 (slot 0 alone),
* A is not a multiple of 16,
* the transfer passes the top of the address space, A + 4N > 2^32.

A refused descriptor moves no data and issues no AXI burst. When
``desc_valid[0]`` is set it waits for its bank ticket like any descriptor,
sends ``load`` and, from the next cycle on, ``drop`` on the port of its
descriptor's direction, so the bank's serving count advances, and then
completes with ``CST_ERROR``. Otherwise it completes with ``CST_ERROR`` as
soon as it is the head of its queue. A refused descriptor that reads the
bank also waits for the from-bank port.

3.3 Data movement and byte order
--------------------------------

Let B = ceil(N / 4), the number of 16-byte beats. Beat k (k = 0 to B - 1)
covers system memory bytes A + 16k to A + 16k + 15. Element e of the bank
stream (section 3.1 of the memory unit document) is the complex word at
system memory bytes A + 4e to A + 4e + 3, little-endian, so I is in the
bytes at A + 4e and A + 4e + 1 and Q in the two above. Element e travels in
beat e div 4, lane e mod 4, and lane j is bits 32j + 31 to 32j of the AXI
data bus.

For a descriptor that writes the bank, beat k is read with a full 16 bytes.
Every lane whose element number is below N is written to the bank. Lanes of
the last beat at or above N are dropped, and their write mask bits are
clear.

For a descriptor that reads the bank, the bank's read beats are sent in
order as AXI write beats. WSTRB bits 4j + 3 to 4j are set exactly for the
lanes whose ``rd_mask`` bit is set, so only the last beat can be partial,
and bytes outside the N words are never written.

3.4 Completion record
---------------------

Every descriptor that is not killed completes once, in queue order within its
context. The record carries ``unit`` = 5 (DMA), and the job's ``ctx``,
``group``, ``epoch`` and ``slot``. The status and result words are the
following.

.. list-table:: Completion status
   :header-rows: 1

   * - Status
     - Condition
     - Result word 0
   * - ``CST_DONE``
     - Every element reached the bank, or every write burst received an
       OKAY or EXOKAY response
     - N
   * - ``CST_ERROR``
     - Refused (section 3.2)
     - 0
   * - ``CST_BOUNDS``
     - The bank port reported ``fault``
     - 0
   * - ``CST_ABORTED``
     - A read beat or write response of the descriptor carried SLVERR or
       DECERR (section 5.6)
     - 0

Result word 1 is zero. A completion posts the DMA event to the context, as
the scheduler does for every completion of unit 5.

4 Queues and start
==================

4.1 Queues
----------

A job is taken when ``i_job_valid`` and ``o_job_ready`` are both high, and
enters the queue of its context ``ctx``. Each queue holds two descriptors in
issue order. ``o_job_ready`` is the registered not-full flag of the queue of
``i_job.ctx``, so a full queue of one context never blocks another. A job of a
group named by a valid ``i_kill`` is taken and discarded.

4.2 Rank
--------

Where descriptors of several contexts compete for one resource, the head
with the earliest deadline wins. An armed head ranks before an unarmed one,
two armed heads compare as ``deadline_a - deadline_b`` taken as a signed
32-bit number, and a tie, or two unarmed heads, goes to the lower context
number. The rank between heads is registered, so a new head competes with
its rank from the cycle after it becomes the head. Two armed heads exactly
2^31 apart tie. Deadlines spread over more than 2^31 cycles can rank in a
circle, and then the lowest context among the competitors wins. The
resources are the AR channel, the from-bank port and the load pulse of the
to-bank port.

4.3 Start and stream control
----------------------------

A head is ready when ``i_bank_stat[desc[0].bank].ticket_serve`` equals
``ticket[0]``. The compare is registered. A ready head that writes the bank
sends ``load`` with its descriptor on the to-bank port. A ready head that
reads the bank waits until no other head holds the from-bank port, and then
sends ``load`` on that port. One ``load`` or ``drop`` is sent per port per
cycle. Where several heads need the to-bank port in one cycle, a pending
``drop`` goes first (lowest context), then a ``load`` by rank. The rank is
taken among the ready heads before the kill of the cycle is applied, so in
the cycle in which a kill names the first-ranked head no head loads that
port. A ``drop`` carries the head's bank in ``desc.bank`` and zero in the
other descriptor fields.

A job with ``fast`` set is only offered while ``o_idle`` is high. ak_mem has
already loaded its port, so the head sends no ``load``. It still takes the
port grant, without a pulse, so that it holds the from-bank port like any
head.

ak_mem applies a ``load`` and the ``drop`` of the port's previous bank two
cycles after the unit sends them, and until then the port shows the previous
bank. A head therefore starts moving data, issuing bursts and reading the
port's status three cycles after its load grant.

A head that writes the bank sends ``drop`` once its last element has been
taken by the to-bank port and the port, with ``o_wr_bank`` set to its bank,
shows ``idle``. A head that reads the bank sends ``drop`` once the port has
delivered its last beat (``rd_last``) and shows ``idle``. The from-bank port
is free for another head from the cycle after that drop, while the head
still waits for its write responses.

4.4 To-bank port sharing
------------------------

Read data of all contexts passes through one bank write stage. The stage
holds one beat and ``o_wr_bank`` names that beat's bank, so the beat is
written to the bank of its own descriptor. When the stage has taken the last
beat of a descriptor, it keeps ``o_wr_bank`` on that bank until the port
shows ``idle`` or ``fault``, and takes no other beat meanwhile. ``fault`` of
a to-bank stream is seen while the stage holds a beat of that bank or waits
for its ``idle``.

5 AXI transfers
===============

5.1 Burst split
---------------

A descriptor's B beats are moved in INCR bursts with AxSIZE = 4 (16 bytes).
Burst i starts at address a_i, with a_0 = A, and has

   L_i = min(16, beats not yet requested, 256 - a_i[11:4])

beats, so it never crosses a 4 KB boundary, and a_(i+1) = a_i + 16 L_i.
AxLEN = L_i - 1, AxBURST = 1 (INCR) and AxID = ``ctx``. The bursts of one
descriptor are issued in address order.

5.2 Issue
---------

A head issues its bursts from the end of the three cycles after its load
grant (section 4.3), read bursts on AR for a head that writes the bank and
write bursts on AW for a head that holds the from-bank port. A burst is
offered in a register, and an offered burst stays unchanged until it is
accepted. One AR and one AW are
loaded per cycle at most. A read burst is issued only while all of the
following hold:

* ``i_stop`` is low,
* fewer than eight read bursts of running descriptors have data still owed,
* the owed read count of the context (section 5.4) is below 128,
* the head ranks first among the heads that could issue.

A write burst is issued only while ``i_stop`` is low, fewer than eight write
bursts of running descriptors wait for their response, the owed write count
of the context is below 8, and fewer than eight bursts have write data still
to send. Counts are updated when a burst is loaded into the register.

5.3 Read data and write data
----------------------------

``o_axi_rready`` is a register, high while the read buffer (four beats) can
take a beat. A taken read beat with ID c is handled in this order: if the owed read count of c is not zero, the beat is
discarded and the count decremented, and otherwise it is the next beat of the
head of context c. A beat with RRESP of SLVERR or DECERR is not written.

Write beats are sent in the order of the AW bursts. A burst's beats are
offered only after its AW has been offered, and WLAST is set on beat L_i of
each burst. Bank beats pass through a four-beat buffer. ``o_axi_wvalid`` and
the W payload come from a register and stay unchanged until accepted.

5.4 Owed counts
---------------

The unit keeps, per ID, an owed read count (beats, 8 bits) and an owed write
count (responses, 4 bits). When a running descriptor stops early (kill,
bank fault or error response), every beat still owed to its issued read
bursts is added to the owed read count of its context, and every response
still owed to its issued write bursts is added to the owed write count. A
burst that is offered but not yet accepted counts as issued. The write bursts
of the stopped descriptor whose AW has been offered are completed on W with
all strobes zero, except a beat already offered on W, which stays unchanged
until accepted. A response on an ID is matched against the owed count before
it is matched to a running descriptor, so a late response of an aborted
burst never completes or aborts a transfer of a later descriptor on that ID,
whatever its response code.

``o_axi_bready`` is high in every cycle out of reset. A response with no
running burst and no owed count on its ID is a protocol error of the
subordinate and is flagged by an assertion.

Which elements of a descriptor that stops early reach the bank or system
memory is not specified. Beats already in the read buffer or the bank write
stage when the descriptor stops are discarded, except that a beat offered to
the bank in the cycle of the stop may still be written, and a write burst
already offered carries real data on the beat that is on W at the stop.

5.5 Completion
--------------

A head that writes the bank completes after its drop. A head that reads the
bank completes after its drop, once every one of its write bursts has
received its response. Completion records go through one output register,
held until ``i_cpl_ready``. Where several heads complete in the same cycle,
the lowest context goes first. The next descriptor of a context becomes its
head one cycle after its head's record appears on ``o_cpl``.

5.6 Error responses
-------------------

A read beat or write response of a running descriptor with SLVERR or DECERR
(``resp[1]`` set) stops that descriptor as in section 5.4, drops its port and
completes it with ``CST_ABORTED``. It also requests an abort of the
descriptor's group with ``o_abort``, cause DMA and the epoch carried by the
descriptor, which is the epoch its bursts were issued under. Requests of
several contexts are sent one per cycle, lowest context first. A response
discarded by an owed count requests nothing. Descriptors of other contexts
continue.

6 Kill
======

The unit acts on ``i_kill`` in the cycle in which it rises. While the kill
names group g:

* every queued descriptor of g is removed without a completion, except
  that a queued descriptor with ``fast`` set, whose port ak_mem has loaded,
  becomes the head of its context and asks for its ``drop`` in the next
  cycle,
* every head of g stops as in section 5.4, without a completion, and every
  head of g that has loaded a port asks for its ``drop`` in that same cycle,
* the read and write buffers discard the beats of the stopped heads.

A job of a killed group offered while ``i_kill`` is high is taken and
discarded. Drops on the from-bank port and on the to-bank port are granted
in parallel, one per port per cycle and the lowest context first. The
to-bank port can hold all eight heads, so its drops are granted in the
first eight kill cycles at most and reach ak_mem one cycle after each grant.
``o_kill_ack`` is a register, high while ``i_kill.valid`` is high and, in the
cycle before, no descriptor of its groups was queued, running or waiting for
a ``drop`` grant after that cycle. The acknowledge bound is therefore 8
cycles from the rise of ``i_kill.valid`` (``KILL_UNIT_MAX``), reached with
eight loaded to-bank heads, and an assertion checks it.

Owed counts and the zero-strobe write beats of killed bursts outlive the
kill and do not delay the acknowledge. Descriptors of other groups continue.

7 Stop, idle and reset
======================

``i_stop`` comes from ``CTRL.DMA_STOP``. While it is high no burst is loaded
into the AR or AW register. Bursts already offered or accepted complete, with
their write data and their responses. Descriptors are still taken, and heads
still load their ports.

``o_axi_idle`` is high when no AR or AW is offered, no write beat of an
offered burst is still to be sent, no read beat and no write response is
owed to any ID (running or owed count), and the read buffer and the bank
write stage are empty. Bank beats read ahead for a write burst that is not
yet issued do not count, because they are no AXI traffic. ``o_axi_idle``
reaches ``STATUS.DMA_IDLE``. To reset the block alone without the
subordinate, software sets ``DMA_STOP``, waits for ``DMA_IDLE`` and then
asserts ``i_rst_n``.

``i_rst_n`` clears the queues, the heads, the owed counts and every AXI
register. While ``i_rst_n`` is low, and in the cycle in which it is first
sampled low, ``o_job_ready``, ``o_cpl_valid``, every ``load`` and ``drop``,
every AXI valid, ``o_axi_rready`` and ``o_axi_bready`` are low. The
subordinate must be reset with the block. A job offered in the first cycle
after reset is taken in the cycle after that, when ``o_job_ready`` rises,
and ``o_axi_rready`` and ``o_axi_bready`` are high from the first cycle.

8 Meeting requests
==================

The following table gives the outcome where two requests meet.

.. list-table:: Requests that meet
   :header-rows: 1

   * - Requests
     - Outcome
   * - Read data of two contexts
     - Taken in arrival order, each written to its own head's bank
   * - A response and the kill of its descriptor in one cycle
     - The response is discarded with the stopped descriptor
   * - An error response and the kill of its group
     - No completion. The abort request, if sent, names the old epoch and
       is ignored by the scheduler.
   * - A write response of an aborted burst and a new write on that ID
     - The owed count takes the first response on the ID
   * - ``DMA_STOP`` set while a burst is offered
     - The offered burst stays until accepted
   * - Two descriptors on one bank, of any contexts
     - Bank ticket order
   * - Two error responses of different contexts in one cycle
     - Both descriptors stop, and the two abort requests go out in
       consecutive cycles

9 Performance
=============

A head that writes the bank takes one AXI read beat per cycle while the
subordinate delivers one and its bank accepts one. A head that reads the bank
sends one write beat per cycle while its bank delivers one and the
subordinate accepts one. Eight outstanding 16-beat bursts cover a read
latency of up to 128 cycles at full rate. A read head and a write head run
at full rate at the same time. Each descriptor that writes the bank adds a
few cycles at its end, in which the bank write stage waits for ``idle``.

The following figures were measured by the tests named, through the memory
unit's RTL.

.. list-table:: Measured results
   :header-rows: 1

   * - Quantity
     - Result
     - Test
   * - 1,024 words from system memory to a bank, subordinate always ready
     - 256 read beats in 255 cycles after the first
     - ``dma_rate_seed_amber``
   * - 1,024 words from a bank to system memory, subordinate always ready
     - 256 write beats in 255 cycles after the first
     - ``dma_rate_seed_amber``
   * - A read and a write of 1,024 words at the same time
     - 200 read beats and 200 write beats in 200 cycles
     - ``dma_rate_seed_amber``
   * - Issue to completion record, 24 words, subordinate always ready with
       a latency of 3 cycles
     - 29 cycles to a bank, 28 cycles from a bank
     - ``dma_kill_sweep_seed_amber``
   * - Kill to ``o_kill_ack`` with eight reads in flight
     - 1 cycle, against the bound of 8
     - ``dma_abort_inflight_seed_amber``
   * - Kill to ``o_kill_ack``, every context's head loaded on a port
     - 8 cycles with eight to-bank heads, 7 with seven and a from-bank
       head, against the bound of 8
     - ``dma_kill_eight_heads_seed_amber``
   * - Kill to both DMA and memory unit acknowledges, eight reads in flight
     - 5 cycles, against 64
     - ``dma_abort_inflight_seed_amber``
   * - Abort request to release at the top level, DMA error during a false
       detect
     - 8 cycles, against 64
     - ``top_dma_dr09_false_detect_error``
   * - Abort request to release at the top level, eight reads in flight
     - 9 cycles, against 64, and the other context's read issued 10
       bursts in the 64 cycles after the request
     - ``top_dma_dr11_abort_eight_reads``
   * - Synthesis of ak_dma alone, slow corner, 2.78 ns
     - met with 34 ps of slack (an estimate before layout), 22,080 cells
       of which 4,680 are registers
     - ``make dma-synth``
   * - ak_dma alone built for the period less 278 ps, netlist timing with
       ideal clock and wires by fan-out
     - worst slack 236.9 ps, one endpoint under the 278 ps margin (port
       ``i_axi_rid[0]`` into ``u_wr.wq_count_r[3]``)
     - ``make synth-margin-dma``, then ``tools/timing.sh`` on its netlist

10 Verification
===============

The unit testbench (``dv/unit/dma/tb_dma.sv``) connects ak_dma to the memory
unit's RTL and to the AXI subordinate model of the class-based testbench
(``dv/tb/ak_tb_axi.svh``), which has random latency, backpressure on every
channel, responses out of order across IDs and in order within an ID, read
data of different IDs interleaved beat by beat,
SLVERR and DECERR injection, IDs whose responses are held back, and a reset
with the unit. It plays the controller (tickets, claims, fast start) and the
scheduler (abort requests, kills, epoch filter) as the interface
specification describes them. Expected memory and bank contents, completion
records, burst splits and abort requests come from a model in the testbench
written from this document. The ``dma_model_cross_*`` tests also record every
completed descriptor and run it through the block's reference model
(``dv/model``, with ``dv/unit/dma/dma_model_check.py``), which must give the
same status, result words and bank or memory words. Descriptors stopped by
an error response are left out there, because the model does not see the
subordinate. The tests are listed in ``dv/tests/lists/dma.list`` and run with
``make test TESTS='dma_*'``.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - What it checks
   * - ``random``
     - Eight contexts with random descriptors of both directions, sizes up
       to 1,024 words, addresses across 4 KB pages, random fast start,
       backpressure and latency, optionally with error injection and bank
       window faults, and from a random initial state
   * - ``refused``
     - Each refused configuration, followed at once by a good descriptor of
       another group
   * - ``abort``
     - Kill with eight reads in flight while another context waits for
       read slots, release time, the other context's progress within 64
       cycles, and a new read of the killed context after its owed beats
   * - ``late``
     - Write responses of a killed write, one of them DECERR, held until
       after the restarted context's new write on the same ID
   * - ``errfirst``
     - DECERR on the first of eight read bursts, with one abort request and
       the other context's transfer done
   * - ``kills``
     - Random kills of groups while every context moves data
   * - ``reset``
     - Reset with bursts in flight, the subordinate reset with the unit, and
       a job in the first cycle after reset
   * - ``quiesce``
     - Stop, idle with nothing outstanding at the subordinate, reset of the
       unit alone, and a job in the first cycle after reset
   * - ``rate``
     - One beat per cycle in each direction, alone and both at once
   * - ``rank``
     - Every context competing for the read slots and for the from-bank
       port with random deadlines, each grant among several requests checked
       against the rank of section 4.2 (also checked in every other test)
   * - ``killsweep``
     - A kill in every cycle of a descriptor's life, from its issue to past
       its completion, in each direction, each followed by a transfer on the
       same ID
   * - ``killeight``
     - One kill of every context's group while each context's head holds a
       port, first eight to-bank heads and then seven with one from-bank
       head. Exactly eight drops and the acknowledge within 8 cycles are
       checked, and then every context completes a new transfer.
   * - ``killfast``
     - A fast descriptor of 32 words in each direction, killed in each of
       the four cycles after its issue, the first while it is still in the
       queue. Exactly one drop and no load, the acknowledge within 8 cycles,
       the release within 64 cycles and no completion are checked, and then
       a transfer on the same bank and ID completes.

The top-level tests (``dv/unit/top/tb_top.sv`` with
``dv/unit/dma/tb_top_dma.svh`` and the AXI model
``dv/unit/dma/tb_axi_sub.sv``) run firmware that issues DMA jobs:
``top_dma_move_amber`` (a transfer each way across a 4 KB boundary and a
refused descriptor), ``top_dma_dr09_false_detect_error`` (DECERR on eight
read bursts during a false detect with a held real trigger, the packet
received with its deadline armed and the group aborted once) and
``top_dma_reset_quiesce_amber`` (reset in mid-traffic, then the stop, idle and
reset sequence, each followed by an APB access in the first cycle after
reset), ``top_dma_dr11_abort_eight_reads`` (an abort by register with
eight reads of one context held at the subordinate, while another context's
read waits for a slot and must issue within 64 cycles of the request) and
``top_dma_dr16_late_write_response`` (the write responses of an aborted
write, one of them DECERR, held until the restarted task's new write on the
same ID has been sent, then discarded without a second abort).

``make dma-synth`` synthesizes ak_dma alone at the slow corner against the
top level's constraints, and ``make dma-seeds`` runs the random tests on 40
further seeds. Neither is part of CI.

.. ============================================================================
.. ak_mem.rst : data memory unit datasheet
.. ============================================================================

==================================
ak_mem Data Memory Unit
==================================

1 Design
========

ak_mem holds the 16 data banks of 1,024 complex words, the address generator
and ownership tag of every bank, the ticket pairs that order jobs and
ownership operations on a bank, and the crossbar between the banks and the 16
stream ports. A complex word holds I in bits 15:0 and Q in bits 31:16.

A bank is four sub-banks of 256 x 32 single-port RAM. Word address ``a``, with
base-4 digits d4 to d0, is placed in sub-bank (d0 + d1 + d2 + d3 + d4) mod 4
at row ``a >> 2``. Four addresses that differ only in one base-4 digit fall
in four different sub-banks.

A stream port is connected to a bank by a job, and the bank's own address
generator then produces the addresses of that stream. Two side paths reach a
bank without a connection: capture writes from the front end and scalar
accesses from the controller and from APB. Capture writes have priority over
scalar accesses, which have priority over the stream.

2 Ports
=======

The ports of ``ak_mem`` are listed below. Arrays are packed and indexed by
stream port (``port_e``), bank, unit, sample port or capture channel.
``port_e`` numbers the stream ports in the order of the table of section 4.1,
from CMAC0_A = 0 to DMA_TO = 14 and DMA_FROM = 15.

.. list-table:: ak_mem ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous active-low reset
   * - ``i_strm_req[16]``
     - in
     - ``strm_req_t``
     - Read ready and write beats of each stream port
   * - ``o_strm_rsp[16]``
     - out
     - ``strm_rsp_t``
     - Read beats, write ready and status of each stream port
   * - ``i_strm_ctl[16]``
     - in
     - ``strm_ctl_t``
     - Load and drop of each stream port
   * - ``i_dma_wr_bank``
     - in
     - 4 bits
     - Bank of the write beat on the DMA to-bank port
   * - ``i_job_valid[6]``, ``i_job_ready[6]``, ``i_job``
     - in
     - ``job_t``
     - Job issue, a ticket is taken when valid and ready are both high
   * - ``i_own_op``
     - in
     - ``own_op_t``
     - Ownership operation issue, one-cycle pulse
   * - ``o_bank_stat[16]``
     - out
     - ``bank_stat_t``
     - Owner, final owner, home and tickets of each bank, registered
   * - ``o_ev_post[16]``
     - out
     - ``ev_post_t``
     - BANK event of each bank to the group it was handed to
   * - ``i_kill``, ``o_kill_ack``
     - in, out
     - ``kill_t``, logic
     - Abort of a group and its acknowledge
   * - ``i_cap_wr[5]``, ``i_cap_chan[5]``
     - in
     - ``cap_wr_t``, 1 bit
     - Capture write of each sample port and the channel of that port
   * - ``i_cap_own[2]``
     - in
     - ``cap_own_t``
     - Ring bind, hand-over and unbind of each capture channel
   * - ``o_chan_home[2]``
     - out
     - logic
     - Every bank whose home is the channel is owned by it with no ticket
       outstanding and no return owed. It is registered and still high in
       the cycle after a hand-over.
   * - ``i_ctl_scalar_req``, ``o_ctl_scalar_rsp``
     - in, out
     - ``scalar_req_t``, ``scalar_rsp_t``
     - Controller loads and stores
   * - ``i_dbg_scalar_req``, ``o_dbg_scalar_rsp``
     - in, out
     - ``scalar_req_t``, ``scalar_rsp_t``
     - APB accesses to the banks
   * - ``i_reg_req``, ``o_reg_rsp``
     - in, out
     - ``bus_req_t``, ``bus_rsp_t``
     - Bank registers (section 8)

No port accepts a transfer in a cycle in which ``i_rst_n`` is sampled low.
Reset clears every owner, home and ticket, every connection and every queue
of the unit. The bank contents are kept.

The unit has one parameter, shown in the following table.

.. list-table:: ak_mem parameter
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``BANKS``
     - 16 (``NUM_BANK``)
     - Number of banks built

A build with ``BANKS`` = 4 is made for layout only. It keeps the sub-bank
map, the 16 stream ports, the crossbar and one address generator per bank,
and ``o_bank_stat`` and ``o_ev_post`` have ``BANKS`` entries. Jobs, accesses
and register writes in such a build must name banks below ``BANKS``. The top
level, the tests and the proofs use the default.

3 Address generation
====================

3.1 Elements, beats and lanes
-----------------------------

A stream moves N complex words, its elements, numbered e = 0 to N - 1. N is
the descriptor's count field, with 0 meaning 1,024. Counts above 1,024 are
used as given. Element e travels in beat ``e div 4``, lane ``e mod 4``, in
both directions and in every mode. A read stream delivers ceil(N/4) beats.
``rd_mask`` has a lane set for every element of the beat, so only the last
beat can be partial, and that beat carries ``rd_last``. A write stream takes
ceil(N/4) beats in the same order. A lane whose ``wr_mask`` bit is clear is
not written, and its element is consumed all the same.

3.2 Mode arguments
------------------

The descriptor's 11-bit step field is the signed step in strided and circular
mode and holds the mode argument otherwise, as the following table shows. In
the table, s is the step field taken as a signed number from -1,024 to 1,023.

.. list-table:: Use of the step field
   :header-rows: 1

   * - Mode
     - Step bits
     - Meaning
   * - 0 linear
     - none
     - Ignored
   * - 1 strided
     - 10:0
     - Signed step s
   * - 2 circular
     - 10:0
     - Signed step s
   * - 3 indirect
     - 9:0
     - Index table base t. Bit 10 is ignored.
   * - 4 bit-reversed
     - 3:0
     - Reversal width w in bits, 1 to 10
   * - 5 digit-reversed
     - 2:0
     - Reversal width d in base-4 digits, 1 to 5
   * - 6 FFT stage
     - 2:0, 5:3, 6
     - Size exponent S (N = 4^S, 1 to 5), operand digit p (0 to S - 1),
       reversal flag r

Mode 7 is reserved. A mode 7 descriptor, and a descriptor whose argument lies
outside the range of the table, is a bounds fault at element 0.

3.3 Address sequences
---------------------

The address a(e) of element e in each mode is given below. Every sum is taken
as an exact integer, so an address can leave the bank and is then caught by
the bounds check. rev_w(x) reverses the w low bits of x, and drev_d(x)
reverses the d low base-4 digits of x.

.. list-table:: Address of element e
   :header-rows: 1

   * - Mode
     - a(e)
   * - 0 linear
     - base + e
   * - 1 strided
     - base + e * s
   * - 2 circular
     - (lo + o(e)) mod 1,024, with o(e) defined below
   * - 3 indirect
     - base + x(e), where x(e) is bits 15:0, unsigned, of the word at
       address t + e of the same bank
   * - 4 bit-reversed
     - base + (e - (e mod 2^w)) + rev_w(e mod 2^w)
   * - 5 digit-reversed
     - base + (e - (e mod 4^d)) + drev_d(e mod 4^d)
   * - 6 FFT stage
     - base + f(e), with f(e) defined below

In circular mode the window runs from lo up to hi and may wrap at the bank
edge, so its length is L = ((hi - lo) mod 1,024) + 1 and it holds the
addresses (lo + i) mod 1,024 for i = 0 to L - 1. The offset starts at
o(0) = (base - lo) mod 1,024 and advances as o(e + 1) = (o(e) + s) mod L,
where mod gives a result from 0 to L - 1. A window of lo = 1,020 and hi = 3
therefore holds words 1,020 to 1,023 and 0 to 3.

In FFT stage mode the element is split into butterfly b = e div 4 and operand
m = e mod 4, and the operand digit p is inserted into b:

   g(e) = (b div 4^p) * 4^(p+1) + m * 4^p + (b mod 4^p)

With r = 0, f(e) = g(e). With r = 1, f(e) = (g(e) - (g(e) mod 4^S)) +
drev_S(g(e) mod 4^S). One beat therefore carries the four operands of one
radix-4 butterfly, which differ only in digit p, or in digit S - 1 - p when
r = 1. A stage of an N-point transform has count N.

In indirect mode every table word is read before the data access of its
element. A write stream that overwrites its own index table gives
addresses that depend on that timing, so software must keep the table outside
the written range.

3.4 Bounds check
----------------

Every element is checked before it is accessed. In every mode except
circular, element e faults if a(e) < 0, a(e) > 1,023, a(e) < lo or
a(e) > hi. A window with lo > hi is empty in these modes, so every element
faults. In indirect mode element e also faults if t + e > 1,023. In circular
mode the addresses lie in the window by construction, and element 0 faults if
o(0) >= L or if 4 * abs(s) > L. The argument faults of section 3.2 are faults
of element 0.

Let f be the lowest faulting element. No element at or after f is read or
written. Elements before f may or may not be accessed, and a read stream that
faults never delivers ``rd_last``. ``fault`` is set in the port response
once the generator reaches f, stays set until the port is dropped or loaded
again, and ``idle`` is set with it. The unit completes its job with status
CST_BOUNDS, and the scheduler aborts the group.

3.5 Rate
--------

A linear stream reads or writes aligned groups of four addresses (4k to
4k + 3), which always fall in four sub-banks, and the port realigns them to
lanes. It moves four elements per cycle from any base address, and a partial
first or last group costs no extra cycle. A circular stream with s = 1 works
the same way. Its groups are also cut at the window end, so each pass over
the window costs at most one extra cycle.

Every other mode works on the four elements of one beat at a time. In each
cycle the generator issues the longest run of the beat's remaining lanes, in
lane order, whose addresses lie in distinct sub-banks, so a beat takes one to
four cycles. The following patterns take one cycle per beat:

* FFT stage with base a multiple of 4^S,
* digit-reversed with base a multiple of 4^d,
* bit-reversed with w even and base a multiple of 2^w,
* strided with s = 4^k for k = 0 to 4 and base a multiple of 4^(k+1).

Equal addresses fall in one sub-bank, so a step of 0 takes four cycles per
beat. Indirect mode reads the four index words of a beat by the same rule, waits
for them, and then accesses the data, so it needs at least four cycles per
beat.

A capture write or scalar access to the bank stalls the stream for the cycle
in which it uses the bank. No element is lost or repeated by a stall.

4 Streams and crossbar
======================

4.1 Port map
------------

Descriptor slot i of a job of unit u is served on the following stream port.

.. list-table:: Descriptor slot to stream port
   :header-rows: 1

   * - Unit
     - Slot 0
     - Slot 1
     - Slot 2
     - Slot 3
   * - CMAC0
     - CMAC0_A
     - CMAC0_B
     - CMAC0_D
     - none
   * - CMAC1
     - CMAC1_A
     - CMAC1_B
     - CMAC1_D
     - none
   * - CALU
     - CALU_A
     - CALU_B
     - CALU_D
     - none
   * - VIT
     - VIT_IN
     - VIT_OUT
     - none
     - none
   * - BIT
     - BIT_IN
     - BIT_OUT
     - BIT_TAB
     - none
   * - DMA
     - DMA_TO when dir = 1, DMA_FROM when dir = 0
     - none
     - none
     - none

A ticket of a slot without a port is skipped as soon as it is served, because
no stream of the job can use that bank.

4.2 Connection control
----------------------

A unit starts a job once the bank of every named slot serves the job's
ticket. It then sends ``load`` on each of the job's ports, with the
descriptor of that slot. ``load`` connects the port to ``desc.bank`` and
starts the bank's generator. A ``load`` on a port already connected to that
bank restarts the generator with the new descriptor and keeps the
connection, which is how a unit reverses the direction of a bank between two
passes. The unit waits for ``idle`` before such a reload, because a reload
abandons the remaining elements of the old stream.

At the end of the job the unit sends ``drop``, with ``desc.bank`` set, on
every port that was loaded for the job. ``drop`` disconnects the port and
advances the bank's serving count. Remaining elements are abandoned and
writes not yet in the RAM are squashed, so a unit drops a write port only
after ``idle``. A unit drops exactly the ports loaded for the job, also when
the job is stopped by an abort, because ak_mem waits for that drop before it
serves the bank's next ticket. ``load`` and ``drop`` are one-cycle pulses
and never both high on one port.

A job with ``fast`` = 1 is started by ak_mem: in the cycle after the issue
every named port is loaded with its descriptor, and the unit sends no
``load`` for its first pass.

A bank is connected to at most one port. The DMA to-bank port is the one
port that can hold several banks at once, one per active descriptor. Its
write beat goes to the bank named by ``i_dma_wr_bank``, and its ``wr_ready``,
``idle``, ``fault`` and ``wr_last`` are those of that bank.

4.3 Handshakes and status
-------------------------

A read beat (``rd_valid``, ``rd_mask``, ``rd_data``, ``rd_last``) is held
until it is taken with ``rd_ready``. A write beat is taken when
``wr_valid`` and ``wr_ready`` are both high. ``wr_ready`` does not depend on
``wr_valid``. The status fields are the following.

.. list-table:: Stream status
   :header-rows: 1

   * - Field
     - Meaning
   * - ``idle``
     - High when the port is not connected, or its generator has finished or
       faulted, every write has reached the RAM and every read beat has been
       taken
   * - ``wr_last``
     - One-cycle pulse when the last write of the count reaches the RAM.
       ``idle`` rises in the same cycle.
   * - ``fault``
     - Bounds fault (section 3.4), held until the next load or drop

A read element reaches its port four cycles after its address is issued.
The pipeline stages are the generator's group register, the sub-bank
selection register, the RAM, the bank FIFO and the port register, so the
crossbar, the sub-bank permutation and the RAM access are registered
separately. The generator spends one cycle after the load on the
descriptor's derived values, and a strided stream, or a circular stream with
s other than 1, four more to set up its lane accumulators.

5 Side paths
============

5.1 Capture writes
------------------

Each sample port writes one word per cycle at most, with its own bank and
word address, and wins its sub-bank against every other access. A write is
accepted when the bank's home is the capture channel of the sample port
(``i_cap_chan``), whoever owns the bank at that time, so the packet group can
read the ring while capture goes on. Any other capture write is dropped, and
an assertion flags it. Two capture writes to one sub-bank in one cycle are
an error of the front end. The lower sample port wins and an assertion flags
the other.

5.2 Scalar accesses
-------------------

The controller and APB reach a bank one word at a time. A request is held
with ``valid`` until ``ready``, and every taken request, a write too, gets
exactly one ``rvalid`` later, with ``rdata`` for a read. The one exception is
a controller request whose group is killed, which the controller withdraws
in the first kill cycle if it has not been taken (interface specification,
section 8). A request taken before the kill is served as usual, and its bank
cycle falls before any bank of the group has gone home. A controller request
(``debug`` = 0) is served when its group is the bank's current owner. If the
group is only the owner after pending operations, the response has
``wait_handover`` set and the access is not made, so the context retries. In
any other case the response has ``deny`` set. APB requests (``debug`` = 1)
are always served. A write with a partial strobe is a read-modify-write of
the word. When both ports request in one cycle, the controller goes first.
One request is served at a time. Its response comes three cycles after the
cycle in which it is taken for a word write, five for a read, six for a
partial-strobe write and two for a refused request, plus one cycle each time
a capture write takes the sub-bank. The outcome of a scalar access and a
stream to one word in the same cycles is free, because scalar accesses take
no ticket.

6 Ownership and tickets
=======================

6.1 Owner, home and operations
------------------------------

Every bank has an owner (FREE, a task group or a capture channel), a home
(FREE or a capture channel) and a final owner, which is the owner after every
pending operation. Operations change the owner as the following table shows.
An operation that hands a bank to a group posts BANK to that group on the
bank's ``o_ev_post`` slot in the cycle after it takes effect, and a served
``claim`` posts BANK to the claiming group.

.. list-table:: Ownership operations
   :header-rows: 1

   * - Operation
     - Source
     - Effect
   * - claim by g
     - ``i_own_op``, ticketed
     - owner = g
   * - give by g to h
     - ``i_own_op``, ticketed
     - owner = h
   * - release by g
     - ``i_own_op``, ticketed
     - owner = home
   * - bind to channel c
     - ``i_cap_own`` BIND or ``BANK_CTRL``
     - A FREE bank with home FREE and no ticket gets owner = home = c
   * - hand-over of channel c to g
     - ``i_cap_own`` HAND
     - Every bank owned by c with no ticket gets owner = g
   * - unbind channel c
     - ``i_cap_own`` UNBIND or ``BANK_CTRL``
     - A bank with home c gets home FREE, and owner FREE if c owns it

6.2 Tickets
-----------

Each bank has a ticket pair of 3-bit counts, ``ticket_next`` and
``ticket_serve``. A job issue takes ``ticket_next`` of every bank that it
names, and an ownership operation takes the ticket of its bank, in the clock
edge that ends the issue cycle. ``ticket_next``, ``owner_final``,
``ticket_full`` and ``quiet`` in ``o_bank_stat`` are updated at that same
edge, so the next issue sees them. At most four tickets are outstanding, and
``ticket_full`` is set at four. ``quiet`` is set when no ticket is
outstanding.

The serving ticket is handled as follows:

* an ownership operation takes effect and the count advances in the next
  cycle,
* a job waits for its unit, which starts it by loading its ports, and the
  count advances when the job's port on the bank is dropped,
* a ticket marked void by an abort, or a job slot without a port, is
  skipped if the job was never started.

One ticket is served per bank per cycle at most.

6.3 Fast start
--------------

For a job with ``fast`` = 1 the controller has checked that the unit is idle
and that every named bank is quiet with the issuing group as final owner.
ak_mem takes the tickets, which are then being served, and loads the ports
in the next cycle, so the connection is live one cycle after the issue.

7 Abort
=======

ak_mem registers ``i_kill`` and acts on it one cycle after it rises. From
then on, while the kill is high, jobs and ownership operations of g are
ignored, and in that first cycle ak_mem does the following:

* every outstanding job ticket of g is marked void,
* every port connected for a job of g is disconnected, its generator is
  stopped and its writes not yet in the RAM are squashed,
* every outstanding claim by g and give to g becomes a release to home,
  the one whose ticket is served in that cycle included,
* every bank whose final owner is g gets final owner = home,
* every bank that g owns owes a return, which takes effect when the tickets
  issued before the kill have been served. The return sends the bank home
  only if its owner has not changed since the kill, which is the owner tag
  of g in its old epoch. ak_mem keeps no epochs, and no ticket served after
  the kill can give the bank back to g, so an unchanged owner stands for the
  old epoch.

While the kill is high, a give toward g that another group issues is ticketed
as a release to home. A capture hand-over is taken only for a ring with no
ticket outstanding and no return owed (``o_chan_home``), which
``a_hand_quiet`` asserts, and ak_dfe waits for ``o_chan_home`` before it
hands the ring over.

A capture hand-over toward g is also taken as a release to home, as if it had
been served just before the kill, in every cycle in which ak_mem acts on the
kill (from the cycle after the first kill cycle to the cycle after
``i_kill`` falls). The ring then stays with its channel, no bank event is
posted and no return is owed, so the hand-over cannot hold back the
acknowledge. A hand-over that reaches ak_mem in the first kill cycle, before
ak_mem has registered the kill, gives the ring to g, and the ring then owes
its return like every other bank of g.

Gives and releases that g issued before the kill keep their tickets and take
effect in ticket order, so a bank that g gave to h before the kill reaches h
with h's queued jobs behind it. Tickets of other groups are not touched.

A void job that its unit had started keeps its ticket until the unit drops
the job's ports (section 4.2). ``o_kill_ack`` is high while ``i_kill`` is high
and, one cycle earlier, no port was connected for g, no bank was owned by g
and no started job of g held a ticket. Here g stands for every group of the
set that ``i_kill.groups`` names.

The acknowledge rises at most 20 cycles after the first kill cycle
(``MEM_ACK_MAX``), which ``a_kill_ack_bound`` asserts. The bound holds when
every unit sends the drops of a stopped job within ``KILL_UNIT_MAX`` = 8
cycles of the first kill cycle. A bank owned by g has only tickets of g ahead
of the point where it leaves g, because the tickets of other groups were
issued before g became its final owner and were served before the bank
reached g. Those tickets are void jobs, skipped one per cycle, stopped jobs,
served when their drops arrive, and gives and releases of g. With at most
four tickets per bank the last one is served by cycle 14, the return takes
effect a cycle later, and the registered acknowledge follows, within 17
cycles.

8 Registers
===========

The bank registers lie at offset 0xA00 to 0xAFF of the register space
(0x2_0A00 to 0x2_0AFF). Bank b has a status and a control register. The
kind fields use 0 for FREE, 1 for a task group and 2 for a capture channel.
The register bus is always ready and answers every taken request in the next
cycle. An unmapped offset, a write to a read-only register and a control
write that is not allowed answer with ``err`` and have no effect.

.. list-table:: Bank registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0xA00 + 8b
     - BANK_STAT
     - RO
     - Owner, final owner, home and tickets of bank b
   * - 0xA04 + 8b
     - BANK_CTRL
     - RW
     - Home binding of bank b
   * - 0xA80
     - CHAN_HOME
     - RO
     - Bit c set when every home bank of channel c is back

The fields of BANK_STAT are listed below.

.. list-table:: BANK_STAT fields
   :header-rows: 1

   * - Bits
     - Field
   * - 4:0
     - OWNER_ID
   * - 6:5
     - OWNER_KIND
   * - 12:8
     - FINAL_ID
   * - 14:13
     - FINAL_KIND
   * - 20:16
     - HOME_ID
   * - 22:21
     - HOME_KIND
   * - 26:24
     - TICKET_NEXT
   * - 30:28
     - TICKET_SERVE

BANK_CTRL reads back bit 8 set when the home is a channel and bit 0 as that
channel. A write with bit 8 set binds the bank to channel bit 0, which is
allowed when the bank is FREE with home FREE and no ticket. A write with
bit 8 clear unbinds it, which is allowed when the home channel owns the bank.

9 Decisions beyond the interface specification
===============================================

The interface specification leaves the following open, and ak_mem decides
them as stated:

* the FFT stage mode follows the butterfly order that ak_cmac needs
  (section 3.3),
* a capture write is accepted by the bank's home rather than its current
  owner, because capture goes on after the ring is handed to the packet
  group, and ``i_cap_chan`` names the channel of each sample port,
* a unit drops every port that was loaded for a job, including after an
  abort, and ak_mem keeps such a job's ticket until that drop,
* a job or ownership operation of a group that is being killed is ignored,
  but a bind (``i_cap_own`` BIND or ``BANK_CTRL``) is still refused in a
  cycle in which such an issue names the bank,
* a claim or give toward an aborted group is served as a release to home,
  and the return of the aborted group's banks is placed after the tickets
  issued before the kill, the order that the protocol model in
  ``dv/protocol`` uses.

10 Verification
===============

The unit testbench (``dv/unit/mem/tb_mem.sv``) drives every port of ak_mem.
Its model, written from this document, gives the address sequence and the
first faulting element of every descriptor and keeps an image of every bank.
The tests are listed below and run with ``make test TESTS='mem_*'``.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - What it checks
   * - ``modes``
     - 1,000 random descriptors of every mode in both directions, with
       random backpressure, lane masks, split beats and bounds faults
   * - ``rate``
     - Linear streams from every base alignment, FFT stages of every size,
       digit and reversal, and strided streams with steps of 4^k at one beat
       per cycle, circular unit-step streams that wrap at the bank edge, a
       split stream, and the load to first beat latency
   * - ``conc``
     - Four streams on four banks at once with capture writes on two ring
       banks, a hand-over, a circular read that wraps at the bank edge and
       debug reads that stall a stream
   * - ``scalar``
     - Owner, pending hand-over and refused accesses, partial strobes
   * - ``own``
     - Ticket limit, give with its BANK event, the two abort sequences of
       section 7, an abort during a write stream, two DMA banks on one port,
       a reload that reverses a bank, a slot without a port and the fast
       start
   * - ``rand_own``
     - Random claims, gives, releases, jobs, hand-overs and aborts by four
       groups on four banks against the model's final owners, with the owner
       checked at the start of every job
   * - ``regs``
     - Register fields, bind, unbind and refused writes
   * - ``reset``
     - Reset during a write stream and an access in the first cycle after it
   * - ``all``
     - Every test above in sequence, also from a random initial state
   * - ``kill_hand``
     - A ring hand-over to a group being killed, at 0, 1, 2, 3 and 6 cycles
       after the first kill cycle, each ending with the ring at its channel
       and the acknowledge within the release limit, and with no bank event
       to the group for a hand-over that ak_mem takes under the kill

The following results were measured by these tests.

.. list-table:: Measured results
   :header-rows: 1

   * - Quantity
     - Result
     - Test
   * - Linear stream, 256 elements, any base
     - 64 beats in 64 cycles
     - ``mem_rate_seed_amber``
   * - FFT stage, base a multiple of N
     - N/4 beats in N/4 cycles
     - ``mem_rate_seed_amber``
   * - Load to first read beat
     - 8 cycles
     - ``mem_rate_seed_amber``
   * - Kill to acknowledge, with a job to drop
     - 8 cycles, against 64
     - ``mem_own_seed_amber``

The unit was also built alone for the period less 278 ps with
``make synth-margin-mem`` and timed at the 2.78 ns period on its data paths
with ``tools/timing.sh ak_mem 278 build/infra/synth_margin/ak_mem.v``. The
result is shown below against the target of no endpoint under 278 ps.

.. list-table:: Timing of the unit alone
   :header-rows: 1

   * - Build
     - Cells
     - Worst slack
     - Endpoints under 278 ps
   * - ``BANKS`` = 16
     - 282,919
     - 195.9 ps (``u_scalar.req_r`` into the generator's ``cur_r``)
     - 126, all from ``u_scalar.req_r`` into the generators' ``cur_r``,
       ``run_r`` and ``grp_addr_r``

The target is missed, and the miss is listed in the known-issues list.

A capture write to a bank that is not bound to the writing channel, and two
capture writes to one sub-bank in one cycle, stop the simulation by
assertion, so no test drives them.

.. ============================================================================
.. interface.rst : Angklung-BBP port, register and instruction interface
.. ============================================================================

==========================================
Angklung-BBP Interface Specification
==========================================

1 Overview
==========

Angklung-BBP is seen by the system through five sample ports, four gain words,
an APB4 subordinate, an AXI4 manager and one interrupt line. Software sees a
20-bit address map that is the same from APB and from the controller. Receive
programs run on the controller in eight hardware contexts and drive the
execution units with vector jobs. This document gives everything that can be
observed at those ports, in that address map and in the instruction set. Unit
behaviour that a job selects (operations, arithmetic, address sequences) is
specified in the unit documents under ``doc/units``, which are part of this
specification.

2 Ports
=======

2.1 Clock and reset
-------------------

There is one clock and one reset. Every input is sampled and every output is
driven on the rising edge of ``i_clk``.

.. list-table:: Clock and reset
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Core clock, 360 MHz
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous active-low reset of the whole block, AXI4 included

2.2 Sample ports and gain
-------------------------

The following table lists the radio-side ports. Port index ``p`` runs from 0
to 4.

.. list-table:: Sample and gain ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_sample_valid[p]``
     - in
     - 1
     - One sample is present in this cycle. There is no backpressure.
   * - ``i_sample_i[p]``
     - in
     - 12
     - In-phase sample, two's complement
   * - ``i_sample_q[p]``
     - in
     - 12
     - Quadrature sample, two's complement
   * - ``o_gain_word[k]``
     - out
     - 6
     - Gain word ``k`` (0 to 3), unsigned
   * - ``o_gain_strobe``
     - out
     - 1
     - Pulses for one cycle in the cycle in which any gain word changes

A sample is stored in a bank as one 32-bit complex word, I in bits 15:0 and
Q in bits 31:16, each left-justified (the 12-bit value shifted left by four,
low four bits zero).

2.3 APB4 subordinate
--------------------

The APB4 port follows the AMBA APB protocol with ``PREADY`` and ``PSLVERR``.
The following table lists its signals.

.. list-table:: APB4 ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_apb_psel``
     - in
     - 1
     - Select
   * - ``i_apb_penable``
     - in
     - 1
     - Access phase
   * - ``i_apb_pwrite``
     - in
     - 1
     - Write
   * - ``i_apb_paddr``
     - in
     - 20
     - Byte address, word aligned
   * - ``i_apb_pwdata``
     - in
     - 32
     - Write data
   * - ``i_apb_pstrb``
     - in
     - 4
     - Byte strobes
   * - ``i_apb_pprot``
     - in
     - 3
     - Protection, ignored
   * - ``o_apb_pready``
     - out
     - 1
     - Transfer done
   * - ``o_apb_prdata``
     - out
     - 32
     - Read data
   * - ``o_apb_pslverr``
     - out
     - 1
     - Error response

An access to an unmapped address, a write to a read-only register, an access
with ``paddr[1:0]`` not zero, and a partial-strobe write to anything other
than ITCM, DTCM or a bank completes with ``PSLVERR`` set and no effect. A
read with an error returns zero. Wait states are inserted where an access
shares a memory with the controller or a stream, so software must not assume
a fixed ``PREADY`` latency.

2.4 AXI4 manager
----------------

The AXI4 manager has 32-bit addresses, 128-bit data and 4-bit IDs. All five
channels are present with the usual signal names (``o_axi_awvalid``,
``i_axi_awready``, ``o_axi_awid``, ``o_axi_awaddr``, ``o_axi_awlen``,
``o_axi_awsize``, ``o_axi_awburst``, ``o_axi_wvalid``, ``i_axi_wready``,
``o_axi_wdata``, ``o_axi_wstrb``, ``o_axi_wlast``, ``i_axi_bvalid``,
``o_axi_bready``, ``i_axi_bid``, ``i_axi_bresp``, ``o_axi_arvalid``,
``i_axi_arready``, ``o_axi_arid``, ``o_axi_araddr``, ``o_axi_arlen``,
``o_axi_arsize``, ``o_axi_arburst``, ``i_axi_rvalid``, ``o_axi_rready``,
``i_axi_rid``, ``i_axi_rdata``, ``i_axi_rresp``, ``i_axi_rlast``). The
DMA unit drives it, and its unit document gives the burst split, the issue
rules and the timing. The following rules hold at the port:

* Bursts are INCR with size 16 bytes, from 1 to 16 beats, at addresses that
  are multiples of 16, and never cross a 4 KB boundary.
* The ID of every burst is the number of the context that issued the job
  (0 to 7), so ID bit 3 is always zero. The subordinate must return read
  data and write responses in order within an ID, and may interleave the
  read data of different IDs beat by beat.
* Write data follows the order of the write bursts, and a burst's first
  beat is never offered before its write address. WSTRB covers exactly the
  bytes of the transfer.
* A valid, once raised, stays high with its payload unchanged until the
  handshake. ``o_axi_rready`` is low only while the DMA read buffer is full,
  and ``o_axi_bready`` is high in every cycle out of reset.
* OKAY and EXOKAY are success. SLVERR and DECERR abort the issuing
  context's group (section 8), unless the response belongs to a burst
  whose transfer was already stopped (section 11.2).
* At most eight read bursts and eight write bursts of running transfers are
  outstanding. After an abort the subordinate may also hold bursts of the
  aborted transfers, whose data and responses are discarded by ID.

``CTRL.DMA_STOP`` stops the issue of new bursts and ``STATUS.DMA_IDLE``
reports that no burst is outstanding, for a reset of the block alone
(section 3).

2.5 Interrupt
-------------

``o_irq`` is a level, high while any bit of ``IRQ_STATUS`` is set whose
``IRQ_ENABLE`` bit is set.

3 Reset
=======

While ``i_rst_n`` is low and in the cycle in which it is sampled low, the
block accepts no transfer. ``o_apb_pready`` is low, every AXI valid is low,
``o_axi_rready`` and ``o_axi_bready`` are low, samples are ignored, ``o_gain_strobe`` is low, the gain words are zero and
``o_irq`` is low. At the first rising edge at which ``i_rst_n`` is sampled
high the block leaves reset, and an APB access or a sample presented in that
same cycle is accepted normally. A reset has no minimum length, and one edge
with ``i_rst_n`` sampled low resets the whole block.

``i_rst_n`` is also the reset of the AXI4 interface, so the subordinate must
be reset with the block. Where the system resets the block alone, software
first sets ``CTRL.DMA_STOP``, waits until ``STATUS.DMA_IDLE`` reads one, and
then asserts ``i_rst_n``. No burst is then outstanding at the subordinate.

After reset every context is IDLE, every bank is FREE with home FREE, every
task group is unarmed with epoch zero, every counter is zero, every capture
channel is disabled and every interrupt enable is clear. ITCM, DTCM, the
data banks and the register files are not cleared by reset and must be
written before they are read.

4 Address map
=============

The controller's loads and stores and APB accesses use the same map. Any
address of 0x10_0000 or above, seen by the controller, is out of range.

.. list-table:: Address map
   :header-rows: 1

   * - Range
     - Size
     - Contents
     - Controller access
     - APB access
   * - 0x0_0000 to 0x0_3FFF
     - 16 KB
     - ITCM
     - fetch only
     - read, write with strobes
   * - 0x1_0000 to 0x1_1FFF
     - 8 KB
     - DTCM
     - byte, half, word
     - read, write with strobes
   * - 0x2_0000 to 0x2_0FFF
     - 4 KB
     - Registers (section 7)
     - word
     - word
   * - 0x8_0000 to 0x8_FFFF
     - 64 KB
     - Data banks, 4 KB each, word ``w`` of bank ``b`` at 0x8_0000 + 0x1000 b + 4 w
     - word, owner only
     - read, write with strobes

Any other address is unmapped. A controller access that is unmapped, out of
range, a data access to ITCM, or a sub-word access to registers or banks is
an access fault. A controller access whose address is not a multiple of its
size is a misaligned fault.

5 Controller programming model
==============================

5.1 Contexts
------------

The controller runs RV32IMC with Zicsr in eight hardware contexts, numbered
0 to 7. Each context has its own registers x1 to x31, its own PC, two
hardware loop levels, four stream descriptors, four parameter words, four
result slots and a fault record. A context is bound to one of 32 task groups
through ``CTX_GROUP``.

A context is in one of five states.

.. list-table:: Context states
   :header-rows: 1

   * - State
     - Meaning
   * - IDLE
     - Not started. Reset state.
   * - READY
     - Can be picked to run.
   * - RUNNING
     - Issuing on the controller. At most one context is RUNNING.
   * - WAITING
     - Waiting for an event in its wait mask, a unit count, or a resource.
   * - HALTED
     - Stopped by debug control or ``ebreak``.

Writing START to ``CTX_CTRL`` of an IDLE or HALTED context loads its PC from
``CTX_PC``, zeroes x1 to x31, loads x2 from ``CTX_SP``, clears its loops,
descriptors, parameters, result slots and pending events, and makes it READY.
The fault record keeps the context's last fault until the next one, through
START and abort restarts alike, and is cleared only by reset.

5.2 Picking the next context
----------------------------

A context gives up the controller only at a yield, at a wait that finds
nothing pending, at a retry (below), at a fault, and when halted. The next
context is the first of the READY contexts in this order:

1. The earliest absolute deadline of its group, compared modulo 2^32 as
   ``(a - b)`` taken as a signed 32-bit number. Contexts of unarmed groups
   rank after all armed ones. Armed deadlines must lie less than 2^31 cycles
   apart. For a pair exactly 2^31 apart the lower context number ranks
   first.
2. The lower period class of its group.
3. The higher priority of its group.
4. The lower context number.

At a plain ``yield`` the yielding context competes as if READY. If it ranks
first it continues with the next instruction and no switch takes place. At a
``wait``, a retry, a fault and a halt the leaving context never competes. When
no context is READY the controller idles until one is.

A yield in ID at cycle t has the next context fetching at t+1 and its first
instruction issuing from EX at t+3, and in any case by t+4.

5.3 Retry
---------

Some instructions cannot finish at once without stalling other contexts. In
these cases the instruction is not retired, the context leaves the controller
in WAITING, and it becomes READY again when the resource may have become
free. It then re-executes the same instruction. The cases are:

* a job issue whose unit queue is full or one of whose banks already has four
  outstanding tickets,
* an ownership operation whose bank has four outstanding tickets,
* a scalar bank access whose bank is pending a hand-over to the context's
  group,
* a divide or remainder while the divider serves another context,
* ``wait`` with no event of its mask pending, and ``vwait`` with a named unit
  count above zero.

A retried instruction is executed exactly once, so its architectural effect
is the same as if it had run without waiting.

5.4 Faults
----------

A fault squashes the faulting instruction and the younger instructions of the
same context. It records the cause, the PC and a value in the context's fault
record, and requests an abort of the context's group with cause FAULT. The
instructions of other contexts continue.

.. list-table:: Fault causes
   :header-rows: 1

   * - Code
     - Name
     - Cause
     - Value recorded
   * - 1
     - ILLEGAL
     - Illegal or unsupported instruction, ``ecall``, a CSR write to a
       read-only CSR, a job to a unit that is not built
     - Instruction bits
   * - 2
     - MISALIGN
     - Load or store address not a multiple of its size, jump or branch
       target not a multiple of 2
     - Address
   * - 3
     - ACCESS
     - Unmapped, out of range, data access to ITCM, sub-word access to
       registers or banks, fetch outside ITCM
     - Address
   * - 4
     - BANK_OWNER
     - A job or ownership operation naming a bank whose owner after pending
       operations is not allowed (section 6.5)
     - Bank number
   * - 5
     - BANK_TWICE
     - A job naming one bank in two of its descriptors
     - Bank number
   * - 6
     - SCALAR
     - A scalar bank access by a group that is neither the owner nor pending
       owner
     - Address
   * - 7
     - EBREAK
     - ``ebreak``. The context is HALTED and no abort is requested.
     - PC

5.5 CSRs
--------

The controller implements the following CSRs. Every other CSR number, and any
write to these, is an illegal instruction. ``csrrs`` and ``csrrc`` with
``rs1`` = x0 and ``csrrsi`` and ``csrrci`` with a zero immediate are reads.

.. list-table:: CSRs
   :header-rows: 1

   * - Number
     - Name
     - Value
   * - 0xC00
     - cycle
     - Free-running time, the same 32-bit count as ``TIME``
   * - 0xC01
     - time
     - Same as cycle
   * - 0xC80, 0xC81
     - cycleh, timeh
     - Zero
   * - 0xC02, 0xC82
     - instret, instreth
     - Low and high halves of a 64-bit count of the instructions retired by
       this context since its last START or abort restart, not counting the
       reading instruction
   * - 0xF14
     - mhartid
     - Context number
   * - 0xFC0
     - group
     - Task group of this context
   * - 0xFC1
     - epoch
     - Current epoch of that group

``fence`` and ``fence.i`` execute as no-ops. ``wfi`` is an illegal
instruction.

6 Instruction set extension
===========================

6.1 Encoding
------------

The custom instructions use the four custom major opcodes. Fields named
``rd``, ``rs1`` and ``rs2`` below are register numbers unless the table says
that the field itself is the operand. With the GNU assembler they are written
with ``.insn r`` and ``.insn i``.

.. list-table:: Custom instructions
   :header-rows: 1

   * - Mnemonic
     - Opcode
     - funct3
     - funct7
     - Operands
   * - ``yield``
     - 0x0B
     - 0
     - 0
     - none
   * - ``wait rd, rs1``
     - 0x0B
     - 0
     - 1
     - rs1[15:0] event mask, rd receives the events taken
   * - ``vwait rs1``
     - 0x0B
     - 0
     - 2
     - rs1[5:0] unit mask
   * - ``post rs1``
     - 0x0B
     - 0
     - 3
     - rs1[2:0] target context
   * - ``done``
     - 0x0B
     - 0
     - 4
     - none
   * - ``rearm rs1``
     - 0x0B
     - 0
     - 5
     - rs1 relative deadline in cycles
   * - ``abort rs1``
     - 0x0B
     - 0
     - 6
     - rs1[4:0] task group
   * - ``claim rs1``
     - 0x0B
     - 1
     - 0
     - rs1[3:0] bank
   * - ``give rs1, rs2``
     - 0x0B
     - 1
     - 1
     - rs1[3:0] bank, rs2[4:0] receiving group
   * - ``release rs1``
     - 0x0B
     - 1
     - 2
     - rs1[3:0] bank
   * - ``vres rd``
     - 0x0B
     - 2
     - {clear, word[1:0], slot[1:0]}
     - rd receives the result slot word
   * - ``setdesc rs1, rs2``
     - 0x2B
     - 0
     - descriptor index in bits 1:0
     - rs1 descriptor word 0, rs2 descriptor word 1
   * - ``setparam rs1``
     - 0x2B
     - 1
     - parameter index in bits 1:0
     - rs1 parameter value
   * - ``loop rs1, imm``
     - 0x5B
     - level (0 or 1)
     - I-type
     - rs1 iteration count, imm byte offset of the last body instruction
   * - ``issue``
     - 0x7B
     - unit
     - operation
     - the rd field is the result slot (bits 1:0), the rs1 field is the
       descriptor mask (bits 3:0), the rs2 field must be zero

Any other encoding in the custom opcodes, including a nonzero funct7 bit that
the table does not use, is an illegal instruction. So is an ``issue`` to a
unit that is not built, or whose descriptor mask names a slot for which the
unit has no stream port (slot 3 on CMAC0, CMAC1, CALU and BIT, slots 2 and 3
on VIT, slots 1 to 3 on DMA).

6.2 Task instructions
---------------------

``yield`` ends the context's turn as section 5.2 describes.

``wait`` takes the mask M = rs1[15:0]. If any event of M is pending, rd gets
the pending events of M, those events are cleared, and the context goes on.
Otherwise the context waits (section 5.3) until an event of M is posted and
then re-executes the ``wait``. Events are listed in section 6.7.

``vwait`` takes the unit mask U = rs1[5:0], one bit per unit in the order of
section 6.6. The context goes on once the context's outstanding-job count is
zero for every unit of U, and otherwise waits and retries.

``post`` sets event SW of the target context.

``done`` marks the context's group done: if armed, the slack (absolute
deadline minus time, as a signed number) updates ``GRP_MIN_SLACK``, and the
deadline is disarmed.

``rearm`` arms the context's group with absolute deadline = time + rs1.

``abort`` requests an abort of the named group with cause SW (section 8). A
context that aborts its own group stops at the ``abort``.

6.3 Stream descriptors and parameters
-------------------------------------

``setdesc`` writes descriptor ``n`` of the context from two words.

.. list-table:: Descriptor word 0
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 9:0
     - base
     - First word address
   * - 20:10
     - step
     - Signed step for strided mode, mode argument otherwise
   * - 31:21
     - count
     - Number of complex words, 1 to 1,024 (0 means 1,024)

.. list-table:: Descriptor word 1
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 9:0
     - lo
     - Lowest word address of the window, and circular start
   * - 19:10
     - hi
     - Highest word address of the window, and circular end
   * - 23:20
     - bank
     - Bank number
   * - 26:24
     - mode
     - Address mode: 0 linear, 1 strided, 2 circular, 3 indirect,
       4 bit-reversed, 5 digit-reversed, 6 FFT stage
   * - 27
     - dir
     - Initial direction: 0 the bank is read, 1 the bank is written
   * - 31:28
     -
     - Reserved, write zero

The address sequence of each mode and the bounds check are given in the
memory unit document. ``setparam`` writes parameter word ``n``.

6.4 Job issue
-------------

``issue`` builds one job message from the unit (funct3), the operation
(funct7), the descriptors named by the mask, the four parameter words, the
context, its group and epoch, the group's deadline, and the result slot. Later
``setdesc`` and ``setparam`` do not change an issued job. The operations and
parameters of each unit are specified in its unit document.

The issue takes, for each named bank in descriptor order, the bank's next
ticket. The job starts only when every named bank is serving the job's
ticket, so jobs and ownership operations on one bank take effect in issue
order. When the job completes, normally or not, each of its banks serves its
next ticket.

The issue checks, in this order: a bank named twice (BANK_TWICE fault), a
bank whose owner after pending operations is not the context's group
(BANK_OWNER fault), a full unit queue or a bank with four outstanding tickets
(retry). It increments the context's outstanding-job count of that unit.

Everything else about a job's configuration (its operation, which
descriptors it names, their counts, directions and modes, and its parameter
fields) is checked by the unit when the job starts, against the rules of the
unit document. A job that fails the check completes at once with status 4
(refused) and writes nothing, and the unit goes on with its next job. A
refused job is not a fault and does not abort its group.

6.5 Ownership operations
------------------------

A bank's owner is FREE, a task group or a capture channel, and its home is
FREE or a capture channel. ``claim`` (FREE to own group), ``give`` (own
group to the receiving group) and ``release`` (own group to home) take a
ticket like a job and take effect when served. At issue the owner after
pending operations must be FREE for ``claim`` and the own group for
``give`` and ``release``, and otherwise the instruction is a BANK_OWNER
fault. An operation that hands a bank to a group posts BANK to every context
bound to that group when it takes effect, and a served ``claim`` posts BANK
to the claiming group.

6.6 Units
---------

The unit field of ``issue`` and the unit mask of ``vwait`` use these numbers.

.. list-table:: Units
   :header-rows: 1

   * - Number
     - Unit
     - Stream slots (descriptor 0, 1, 2, 3)
   * - 0
     - CMAC0
     - A, B, D, unused
   * - 1
     - CMAC1
     - A, B, D, unused
   * - 2
     - CALU
     - A, B, D, unused
   * - 3
     - VIT
     - in, out, unused, unused
   * - 4
     - BIT
     - in, out, table, unused
   * - 5
     - DMA
     - bank, unused, unused, unused

CMAC0 and CMAC1 are two instances of the MAC cluster, specified in
``doc/units/ak_cmac.rst``, and run the same jobs on their own stream ports.
CALU is the ALU cluster of ``doc/units/ak_calu.rst``. Its DEMAP job writes
6-bit LLRs one per byte, sign-extended, four to a word, with the first LLR in
bits 7:0, which is the soft input format of VIT and BIT. BIT is the bit
accelerator of ``doc/units/ak_bit.rst``. Its bit streams hold bit ``i`` in
bit ``i mod 32`` of word ``i div 32``, the format in which VIT writes decoded
bits.

6.7 Events
----------

Each context has 16 pending-event bits. An event posted to a group sets the
bit in every context bound to that group.

.. list-table:: Events
   :header-rows: 1

   * - Bit
     - Name
     - Posted by
   * - 0, 1
     - DETECT0, DETECT1
     - Capture channel 0 or 1 trigger, to its packet group
   * - 2, 3
     - WMARK0, WMARK1
     - Capture channel 0 or 1 watermark, to its packet group
   * - 4
     - JOB
     - Completion of a job of this context
   * - 5
     - DMA
     - Completion of a DMA transfer of this context
   * - 6
     - BANK
     - A bank handed to this context's group
   * - 7
     - SW
     - ``post`` or the ``POST`` register
   * - 8 to 11
     - TIMER0 to TIMER3
     - Timer expiry, to the timer's group

An event sets its pending bit at the clock edge that ends the cycle in which
it is posted. A ``wait`` reads the pending bits in its EX cycle, so it takes
an event posted in an earlier cycle and misses one posted in the same cycle.
For a watermark this adds to the front end's own delay from its
``CAP_WMARK`` write, which a controller store makes five cycles before its
retire record (``doc/units/ak_cfg.rst`` section 3.2).

6.8 Result slots
----------------

Every job names one of its context's four result slots. Its completion record
is written to that slot, whatever the order in which jobs complete.
``vres`` reads a slot word: word 0 is the status word, word 1 and word 2 the
two result words. With the clear bit set, the status word's valid bit is
cleared after the read.

.. list-table:: Result status word
   :header-rows: 1

   * - Bits
     - Field
   * - 2:0
     - Unit
   * - 6:4
     - Status: 0 done, 1 aborted, 2 bounds fault, 3 saturated, 4 refused
       (the job's configuration failed the unit's check at its start)
   * - 31
     - Valid: a record has arrived since the last clear

6.9 Hardware loops
------------------

``loop`` sets up loop level 0 or 1 with start = PC + 4, end = PC + imm (the
address of the last body instruction) and count = rs1. When the instruction
at the end address finishes and the loop's count is above one, the count is
decremented and execution continues at the start. A count of zero or one runs
the body once. Level 1 is checked before level 0, so level 1 is the inner
loop when the two share an end address. A taken branch or jump at the end
address goes to its target. A ``yield`` at the end address resumes at the
start when the count is above one.

7 Registers
===========

The register map is given in ``doc/registers.rst``.

8 Abort
=======

An abort of group g is requested by ``abort``, by a missed deadline, by an
address-generator bounds fault of one of g's jobs, by a DMA error response
and by a controller fault. Each request carries g's epoch at the time of the
event that caused it. A request whose epoch is not g's current epoch, or that
names a group already pending or being aborted, is ignored. A group counts
as being aborted until the last step of its sequence, so a request for it in
the cycle in which its capture channel is re-armed is ignored as well. Requests that are
taken join a pending set of groups. An abort sequence takes the whole pending
set at its start and aborts every group in it together, so a request taken
while a sequence runs waits for that sequence only, whatever the number of
groups that fail at once. A sequence aborts its set G as follows:

* the deadlines of G are disarmed and their epochs advanced (first cycle),
* the contexts of G leave the controller, and every instruction of theirs in
  the pipeline is squashed,
* every queued or running job of G is dropped and its remaining bank writes
  are squashed, and its completion is reported with status ABORTED to no one
  (the result slots are cleared),
* every DMA descriptor of G is dropped,
* every bank whose owner after pending operations is in G is returned to its
  home, and ownership operations that G ticketed before the abort take effect
  in ticket order. A claim or give toward a group of G that still waits for
  its ticket, and a give toward it that another group issues while the kill
  is up, are served as a release to home, as if they had been served just
  before the kill. So is a capture ring hand-over toward a group of G that
  reaches ak_mem from t0 + 1 until the cycle after the kill falls, which
  leaves the ring with its channel. A ring handed over before t0 + 1 is
  returned with the other banks of the group. A return owed to a group
  names the owner tag that the group held at the kill (the group in its old
  epoch) and is dropped if the bank has had another owner since, so it never
  takes a bank that has been handed to a fresh packet group,
* the contexts of G are restarted at ``CTX_PC`` in WAITING with wait mask
  ``CTX_WAKE``, with x2 reloaded and their loops, descriptors, parameters,
  result slots and outstanding counts cleared,
* ``GRP_ABORTS`` of each group is incremented, its cause is recorded and the
  ABORT interrupt status bit is set,
* finally any capture channel whose packet group is in G is re-armed.

The first cycle of the sequence, t0, is the cycle in which the kill is
raised and ``abort_trace.first_valid`` is high. The controller squashes the
instructions of G as follows, and the model and testbenches rely on exactly
this rule.

* In t0 every instruction of a context of G in IF, ID and EX is squashed. A
  bank or register window access of G in MEM whose request has not been
  accepted by ak_mem or ak_cfg before t0 is squashed as well, because the
  controller withdraws the request in t0, so the access has no effect.
* Every other instruction of G in MEM, a bank or register window access
  accepted before t0 included, and every instruction in WB completes and
  retires, unless its access is answered with a fault or retry as described
  below. No instruction younger than these retires.
* A divide or remainder of G that has left EX and is still in the divider in
  t0 is dropped. Its result is never written, and the restarted context sees
  no write from it.
* A bank access accepted before t0 makes its bank cycle by t0 + 1 and is
  checked against the owner at that time. A bank of G shows another owner in
  the bank status no earlier than t0 + 3, when its return to home is served,
  so such an access always sees the group as owner. A fault or retry answered
  to an accepted access in t0 or later is dropped with its instruction (no
  fault record, no event, no abort request).
* The retire records of these instructions appear from t0 + 1 on, and all of
  them before ``abort_trace.restart_valid``, because the restart waits until
  MEM holds no bank or register window access of G. A record of a context of
  G between t0 + 1 and the restart therefore belongs to an instruction older
  than the squash point, and its bank access was served under the ownership
  before the abort.
* The final owner of a bank of G (``owner_final``) becomes its home in
  t0 + 2. An ownership check in EX (``issue``, ``claim``, ``give``,
  ``release``) of another group in t0 or t0 + 1 still sees G.

Every unit acknowledges the kill within a bound stated in its document, and
the sequence waits for every acknowledge without a time-out. A unit's bound,
counted from the first kill cycle and including the drops of a stopped job,
is at most 8 cycles (``KILL_UNIT_MAX`` in ``ak_pkg``), and ak_mem's, which
waits for those drops, at most 24 (``KILL_ACK_MAX``). With those
bounds every bank, unit slot and context of g is released within 64 cycles
of the request, one sequence in progress included. Other groups' jobs,
contexts, tickets and capture are not touched.

9 Meeting requests
==================

The following table gives the outcome wherever two requests can meet on one
address or resource.

.. list-table:: Requests on one resource
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two jobs or ownership operations on one bank
     - Take effect in issue order through the bank's tickets.
   * - Capture write and stream access on one sub-bank
     - Capture wins. The stream stalls one cycle and loses nothing.
   * - Scalar access and a job on one bank
     - Order is free. Scalar accesses take no ticket, so firmware must wait
       for the job's completion before reading its output.
   * - APB and controller on one bank, DTCM or register
     - Both complete. The controller has priority and APB waits. The order
       between them is the order in which they win.
   * - APB write to ITCM and fetch
     - The write is done between fetches. A context running the changed code
       may fetch either value until it has yielded once after the write.
   * - Abort of g and an issue of g in flight
     - An issue in IF, ID or EX in the abort's first cycle is squashed. An
       issue past EX then retires, and its job is dropped with the other
       jobs of g. No job of g enters a queue after the abort's first cycle.
   * - Two completions for one context in one cycle
     - Both records are written, one per cycle, in unit-number order.
   * - A bit accelerator job refused by its checks and the next job there
     - The refused job takes no beat, drops its ports and completes with
       status 4 in the fourth cycle after its start. The next job starts once
       that completion is taken.
   * - DMA error response and an abort of its group already under way
     - The response's descriptor is freed by the abort and the request,
       carrying the old epoch, is ignored. The group is aborted once.
   * - Late response of an aborted DMA burst and a new transfer on its ID
     - The late response is discarded (section 11.2). The new transfer
       receives only its own data and responses.
   * - Two aborts at once
     - Requests taken in one cycle, or while no sequence has started, are
       aborted by one sequence. A request taken during a sequence is aborted
       by the next one. A second request for a group already pending or being
       aborted is ignored, and the cause recorded is that of the first
       request taken (in one cycle: controller, bounds, DMA, missed deadline,
       ``GRP_CMD``).
   * - Jobs of two streams on the Viterbi decoder
     - Run one at a time in the queue's start order. The decoded bits of a
       chained block are those of the whole block in one job, whatever runs
       between its jobs (``doc/units/ak_vit.rst`` section 5.6).

10 Retire trace
===============

For testbenches, the top level carries a signal ``retire_trace`` of type
``retire_t`` (package ``ak_pkg``), read by hierarchical reference. It holds one
record per retired instruction in the cycle after it retires: context, PC,
instruction bits (a compressed instruction in bits 15:0 with bits 31:16 zero),
the register written and its value, and for a store the address, byte strobes
and data aligned to the word. A retried instruction appears once, when it
finally retires. A squashed instruction never appears. The trace has no effect
on the design and is removed by synthesis.

A second signal ``cpl_trace`` of type ``cpl_trace_t`` holds one record for
every completion written to a result slot, in the cycle in which it is
written. Completions discarded because their epoch is stale never appear.

A third signal ``abort_trace`` of type ``abort_trace_t`` marks each abort
sequence. ``first_valid`` is high for one cycle in the sequence's first cycle
(deadlines disarmed, epochs advanced, kill raised) with ``first_groups``, the
set of groups of the sequence, and ``cause``, which holds one cause per group
and is meaningful for the groups of the set. ``restart_valid`` is high for one
cycle in the cycle in which the contexts of the set are restarted, with the
same set in ``restart_groups``.

A fourth signal ``capture_trace`` of type ``capture_trace_t`` accounts for
every sample that ak_dfe captures or drops. A sample presented at rising edge
``e`` appears in the cycle that follows edge ``e+2``, which is the cycle in
which ak_mem writes it into its bank. The fields are listed below.

.. list-table:: Capture trace fields
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``wr[p].valid``
     - 1
     - Sample port ``p`` (0 to 4) writes a sample in this cycle
   * - ``wr[p].chan``
     - 1
     - Capture channel that drives the write
   * - ``wr[p].bank``
     - 4
     - Bank written, the channel's ``CAP_BANKS.BANKp``
   * - ``wr[p].word``
     - 10
     - Word address in the bank, the write index modulo 1,024
   * - ``wr[p].data``
     - 32
     - Sample word, I in bits 15:0 and Q in bits 31:16, each shifted left by
       four
   * - ``drop[c][p]``
     - 1
     - Channel ``c`` dropped the sample of port ``p`` because its ring was
       full
   * - ``live[c]``
     - 1
     - Channel ``c`` was enabled and ARMED, HANDING or TRIGGERED when the
       sample was taken, with or without a strobe

Every port of a channel can write in the same cycle, so the trace has one
write record per port and one drop bit per channel and port. A monitor can
account for every strobe with it. For each lead-port strobe of a live
channel, every port of the channel's ``CAP_CFG.PORTS`` has either a write of
that channel or a drop bit, never both, and neither appears without such a
strobe. A port that both channels name is the one exception. In a record
with ``live[0]`` set, channel 0 writes it and channel 1's write of it is
lost, so for channel 1 the port shows the drop bit when channel 1 drops the
sample and nothing otherwise (ak_dfe.rst section 3.1). The drop bits of a
channel's lead port since the channel was enabled add up to ``CAP_DROP``,
and ak_dfe's ``o_overflow`` is high in the cycle before each cycle that has a
drop bit.

A channel's write index counts every lead-port strobe of the live channel
that is not dropped, a lost write of a shared port included, and the word of
each write is that index modulo 1,024. While a channel stays enabled the
word of each of its ports therefore steps by one from one write to the next,
except across writes that channel 1 lost, and a drop leaves it unchanged, so
a lost or repeated sample shows as a gap or a repeat. The bank of each write
has the writing channel as its home in ``bank_stat`` in that cycle, which is
what ak_mem checks before it writes.

11 Rules of the Viterbi and DMA units
=====================================

The Viterbi decoder follows rule 11.1 and the DMA unit rule 11.2. The other
units rely on both.

11.1 Viterbi blocks that span jobs
----------------------------------

ak_vit keeps no decoder state between jobs, because jobs of the two streams
alternate on it. A code block longer than one job is decoded as a chain of
jobs marked first, continue and last. A job that is not last ends by writing
its 64 path metrics and the survivors of its unfinished traceback window to a
236-word state area in its output bank, which its group owns, and a job that
is not first starts by reading them back. The cycles of the save and restore
count against the job. The decoded output of a chained block is then the same
whatever runs on the decoder between its jobs.

The decoded bits of a chained block are contiguous. Block bit ``u`` is bit
``u mod 32`` of word ``u div 32`` from the output base of the first job. A
job that is not last writes only its complete output words and carries the
bits of its last, partial word in word 2 of its state area. The next job
restores them into the low bits of its own first word and continues after
them. Result word 1 bits 15:6 of a job that is not last give ``A``, the
number of words it wrote, and firmware issues the next job with the output
descriptor's base moved on by exactly ``A`` words, so no word is merged by
scalar accesses. A job that is first and last is unchained. It starts at
bit 0 of its base and writes every word it decodes, the last one padded with
zeros, and its result word 1 bits 15:6 are zero. The unit document
``doc/units/ak_vit.rst`` gives the parameters, the output layout (section
4.3), the state area layout (section 6) and the checks that refuse a chain
job.

A first job that is not last must be at least 6 steps long. A save writes
the marker of its state area last, so a save stopped by a kill or a reset
leaves an area that every later continue job refuses with ``CST_ERROR``.
Firmware restarts a chain from its first job after a kill of one of its
jobs, unless the killed job had not yet begun its save.

11.2 Write responses of aborted DMA transfers
---------------------------------------------

An abort frees the DMA's outstanding-transfer entries of the group at once,
but the subordinate still owes a write response for every write burst
already sent and every beat of every read burst already sent. The DMA keeps,
per AXI ID, a count of write responses owed to aborted bursts (up to 15) and
a count of read beats owed to them (up to 255), and discards that many
responses and beats on the ID before it matches one to a new entry. A new
write burst on that ID waits while its write count is 8 or more, and a new
read burst while its read count is 128 or more. Write bursts whose address
was already offered are completed with zero strobes. A late response, error
or not, therefore never completes or aborts a transfer of the restarted
group. The same counts serve a transfer stopped by a bank fault or by its
own error response.

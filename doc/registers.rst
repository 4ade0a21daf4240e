.. ============================================================================
.. registers.rst : Angklung-BBP register map
.. ============================================================================

=================================
Angklung-BBP Register Map
=================================

1 Register space
================

The registers occupy 0x2_0000 to 0x2_0FFF of the address map, and APB and the
controller see the same registers at the same addresses. Every register is 32
bits wide and is accessed as a whole word. Offsets below are from 0x2_0000.
The space is divided into ranges, each owned by one unit.

.. list-table:: Register ranges
   :header-rows: 1

   * - Offset
     - Contents
     - Owner
   * - 0x000 to 0x0FF
     - Global registers (section 2)
     - ak_cfg
   * - 0x100 to 0x2FF
     - Contexts, eight blocks of 0x40 (section 3)
     - ak_sched
   * - 0x300 to 0x3FF
     - Breakpoints (section 4)
     - ak_cfg
   * - 0x400 to 0x7FF
     - Task groups, 32 blocks of 0x20 (section 5)
     - ak_sched
   * - 0x800 to 0x8FF
     - Timers (section 6)
     - ak_sched
   * - 0x900 to 0x9FF
     - Capture channels, given in the ak_dfe unit document
     - ak_dfe
   * - 0xA00 to 0xAFF
     - Bank registers, given in the ak_mem unit document
     - ak_mem
   * - 0xB00 to 0xBFF
     - Reserved for the DMA unit
     - ak_cfg
   * - 0xC00 to 0xFFF
     - Unmapped
     -

The DMA unit keeps no configuration in registers, because each transfer is a
job that carries its own descriptor and address. Its range is reserved: every
read there returns zero and every write is ignored, both without an error.
The DMA controls that software needs for a reset of the block alone are
``CTRL.DMA_STOP`` and ``STATUS.DMA_IDLE`` (section 2).

1.1 Access rules
----------------

The access types used in the tables are listed below.

.. list-table:: Access types
   :header-rows: 1

   * - Type
     - Read
     - Write
   * - RW
     - Returns the value
     - Sets the value
   * - RO
     - Returns the value
     - Error, no effect
   * - WO
     - Returns zero
     - Acts as described
   * - W1C
     - Returns the value
     - Each bit written as 1 is cleared

A register access completes with an error (``PSLVERR`` on APB, ``err`` on the
controller's window) and has no effect when the address is not a multiple of
four, when it falls in an unmapped range or on an unlisted offset inside a
range, when it writes an RO register, or when a write has any byte strobe
clear. A read with an error returns zero. Bits not listed in a table read as
zero and are ignored on write.

An APB access and a controller access to the register space are served one at
a time. When both are waiting, the controller goes first and APB is held with
``PREADY`` low, except that an APB access that has waited through one
controller access goes before the next. A register access through APB has at least three wait
states, and more when the controller is served first (the configuration unit
document gives the figures).

Reset values are given for every field. All registers are reset by
``i_rst_n``.

2 Global registers
==================

The global registers hold the identification, the DMA stop control, the block
status, the time and the interrupt registers.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x414B_0100
     - Block identification
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - Bit 0 ``DMA_STOP``: the DMA unit issues no new AXI burst while set.
       Bursts already offered or accepted complete with their write data
       and responses, and DMA jobs are still taken.
   * - 0x008
     - ``STATUS``
     - RO
     - 0x7 when quiet
     - Bit 0 ``IDLE`` (bits 1 and 2 both set), bit 1 ``DMA_IDLE`` (no AXI
       burst is offered or outstanding, no write beat remains to be sent and
       no read beat or write response is owed, to aborted bursts included),
       bit 2 ``SCHED_IDLE`` (no job is
       outstanding for any context and no abort is queued or running)
   * - 0x00C
     - ``TIME``
     - RO
     - 0
     - Free-running cycle count, incremented every cycle, wrapping at 2^32
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Interrupt status, bits as in the interrupt table below
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enable, one bit per status bit
   * - 0x018
     - ``IRQ_SET``
     - WO
     - 0
     - Each bit written as 1 sets the same ``IRQ_STATUS`` bit
   * - 0x01C
     - ``POST``
     - WO
     - 0
     - Bits 7:0: each bit written as 1 posts event SW to that context

``o_irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero. An event that
sets a status bit in the same cycle as a write clears it leaves the bit set.
The status bits and their sources are listed below.

.. list-table:: Interrupt status bits
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``ABORT``
     - An abort sequence restarts a group's contexts
   * - 1
     - ``MISS``
     - The watchdog finds a missed deadline
   * - 2
     - ``FAULT``
     - A context leaves the controller with a fault, which includes an
       ``abort`` of the context's own group
   * - 3
     - ``DEBUG``
     - A context becomes HALTED (halt request, single step, ``ebreak``) or a
       breakpoint is hit
   * - 4
     - ``OVERFLOW``
     - A capture channel drops samples
   * - 5
     - ``SWIRQ``
     - Only by ``IRQ_SET``

3 Context registers
===================

Context ``n`` (0 to 7) has its block at 0x100 + 0x40 n. The controller's
fault record of the context is read here. It is kept through START and abort
restarts and is cleared only by reset.

.. list-table:: Context registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - ``CTX_CTRL``
     - WO
     - 0
     - Run control commands, below
   * - 0x04
     - ``CTX_STATUS``
     - RO
     - 0
     - Bits 2:0 ``STATE`` (0 IDLE, 1 READY, 2 RUNNING, 3 WAITING, 4 HALTED),
       bit 4 ``HALT_PENDING``, bit 5 ``STEP``, bit 6 ``PARKED``, bit 7
       ``ON_UNITS`` (waiting on unit counts rather than events), bits 13:8
       ``BUSY`` (outstanding-job count nonzero, one bit per unit)
   * - 0x08
     - ``CTX_PC``
     - RW
     - 0
     - Start and restart PC
   * - 0x0C
     - ``CTX_SP``
     - RW
     - 0
     - Start and restart value of x2
   * - 0x10
     - ``CTX_GROUP``
     - RW
     - 0
     - Bits 4:0: task group of the context
   * - 0x14
     - ``CTX_WAKE``
     - RW
     - 0
     - Bits 15:0: wait mask given to the context when an abort restarts it
   * - 0x18
     - ``CTX_CYCLES``
     - RW
     - 0
     - Cycles spent RUNNING, wrapping at 2^32. A write sets the count.
   * - 0x1C
     - ``CTX_EVENTS``
     - RO
     - 0
     - Bits 15:0 pending events, bits 31:16 current wait mask
   * - 0x20
     - ``CTX_FAULT_CAUSE``
     - RO
     - 0
     - Bits 3:0: fault cause code of the last fault
   * - 0x24
     - ``CTX_FAULT_PC``
     - RO
     - 0
     - PC of the last fault
   * - 0x28
     - ``CTX_FAULT_VALUE``
     - RO
     - 0
     - Value recorded with the last fault
   * - 0x2C
     - ``CTX_JOBS``
     - RO
     - 0
     - Outstanding-job count of unit u in bits 4u+3:4u, units 0 to 5

The commands of ``CTX_CTRL`` are listed below. Several bits may be written at
once. They are applied in the order of the table, each to the state left by
the one before.

.. list-table:: CTX_CTRL commands
   :header-rows: 1

   * - Bit
     - Name
     - Effect
   * - 0
     - ``START``
     - An IDLE or HALTED context is restarted at ``CTX_PC`` with x2 =
       ``CTX_SP`` and its pending events cleared, and becomes READY. The
       fault record is kept.
       Otherwise ignored.
   * - 1
     - ``HALT``
     - A READY or WAITING context becomes HALTED at once. A RUNNING context
       sets ``HALT_PENDING`` and becomes HALTED when it next leaves the
       controller, at the latest after its current instruction. Otherwise
       ignored.
   * - 2
     - ``RESUME``
     - A HALTED context becomes READY and continues at its saved PC. A
       context that was waiting re-executes its ``wait`` or ``vwait``. A
       RUNNING context with ``HALT_PENDING`` set has the request withdrawn
       and runs on as if it had not been made, without a DEBUG interrupt. If
       the context leaves the controller for that halt in the cycle in which
       ``RESUME`` is taken, it becomes READY instead of HALTED. Otherwise
       ignored.
   * - 3
     - ``STEP``
     - As ``RESUME`` for a HALTED context, but the context retires exactly
       one instruction and becomes HALTED again. A pending halt is kept.
       Otherwise ignored.

Event bit 15 of ``CTX_EVENTS`` is the internal RETRY event that resumes
contexts waiting on a retry, and it is set most of the time.

4 Breakpoint registers
======================

Breakpoint ``k`` (0 to 3) has its pair of registers at 0x300 + 0x10 k. The
offsets 0x340 to 0x3FF are unmapped. The breakpoints are exported to the
controller, which halts a context whose PC matches an enabled breakpoint
before that instruction executes.

The controller compares each enabled breakpoint with the address of each
instruction as it is fetched, and the result travels with the instruction
into the decode stage. With ``CTX_MATCH`` clear every context matches, and
with it set only context ``CTX`` does. The timing is the same
in both cases, and a context that does not match runs through the address
as if the breakpoint were disabled. The matching instruction does not
execute. Its context leaves the controller HALTED in the first cycle in
which the instruction could leave decode, after the context's older
instructions have completed (a load or store that can still retry or fault
is waited for). The saved PC is that of the matching instruction and the
DEBUG interrupt status bit is set.

Every halt sets a skip flag of the context, which is cleared when its next
instruction leaves decode and by an abort restart. While the flag is set no
breakpoint halts the context, so after ``RESUME`` or ``STEP`` the instruction
at the breakpoint executes once and the context halts again only the next
time it reaches that address. The same holds after a halt request or a step
that stopped the context at an enabled breakpoint address. A breakpoint
written while the matching instruction has already been fetched takes effect
the next time that address is fetched.

.. list-table:: Breakpoint registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0
     - ``BP_PC``
     - RW
     - 0
     - Breakpoint address
   * - 0x4
     - ``BP_CTRL``
     - RW
     - 0
     - Bit 0 ``ENABLE``, bit 1 ``CTX_MATCH`` (match only context ``CTX``),
       bits 6:4 ``CTX``

5 Task-group registers
======================

Group ``g`` (0 to 31) has its block at 0x400 + 0x20 g.

.. list-table:: Task-group registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - ``GRP_DEADLINE``
     - RW
     - 0
     - Relative deadline in cycles, added to the detect time or the arm time
   * - 0x04
     - ``GRP_SCHED``
     - RW
     - 0
     - Bits 2:0 ``CLASS`` (period class, lower is shorter), bits 6:4
       ``PRIO`` (priority, higher wins)
   * - 0x08
     - ``GRP_ABS``
     - RO
     - 0
     - Absolute deadline, meaningful while ``ARMED``
   * - 0x0C
     - ``GRP_STATUS``
     - RO
     - 0
     - Bit 0 ``ARMED``, bit 1 ``ABORTING`` (an abort is queued or running),
       bits 11:8 ``EPOCH``, bits 18:16 ``CAUSE`` of the last abort (0 SW,
       1 MISS, 2 BOUNDS, 3 DMA, 4 FAULT)
   * - 0x10
     - ``GRP_MISSES``
     - RO
     - 0
     - Bits 15:0: missed deadlines, saturating
   * - 0x14
     - ``GRP_ABORTS``
     - RO
     - 0
     - Bits 15:0: completed aborts, saturating
   * - 0x18
     - ``GRP_MIN_SLACK``
     - RO
     - 0x7FFF_FFFF
     - Smallest slack recorded by ``done``, signed. The reset value means
       that no slack has been recorded.
   * - 0x1C
     - ``GRP_CMD``
     - WO
     - 0
     - Bit 0 ``ARM``: absolute deadline = ``TIME`` + ``GRP_DEADLINE``.
       Bit 1 ``DISARM``. Bit 2 ``ABORT``: request an abort of the group with
       cause SW and its current epoch. ``ARM`` wins over ``DISARM`` when both
       are written.

The slack recorded by ``done`` is the absolute deadline minus the time of the
``done``, as a signed 32-bit number. A ``done`` on an unarmed group records
nothing.

6 Timer registers
=================

Timer ``k`` (0 to 3) has its block at 0x800 + 0x10 k. The offsets 0x840 to
0x8FF are unmapped. On expiry a timer posts event TIMERk to every context of
its group.

.. list-table:: Timer registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0
     - ``TMR_CTRL``
     - RW
     - 0
     - Bit 0 ``ENABLE``, bit 1 ``PERIODIC``, bits 12:8 ``GROUP``. Every write
       reloads the count from ``TMR_PERIOD``.
   * - 0x4
     - ``TMR_PERIOD``
     - RW
     - 0
     - Period in cycles. Zero acts as one.
   * - 0x8
     - ``TMR_COUNT``
     - RO
     - 0
     - Cycles left before the next expiry

A timer enabled by a write to ``TMR_CTRL`` expires ``TMR_PERIOD`` cycles
after the cycle in which ak_sched takes the write, and a periodic timer then
every ``TMR_PERIOD`` cycles. A one-shot timer clears ``ENABLE`` when it
expires. The event is pending in ``CTX_EVENTS`` two cycles after the expiry.

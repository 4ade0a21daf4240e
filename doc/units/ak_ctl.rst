.. ============================================================================
.. ak_ctl.rst : controller unit datasheet
.. ============================================================================

=====================================
ak_ctl Controller
=====================================

1 Design
========

ak_ctl is an in-order RV32IMC controller with Zicsr and the custom
instructions of the interface specification (section 6). Its pipeline has
five stages (IF, ID, EX, MEM, WB) and is shared by eight hardware contexts.
Only one context fetches at a time, but older instructions of the context
that left keep flowing through EX, MEM and WB behind the new one. Every
instruction in flight carries its context number, and every hazard and
forwarding check compares the context together with the register number.

The controller contains the following blocks.

.. list-table:: Blocks
   :header-rows: 1

   * - Block
     - File
     - Contents
   * - Pipeline
     - ``ak_ctl.sv``
     - Connection of the blocks, stall and squash
   * - Fetch and decode stage
     - ``ak_ctl_fetch.sv``
     - Running context, fetch address and redirect, ID register, register
       file instance, loop back edge, data and late-event hazards,
       breakpoints, halt and step
   * - Stage registers
     - ``ak_ctl_stages.sv``
     - EX, MEM and WB registers, retire trace, kill acknowledge
   * - Execute stage
     - ``ak_ctl_exec.sv``
     - EX outcome, issue of jobs and ownership operations, divider
       connection
   * - Execute
     - ``ak_ctl_ex.sv``
     - Forwarding, ALU, branches, addresses, EX checks, CSRs, results,
       multiplier partial products
   * - Memory stage
     - ``ak_ctl_mem.sv``
     - DTCM port, sub-word store merge, load alignment, product sum, bank
       and register window requests, MEM wait, events and squash
   * - Leave and switch
     - ``ak_ctl_leave.sv``
     - Which context leaves in a cycle and why, the next context from the
       scheduler's choices, the fault of the cycle, messages and abort
       requests to the scheduler
   * - Issue
     - ``ak_ctl_issue.sv``
     - Job and ownership checks, job and ownership messages, fast start
   * - Context state
     - ``ak_ctl_ctx.sv``
     - Resume PC, loops, descriptors, parameters, result slots, fault
       records, retired counts, breakpoint skip
   * - Decoder
     - ``ak_ctl_decode.sv``, ``ak_ctl_rvc.sv``
     - RVC expansion and decode of RV32IM, Zicsr and custom instructions
   * - Register file
     - ``ak_ctl_regfile.sv``
     - Eight banks of x1 to x31 in flip-flops, two read ports with write
       through, one write port, restart load
   * - Divider
     - ``ak_ctl_div.sv``
     - Radix-2 restoring divider tagged with its context, reservation
   * - Memories
     - ``ak_ctl_tcm.sv``
     - ITCM as even and odd word RAMs, DTCM, debug word port

The set of execution units that exist is the parameter ``UNITS_BUILT``
(one bit per unit number of the interface specification, section 6.6). The
default is ``6'b000001`` (CMAC0 only). An ``issue`` to a unit whose bit is
clear is an ILLEGAL fault.

2 Ports
=======

The ports are listed below. Types are those of ``ak_pkg``.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock, synchronous active-low reset
   * - ``o_to_sched``
     - out
     - ``ctl2sched_t``
     - Leave, run, events, issue counts, breakpoint hit (section 5)
   * - ``i_from_sched``
     - in
     - ``sched2ctl_t``
     - Picks, READY, park, restart, per-context group state, events, run
       control, time
   * - ``o_abort_req``
     - out
     - ``abort_req_t``
     - Abort request of a fault (AC_FAULT) or of ``abort`` (AC_SW)
   * - ``o_fault_rec[NUM_CTX]``
     - out
     - ``fault_rec_t``
     - Fault record of every context, registered
   * - ``i_kill``
     - in
     - ``kill_t``
     - Group being aborted. No job or ownership operation of that group
       leaves EX while it is valid.
   * - ``o_kill_ack``
     - out
     - logic
     - Registered. No bank or register window access of a killed group is
       left in MEM (section 5.4)
   * - ``i_cpl_valid``, ``i_cpl``
     - in
     - ``cpl_t``
     - One completion per cycle, written to its result slot
   * - ``o_job_valid[NUM_UNIT]``, ``o_job``
     - out
     - ``job_t``
     - Job issue from EX, one job per cycle on a shared bus
   * - ``i_job_ready[NUM_UNIT]``
     - in
     - logic
     - Queue of the unit has space. It must not depend on
       ``o_job_valid``.
   * - ``i_unit_idle[NUM_UNIT]``
     - in
     - logic
     - Registered: unit idle with an empty queue
   * - ``o_own_op``
     - out
     - ``own_op_t``
     - Claim, give or release from EX, one-cycle pulse, no handshake
   * - ``i_bank_stat[NUM_BANK]``
     - in
     - ``bank_stat_t``
     - Registered bank status, updated at the edge after each job or
       ownership operation
   * - ``o_scalar_req``, ``i_scalar_rsp``
     - out, in
     - ``scalar_req_t``, ``scalar_rsp_t``
     - Word loads and stores to banks from MEM
   * - ``o_reg_req``, ``i_reg_rsp``
     - out, in
     - ``bus_req_t``, ``bus_rsp_t``
     - Word loads and stores to the register window from MEM
   * - ``i_dbg_req``, ``o_dbg_rsp``
     - in, out
     - ``bus_req_t``, ``bus_rsp_t``
     - Debug access to ITCM and DTCM from ak_cfg
   * - ``i_bp_cfg``
     - in
     - ``bp_cfg_t``
     - Breakpoints
   * - ``o_retire``
     - out
     - ``retire_t``
     - Retire trace (section 10)

3 Pipeline
==========

3.1 Fetch
---------

ITCM holds 4,096 words in two 2,048 x 32 RAMs, one with the even words and
one with the odd words. A fetch of PC reads word ``w = PC[13:2]`` from one
RAM and word ``w + 1`` from the other in the same cycle (even row
``(w + 1) >> 1``, odd row ``w >> 1``). Any instruction that starts on a
halfword is therefore complete in one read, whatever its size, and this
includes the first instruction after a switch.

The fetch address is presented in IF and the instruction is decoded in ID
from the RAM output. The next fetch address is chosen in ID once the length
of the instruction in ID is known. Its order of choice is a registered
redirect (switch, taken branch, jump, ``loop``, debug steal), then the
hardware loop start when the ID instruction is at a loop end with a count
above one, then PC plus 2 or 4. While ID is stalled, its own address is read
again.

A fetch address at or above 0x4000 and a 32-bit instruction at 0x3FFE give
an ACCESS fault on that instruction with the PC as value. Branch and jump
targets cannot be misaligned because every target is a multiple of 2.

3.2 Hazards and forwarding
--------------------------

ALU results, CSR reads, ``wait`` and ``vres`` results and returned
quotients are forwarded to EX from MEM and from WB. Loads and multiplies
produce their value at the end of MEM and are forwarded from WB only. The
register file writes in WB and a read in the same cycle sees the written
value. An instruction held in EX keeps the forwarded values of its operands,
because their producer can retire while it waits.

A multiply takes no forwarded operand. It reads its operands in ID, from the
register file with the write of WB passed through, and enters EX only when no
older instruction of its context that writes one of them is left in EX or
MEM. A multiply that reads the result of the instruction just before it
therefore waits two cycles in ID, and one that reads the result of the
instruction two before it waits one cycle.

ID stalls in the following cases. Each compares context and register.

.. list-table:: ID stalls
   :header-rows: 1

   * - Condition
     - Length
   * - A load or multiply in EX writes a register that ID reads
     - 1 cycle
   * - ID is a multiply, and EX or MEM holds an instruction of the same
       context, a returned quotient included, that writes a register the
       multiply reads
     - until that instruction is in WB (2 cycles from EX, 1 from MEM)
   * - A divide in EX writes a register that ID reads or writes
     - until the divider holds it (1 cycle)
   * - The divider holds a divide of this context whose ``rd`` ID reads or
       writes, or ID is a divide and the divider or EX holds a divide of this
       context
     - until the quotient enters EX
   * - ID is a ``yield`` or must halt, and EX holds a load or store, or MEM
       holds a bank or register access, of the same context
     - until that access can no longer retry or fault

IF, ID and EX hold together while MEM waits for a bank or register response,
for one cycle after that response when it is a fault or retry, for one cycle
when MEM writes DTCM for a sub-word store and EX holds a load or store, and
while debug forces a DTCM cycle.

3.3 Execute, memory and write-back
----------------------------------

Branches and jumps resolve in EX. A taken branch, a jump and ``loop`` redirect
fetch to the next cycle, so they cost two cycles.

Loads and stores compute their address in EX. DTCM is read or written
(whole words) from EX. A byte or halfword store reads the word in EX and
writes the merged word in MEM, because the RAM has no write mask. Bank and
register window accesses are sent from MEM, one at a time, and MEM waits for
their response.

Multiply forms four 17 x 17 partial products in EX and adds them in MEM.
The partial products are formed straight from the operand registers of the
EX stage, with no forwarding mux in front of them, which the ID stall of
section 3.2 makes possible. An assertion checks that the operands of a
multiply in EX equal those that forwarding would give.

3.4 Checks in EX
----------------

EX checks its instruction in the following order. The first that holds
decides the outcome. A fault and a retry do not retire the instruction.

.. list-table:: EX outcomes, in order
   :header-rows: 1

   * - Check
     - Outcome
     - Recorded value
   * - Fetch fault (section 3.1)
     - ACCESS
     - PC
   * - Illegal encoding, ``ecall``, CSR write, unknown CSR, ``wfi``, unit not
       built, ``issue`` with rs2 field or rd[4:2] or rs1[4] not zero, ``vres``
       word 3
     - ILLEGAL
     - Instruction bits (16 bits for a compressed instruction)
   * - ``ebreak``
     - EBREAK, leave with LV_HALT, no abort request
     - PC
   * - Load or store address not a multiple of its size
     - MISALIGN
     - Address
   * - Load or store outside DTCM, the register window and the banks, or a
       sub-word access to registers or banks
     - ACCESS
     - Address
   * - ``issue`` naming one bank in two descriptors
     - BANK_TWICE
     - Bank number (the later descriptor)
   * - ``issue`` naming a bank whose ``owner_final`` is not the context's
       group
     - BANK_OWNER
     - Bank number (the first descriptor)
   * - ``claim`` of a bank whose ``owner_final`` is not FREE, ``give`` or
       ``release`` of a bank whose ``owner_final`` is not the group
     - BANK_OWNER
     - Bank number
   * - ``issue`` with ``i_job_ready`` low or a named bank ``ticket_full``,
       ownership operation on a ``ticket_full`` bank, divide while the
       divider is busy or reserved by another context (section 8)
     - Retry (leave LV_RETRY)
     - none
   * - ``wait`` with no event of its mask pending
     - Leave LV_WAIT, mask rs1[15:0]
     - none
   * - ``vwait`` with a named unit busy
     - Leave LV_VWAIT, units rs1[5:0]
     - none

In MEM a bank access answered with ``deny`` is a SCALAR fault with the
address as value, one answered with ``wait_handover`` is a retry, and a
register window access answered with ``err`` is an ACCESS fault with the
address as value.

4 Custom instructions
=====================

The encodings are those of the interface specification (section 6.1). The
following table gives what the controller does with each in EX.

.. list-table:: Custom instruction effects
   :header-rows: 1

   * - Instruction
     - Effect
   * - ``yield``
     - Acts in ID (section 5). Retires as a no-op.
   * - ``wait rd, rs1``
     - rd = pending & rs1[15:0], ``ev_clear`` of those bits, or leave
   * - ``vwait rs1``
     - Goes on if ``busy[ctx] & rs1[5:0]`` is zero, or leaves
   * - ``post rs1``
     - ``post_valid``, ``post_ctx`` = rs1[2:0]
   * - ``done``
     - ``done_valid``, ``done_group`` = own group
   * - ``rearm rs1``
     - ``rearm_valid``, own group, ``rearm_rel`` = rs1
   * - ``abort rs1``
     - ``o_abort_req`` with group rs1[4:0], cause AC_SW and the context's
       epoch. When the group is its own the instruction retires, younger
       instructions are squashed and the context leaves with LV_FAULT.
   * - ``claim``, ``give``, ``release``
     - ``o_own_op`` with bank rs1[3:0] and target rs2[4:0]
   * - ``vres rd``
     - rd = slot word, status valid bit cleared when funct7[4] is set
   * - ``setdesc``, ``setparam``
     - Write descriptor or parameter funct7[1:0] at the end of EX
   * - ``loop rs1, imm``
     - start = PC + 4, end = PC + imm, count = rs1 for level funct3[0],
       then refetch from PC + 4
   * - ``issue``
     - One job on ``o_job`` (section 6)

A completion and a ``vres`` clear of the same slot in one cycle leave the
completion's record with its valid bit set.

5 Switching
===========

5.1 Contract with the scheduler
-------------------------------

All leaves concern the running context. ``o_to_sched`` is combinational and
is taken by the scheduler at the clock edge.

.. list-table:: Leave records
   :header-rows: 1

   * - Kind
     - Sent when
     - Fields
   * - LV_YIELD
     - ``yield`` in ID that switches
     - none
   * - LV_WAIT
     - ``wait`` with nothing pending
     - ``leave_mask`` = rs1[15:0]
   * - LV_VWAIT
     - ``vwait`` with a busy unit
     - ``leave_units`` = rs1[5:0]
   * - LV_RETRY
     - Retry of section 3.4 or a bank hand-over wait in MEM
     - ``leave_mask`` = 1 << EV_RETRY
   * - LV_FAULT
     - Fault (in the same cycle as ``o_abort_req``), ``abort`` of the own
       group
     - none
   * - LV_HALT
     - Halt request, step, breakpoint (with ``bp_hit``, ``bp_ctx``),
       ``ebreak``
     - none

``run_valid`` and ``run_ctx`` name the context that starts fetching in the
next cycle. A switch sends the leave and the run in the same cycle. Nothing
is sent for a context whose ``park`` bit is set.

The controller assumes that ``pending`` already reflects the ``ev_clear``
of the previous cycle and that ``busy`` reflects the ``issue_valid`` of the
previous cycle. ``issue_valid``, ``issue_ctx`` and ``issue_unit`` pulse in
the cycle a job is taken. For AC_SW the epoch field is the issuing
context's epoch, which is right only for its own group. The scheduler must
use the current epoch of another named group.

5.2 Picking and timing
----------------------

The next context is ``pick1`` if it is valid, READY now, not parked and not
the leaving context, otherwise ``pick2`` under the same test. If neither
qualifies the controller idles and takes the first qualifying pick in a
later cycle. A plain ``yield`` with ``run_first`` set does not switch and
sends nothing.

A yield in ID at cycle t has the next context fetching at t+1, decoding at
t+2 and issuing from EX at t+3, for resume PCs at both alignments. The
measured figure is 3 cycles against the limit of 4
(``make test TESTS=ctl_yield_latency``).

The resume PC of a yield is the PC that follows it, which is the loop start
when the yield is the last instruction of a hardware loop whose count is
above one. The resume PC of a retry, wait, vwait and halt is the PC of the
instruction itself.

5.3 Late events
---------------

A bank or register window access can retry or fault in MEM after the
context's younger instructions have entered ID and EX. To keep this precise,
EX and ID hold while the access waits, and a ``yield`` or halt in ID waits
until no load or store of its context is left in EX or MEM. Hence a retry or
fault always belongs to the running context.

5.4 Abort
---------

``park[c]`` is raised with the kill in the first cycle of an abort sequence
(interface specification, section 8). It squashes the context's instructions
in IF, ID and EX in the cycle it is seen and stops its fetch. A bank or
register window access of the context in MEM whose request has not yet been
accepted is squashed too: the request is withdrawn in that cycle and the
access has no effect. Every other instruction of the context in MEM,
including an access already accepted by ak_mem or ak_cfg, and every
instruction in WB completes and retires. An accepted access waits for its
response as usual. If that response is a fault or a retry it is dropped
with the instruction, and no fault record, event or abort request follows.
The divider drops a divide of a parked context.

``o_kill_ack`` is registered and is high while the kill is up and the
previous cycle found no bank or register window access of a killed group in
MEM. ak_top joins it to the acknowledge of ak_mem, so the restart never
meets such an access. The bound is ``KILL_UNIT_MAX`` (8) cycles from the
first kill cycle, asserted in the unit.
``restart[c]`` loads the PC with ``restart_pc``, x2 with ``restart_sp``,
zeroes x1 and x3 to x31, and clears loops, descriptors, parameters, result
slots and the retired-instruction count. It also drops the context's
instruction in MEM, and its register load wins over a write-back of the
context in the same cycle. The fault record is kept through a restart so
that software can read it after the abort.

6 Jobs, ownership and fast start
================================

6.1 Job message
---------------

The job carries the unit (funct3), the operation (funct7), the context, its
group, epoch, ``armed`` and deadline from ``i_from_sched``, the result slot
(rd[1:0]), ``desc_valid`` (rs1[3:0]), the four descriptors and four
parameters of the context as they are at EX, and for every valid descriptor
``ticket[i] = i_bank_stat[desc[i].bank].ticket_next``. Invalid descriptors
are sent as stored and their tickets are don't-care. ``o_job_valid[u]``
depends combinationally on ``i_job_ready[u]`` and ``i_bank_stat``.

6.2 Fast start rule
-------------------

While an ``issue`` is in ID, the controller computes ``fast`` from
registered flags. ``fast`` is set when all of the following hold:

* ``i_unit_idle`` of the unit is set,
* for every named bank, ``ticket_next`` equals ``ticket_serve`` and
  ``owner_final`` is the issuing context's group,
* no ``issue`` in EX or MEM names the same unit or any of the same banks,
* no ownership operation in EX names any of the same banks,
* no ``setdesc`` of the same context is in EX.

The last three items cover operations that the registered flags do not yet
reflect. An ownership operation in MEM needs no check, because ak_mem took
its ticket at the edge that ended its EX cycle, so the bank's ticket compare
already refuses fast start. A job whose ``fast`` is clear goes through the unit queue with its
normal tickets. ``fast`` is registered into EX and sent as ``job_t.fast``.

7 Hardware loops
================

Each context has two loop levels with start, end and count. The IF stage
compares the fetch address with both ends and registers the result. When
the instruction in ID is at a level 1 end with a count above one, the next
fetch is the level 1 start and the count is decremented as the instruction
leaves ID; otherwise level 0 is tested the same way. The back edge therefore
costs no cycle. A count of zero or one runs the body once.

The decrement is speculative. An instruction carries the level it
decremented, and when it is squashed by its own retry, wait, vwait or fault,
or by a retry or fault of an older instruction of its context in MEM, the
count is incremented again. A taken branch or jump at a loop end goes to
its target, and the count is still decremented.

Both the decrement and the increment reach the count register one cycle
after the cycle in which they are decided. The step of each count (down one,
up one or up two) is decoded in the cycle of the decision and registered
beside the count, and the three stepped values of every count are kept in
registers, so the count register only selects between registers. The back-
edge test of the next instruction allows for a decrement still pending on
its level, so a body of one instruction takes its back edge in every cycle.
A loop setup or restart in the cycle of a back edge overwrites that
decrement, as it would have before. An increment always belongs to a context
that leaves the controller in that cycle, so no instruction reads the count
in between.

8 Divider
=========

The divider starts from EX when it is idle. It takes 32 steps plus one cycle
to load and one cycle to correct signs, so the quotient or remainder is ready
34 cycles after the start. Division by zero gives all ones (remainder: the
dividend), and the overflow case gives the dividend (remainder zero).

A divide that finds the divider busy with another context retries, and its
context reserves the divider. While the reservation stands, a divide of any
other context retries even if the divider is idle. The reservation ends when
the reserving context starts its divide, when that context is parked or
restarted, or after 64 cycles. A context that divides at every turn
therefore cannot keep another one out.

The result returns through a reserved slot of the pipeline. When it is
ready, the controller holds the instruction in ID for one cycle and places
the result in EX as an instruction of the dividing context with the divide's
PC and instruction bits. It flows to WB like an ALU result, is forwarded
like one and writes the dividing context's bank, whether or not that context
is still running. Its retire record appears at that point, so a divide can
retire after younger independent instructions of its context.

9 Memories and debug port
=========================

DTCM is one 2,048 x 32 RAM. Its port is used, in order of priority, by a
sub-word store's write in MEM, by a load or store in EX, and by the debug
port. The ITCM RAMs are used by fetch, then by the debug port.

The debug port accepts one request at a time (``ready`` in its idle state
and low in reset). ITCM is 0x0_0000 to 0x0_3FFF and DTCM is 0x1_0000 to
0x1_1FFF. Any other address answers ``err`` with zero data. A write with a
partial strobe is a read followed by a write of the merged word. Every
request gets one ``rvalid``. The port waits while the controller uses the
RAM, but after 8 cycles of waiting it takes the next cycle. In ITCM this
costs one fetch, which is repeated. In DTCM it holds EX for one cycle.

10 Retire trace
===============

``o_retire`` is registered from WB. It holds one record per retired
instruction in the cycle after WB: context, PC, instruction (16 bits for a
compressed instruction), ``rd_we``, ``rd`` and value (``rd_we`` is clear for
x0), and for a store the byte address, byte strobes and the data in its byte
lanes with other lanes zero. A divide's record appears when its result is
written (section 8). Retried, faulted and squashed instructions have no
record.

11 CSRs
=======

The CSRs of the interface specification (section 5.5) are read in EX.
``cycle`` and ``time`` return ``i_from_sched.now`` and their high halves
return zero. The ``instret`` count is incremented as each instruction of the
context leaves EX and decremented again when a bank access retries in MEM,
so a read sees every older instruction and not itself. The counter register
takes each change one cycle after its event, and a read in that cycle is
given the changed value. The values one above and one below each count are
kept in registers, so neither the change nor such a read waits for an adder.
A divide counts at its own place in program order. Every ``restart`` pulse
clears the count.

12 Reset
========

Reset is synchronous. In the cycle in which ``i_rst_n`` is sampled low, no
job, ownership operation, bank or register request, leave, run or abort
request is driven, whatever the registers hold, and ``o_dbg_rsp.ready`` is
low. At the first edge with ``i_rst_n`` high the controller leaves reset, and
a debug request presented in that cycle is accepted. Every context is then
idle until the scheduler offers a pick. ITCM, DTCM and the register files
are not cleared. The fault records are cleared by reset only.

13 Decisions where the specification is silent
==============================================

The following decisions were taken in this unit.

.. list-table:: Decisions
   :header-rows: 1

   * - Subject
     - Decision
   * - Taken branch at a loop end
     - Goes to its target and the count is still decremented
   * - ``vres`` word 3
     - ILLEGAL
   * - ``abort`` of the own group
     - Retires, then the context leaves with LV_FAULT
   * - Fetch beyond ITCM
     - ACCESS fault of the fetched instruction, value PC
   * - A second divide of the same context while the divider is busy
     - Stalls in ID (only a divide of another context retries)

14 Verification
===============

The unit testbench (``dv/unit/ctl``) drives ak_ctl with stand-ins for the
scheduler (round-robin picks, leave handling, events, outstanding-job counts,
an abort sequence that parks a group for 20 cycles and restarts it), for the
bank status and scalar path (owners, tickets, a configurable hand-over delay),
for one unit per number (two-entry queue, fixed latency, completion words
``param0 + param1`` and ``op``) and for the register window. Programs are
written in ``dv/tests/cases/ctl`` and assembled twice with ``-march=rv32imc``.
The reference build replaces task instructions with 4-byte no-ops and
hardware loops with counted branches, and Spike runs it alone for every
context. ``dv/unit/ctl/run_ctl.py`` compares each context's retire records
with Spike's commit log, or the sequence of stores where the reference code
differs (hardware loops). A divide may be matched out of order as section 8
allows. Every test has a cycle watchdog (200,000 cycles) in the testbench.

The tests of ``dv/tests/lists/ctl.list`` are the following.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - Checks
   * - ``ctl_directed``, ``ctl_compressed``, ``ctl_muldiv``
     - RV32I, RVC at both alignments, M corner values and divider hazards,
       commit by commit against Spike
   * - ``ctl_random_*``
     - Random RV32IMC programs of 400 instructions from named seeds against
       Spike
   * - ``ctl_random_multi_*``
     - Four random programs with yields, interleaved, each against Spike
   * - ``ctl_multi_yield``, ``ctl_run_first``
     - Four contexts interleaved by yields, and yields that do not switch
   * - ``ctl_div_yield_div``
     - Divide, yield, divide in the next context (retry), both quotients
   * - ``ctl_div_starve``
     - A context dividing at every turn does not keep a single divide of
       another context waiting until it has finished
   * - ``ctl_yield_latency``
     - Yield in ID to the next context's first instruction in EX, with
       resume PCs at word and halfword alignment, fails above 4 cycles
   * - ``ctl_loops``
     - Nested loops, one-instruction body, counts 0 and 1, a yield and a
       retried divide at loop ends, stores against Spike
   * - ``ctl_faults``, ``ctl_faults_more``
     - Every fault cause with its recorded PC and value, a fault at a loop
       end, abort requests, other contexts compared against Spike
   * - ``ctl_jobs``
     - Job messages, full-queue retries, fast start set and refused (issue
       and claim in EX), result slots, ``vres`` clear, ``vwait``, ``wait``,
       ``post``, ``give``, ``rearm``, ``done``, ``abort`` of another group
   * - ``ctl_handover``
     - Bank stores and loads retried until a claim is served, register
       window store and load
   * - ``ctl_breakpoint``, ``ctl_step``, ``ctl_halt``
     - Run control with resume, each program still compared against Spike
   * - ``ctl_debug_port``
     - ITCM reads, DTCM partial writes and read-back, unmapped addresses,
       while three contexts run
   * - ``ctl_abort_other``, ``ctl_abort_running``
     - ``abort`` of another group, and an abort from outside while the
       victim runs with bank accesses and jobs in flight. The testbench
       fails on a job or ownership operation of a killed group and on any
       retire of a context after its abort restart.
   * - ``ctl_reset_mid``
     - Reset in mid-program, debug access in the first cycle after reset,
       rerun against Spike
   * - ``ctl_reset_mid_one_cycle``
     - The same with a reset of one cycle
   * - ``ctl_random_init_*``
     - Multi-context and directed programs from a random initial state
   * - ``ctl_mul_hazard``
     - ALU, load and divide results read by a multiply, and multiply
       results read by ALU instructions and multiplies, with 0 to 4
       instructions between them, against Spike
   * - ``ctl_mul_switch``
     - Producer and consumer on the two sides of a yield at 0 to 4
       instructions, two contexts writing the same registers, against Spike
   * - ``ctl_mul_abort``
     - Dependent multiplies of a context aborted from outside, beside a
       context with multiplies across yields that is compared against Spike
   * - ``ctl_instret``
     - ``instret`` read back to back, across a divide, a multiply, yields, a
       bank store retried until its claim is served and within loop
       iterations, checked by the program
   * - ``ctl_mul_loop``
     - Multiplies as the last instruction of hardware loops, read at the loop
       start, after the inner loop and behind a yield, stores against Spike

The yield latency is 3 cycles at both alignments
(``make test TESTS=ctl_yield_latency``). With debug traffic stealing fetch
cycles the testbench has seen 4 (``make test TESTS=ctl_debug_port``).

Ten of these tests also run on the coverage build as part of
``make coverage-ci``, beside the top-level runs of that set, which drive the
controller too. The target reports 98.7 % of lines and 96.0 % of branches
over the whole RTL, the controller included.

15 Limitations
==============

The following weaknesses are known. They were found by reasoning or by the
tests named, not by a separate review.

* A divide reservation that lapses after 64 cycles (its context halted or
  kept away by the scheduler) gives no further guarantee to that context.
* Timing has been measured on netlists only. The whole design at the
  period (``make synth``, then ``make timing``) has no negative endpoint. Its
  worst slack is 26.6 ps, from EX into MEM through the multiplier, and 25
  controller endpoints are under the 278 ps margin: 20 from EX into MEM
  (from 26.6 ps) and 5 from MEM into WB (from 235.7 ps). Synthesis at the
  period applies a late derate of a tenth to paths between registers. The
  whole design built for the period less the margin (``make synth-margin``,
  then ``make timing-margin``) has its worst slack, 27.1 ps, from EX into
  MEM, with 14 controller endpoints under the margin, 13 of them from EX
  into MEM. The unit alone with the margin (``make synth-margin-ctl``, then
  ``tools/timing.sh ak_ctl 278 build/infra/synth_margin/ak_ctl.v``) meets
  with 172.4 ps and has 53 endpoints under the margin (7 from EX into MEM,
  44 in the retired-count incrementers, 2 from WB into MEM). No layout of
  the whole design has been run.
* A restart while a bank access is outstanding is not exercised by a
  directed test.

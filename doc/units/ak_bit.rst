.. ============================================================================
.. ak_bit.rst : bit accelerator unit specification
.. ============================================================================

============================
ak_bit Bit Accelerator
============================

1 Design
========

ak_bit works on LLR and bit streams between the demapper and the Viterbi
decoder and after it. It deinterleaves LLRs by row-column parameters or by a
permutation table, descrambles bits with a programmable LFSR whose seed can
be recovered from the stream, computes a CRC of any polynomial up to 32 bits
and packs and unpacks bits. It runs one job at a time from the common
two-slot job queue.

A job reads its input from the bank of descriptor slot 0 (port ``BIT_IN``),
writes its output to the bank of slot 1 (``BIT_OUT``) and reads a
permutation table from slot 2 (``BIT_TAB``). Slot 3 has no port.

The deinterleaver holds the whole block in a buffer of sixteen single-port
RAMs of 128 x 6 bits, so a block has at most 2,048 LLRs. It first writes the
input into the buffer, up to sixteen LLRs per cycle, and then reads it out in
output order, up to sixteen LLRs per cycle in row-column mode and one per
cycle in table mode. The descrambler and the CRC share one engine that
advances 32 bits per cycle by a 32 x 32 matrix over GF(2), which is built
from the job's polynomial in eight cycles at the start of the job, while the
first input beat is on its way.

The unit is made of ``ak_bit`` (top), ``ak_job_queue`` (queue and start
choice), ``ak_bit_ctl`` (checks, stream control, completion and kill),
``ak_bit_deint`` (deinterleaver job shape and phases) with ``ak_bit_deint_wr``
(input beats and write runs), ``ak_bit_deint_rd`` (read runs and the
permutation table) and ``ak_bit_deint_buf`` (the sixteen RAMs, their
crossbar and the output beats), ``ak_bit_lfsr`` (matrix engine),
``ak_bit_word`` (word path of the bit jobs) and ``ak_bit_oq`` (eight-beat
output queue toward OUT). The file list is ``rtl/bit/ak_bit.f``.

1.1 Data formats
----------------

Element ``e`` of a stream travels in beat ``e div 4``, lane ``e mod 4``, as
the memory unit document gives. Within a 32-bit word the formats are the
following.

* LLR stream: LLR ``i`` is byte ``i mod 4`` (bits ``8b+7:8b`` with
  ``b = i mod 4``) of word ``i div 4``. The LLR is the 6-bit two's
  complement value in bits ``8b+5:8b``. Bits ``8b+7:8b+6`` are ignored on
  input and written as copies of bit ``8b+5`` on output. A positive LLR
  favours bit 0 and a negative one bit 1.
* Bit stream: bit ``i`` is bit ``i mod 32`` of word ``i div 32``, so bit 0 of
  word 0 comes first in time.
* Table: entry ``j`` is halfword ``j mod 2`` of word ``j div 2``, bits 15:0
  first, as an unsigned 16-bit number.

Bytes or bits of the last output word that lie beyond the job's length are
written as zero. The whole last word is written (its lane mask bit is set).

2 Ports
=======

The ports are those of every execution unit, listed below. The three stream
ports are indexed IN = 0, OUT = 1, TAB = 2 and are connected to
``PORT_BIT_IN``, ``PORT_BIT_OUT`` and ``PORT_BIT_TAB``.

.. list-table:: ak_bit ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous active-low reset
   * - ``i_job_valid``, ``i_job``
     - in
     - logic, ``job_t``
     - A job is offered
   * - ``o_job_ready``
     - out
     - logic
     - The queue has a free slot. Registered, low while ``i_rst_n`` is low.
   * - ``o_idle``
     - out
     - logic
     - Registered. No job queued or running and no completion pending.
   * - ``i_bank_stat[16]``
     - in
     - ``bank_stat_t``
     - Bank status from ak_mem, ``ticket_serve`` used
   * - ``o_strm_req[3]``, ``i_strm_rsp[3]``, ``o_strm_ctl[3]``
     - out, in, out
     - stream types
     - Stream ports IN, OUT, TAB
   * - ``o_cpl_valid``, ``o_cpl``
     - out
     - logic, ``cpl_t``
     - Completion record, offered until ``i_cpl_ready``
   * - ``i_cpl_ready``
     - in
     - logic
     - The record is taken
   * - ``i_kill``
     - in
     - ``kill_t``
     - Kill of a set of task groups, a level
   * - ``o_kill_ack``
     - out
     - logic
     - Registered kill acknowledge (section 3.5)

3 Job control
=============

3.1 Queue and start
-------------------

Queueing, the ticket check, the start order and the fast start are those of
the MAC cluster (its unit document, section 3.1). A queued job starts by
sending ``load`` with the job's descriptor, as issued, on each of ports IN,
OUT and TAB whose ``desc_valid`` bit is set. A fast job gets no load. Every
job, refused or not, ends with ``drop`` on each of these ports whose
``desc_valid`` bit is set, and then offers its completion record until
``i_cpl_ready``. The next job starts at the earliest in the cycle after the
record is taken.

A job ends when its last output beat has been accepted and the OUT port
shows ``idle``, or, for a job without output, when its last input beat has
been taken and its result is formed.

3.2 Configuration checks
------------------------

In the two cycles after its start, the unit checks the job as listed below.
A job that fails any check is refused. It takes no read beat and writes
nothing, and in the fourth cycle after the start its ports are dropped and
its completion is offered, with status ``CST_ERROR`` and result word 0
holding one bit per failed check.

.. list-table:: Configuration checks
   :header-rows: 1

   * - Bit
     - Check
     - Refused when
   * - 0
     - op
     - The op code is not one of section 4. Bits 1 to 4 are then zero.
   * - 1
     - descriptors
     - The set of valid descriptor slots is not exactly the set that the op
       uses (section 4.1). Slot 3 is never used.
   * - 2
     - direction
     - A used and valid slot has the wrong ``dir``: IN and TAB must be 0
       (read), OUT must be 1 (write)
   * - 3
     - count
     - A used and valid slot has a count (0 meaning 1,024) other than the
       number of words given in section 4.1
   * - 4
     - parameters
     - A parameter lies outside the range that section 4 gives for the op

The descriptor mode, base, step and window are not checked. The memory unit
checks every address (bounds fault).

3.3 Completion record
---------------------

The record carries ``unit`` = ``UNIT_BIT`` and the job's ``ctx``, ``group``,
``epoch`` and ``slot``. Its status is one of the following. The unit has no
arithmetic that can saturate, so it never reports ``CST_SATURATED``.

.. list-table:: Completion status
   :header-rows: 1

   * - Status
     - Condition
     - Result words
   * - ``CST_DONE``
     - The job completed
     - As section 4 gives for the op
   * - ``CST_ERROR``
     - The job was refused (section 3.2)
     - Word 0 the failed checks, word 1 zero
   * - ``CST_BOUNDS``
     - A used port reported ``fault``. The job stops as for a kill.
     - Zero
   * - ``CST_ABORTED``
     - The job was stopped by a kill
     - Zero

3.4 Kill
--------

While ``i_kill.valid`` is high, for every group g set in ``i_kill.groups``:

* a queued job of g is removed without a completion,
* a running job of g stops at once. It takes no further read beat, lowers
  ``wr_valid`` in the next cycle, so at most the write beat offered in the
  cycle in which the kill is first seen is accepted, sends ``drop`` on each of
  its valid ports two cycles after that cycle and offers a completion with
  ``CST_ABORTED``,
* a job of g offered while the kill is high is accepted and discarded
  without a completion.

``o_kill_ack`` is high, one register late, while ``i_kill.valid`` is high
and no job of a killed group is queued or running. It rises at the latest
2 cycles after the first kill cycle (``BIT_ACK_MAX``, the acknowledge
bound), in the cycle of the drops of a stopped job, whatever the unit is
doing and whether or not the completion has been taken. ``a_kill_ack_bound``
in ``ak_bit_ctl`` asserts it. Jobs of other groups continue.

A bounds fault and a kill in the same cycle give ``CST_BOUNDS``.

3.5 Reset
---------

``i_rst_n`` clears the queue, stops a running job without drops or a
completion and clears every buffer of the unit except the deinterleaver RAMs,
whose contents are never read before they are written by the same job. While
``i_rst_n`` is low, and in the cycle in which it is first sampled low,
``o_job_ready``, ``o_cpl_valid`` and every ``load``, ``drop``, ``rd_ready``
and ``wr_valid`` are low. A job offered in the first cycle after reset is
taken in the cycle after that.

4 Jobs
======

4.1 Operations
--------------

The op code is the funct7 field of ``issue``. The following table gives the
operations, the slots that each uses and the count that each slot must have.
``n`` is the job's length in LLRs or bits (section 4.2 onward) and
``ceil`` rounds up.

.. list-table:: Operations
   :header-rows: 1

   * - Op
     - Name
     - IN count
     - OUT count
     - TAB count
   * - 0x01
     - DEINT_RC
     - ceil(N / 4)
     - ceil(N / 4)
     - not used
   * - 0x02
     - DEINT_TAB
     - ceil(N / 4)
     - ceil(N / 4)
     - ceil(N / 2)
   * - 0x03
     - DESCRAMBLE
     - ceil(n / 32)
     - ceil(n / 32)
     - not used
   * - 0x04
     - CRC
     - ceil((n + w) / 32)
     - not used
     - not used
   * - 0x05
     - PACK
     - ceil(n / 4)
     - ceil(n / 32)
     - not used
   * - 0x06
     - UNPACK
     - ceil(n / 32)
     - ceil(n / 4)
     - not used

Reserved parameter bits are ignored. Parameter words that an op does not
name are ignored.

4.2 DEINT_RC
------------

The block is a matrix of R rows and C columns whose elements are groups of E
consecutive LLRs, so it holds N = R x C x E LLRs. The interleaver wrote the
block row by row and sent it column by column, so the input holds element
(r, c) at position ``c R + r`` and the output holds it at position
``r C + c``. In LLRs:

``out[(r C + c) E + e] = in[(c R + r) E + e]``

for every ``r < R``, ``c < C`` and ``e < E``.

.. list-table:: Parameter word 0, DEINT_RC
   :header-rows: 1

   * - Bits
     - Field
     - Range
   * - 10:0
     - R, rows
     - 1 to 2,047
   * - 21:11
     - C, columns
     - 1 to 2,047
   * - 23:22
     - log2 E, element size in LLRs (1, 2, 4, 8)
     - 0 to 3

The parameter check refuses R = 0, C = 0, N > 2,048, and
``ceil(R E / 16) x C > 128``, which is the buffer's row limit. The result
words are zero.

The buffer layout depends on the shape, and it is not visible in the result.
With ``R E`` and ``C E`` both 8 or more (the SKEW layout), LLR ``e`` of
element (r, c) has row index ``rho = r E + e`` and is held in RAM
``(c E + rho) mod 16`` at address ``(rho div 16) x C + c``. These addresses
are distinct, so a run of up to 16 consecutive LLRs of one input column, or
of one output row, falls in 16 different RAMs. With ``R E`` below 8 the
block is held in input order (the INPUT layout), input LLR ``k`` at address
``k div 16``. With ``C E`` below 8 and ``R E`` 8 or more it is held in
output order (the OUTPUT layout) in the same way. The RAM is ``k mod 16``,
except for a stride of 4 with E = 1, where it is ``(k + k div 16) mod 16``.
The phase that runs in buffer order then takes 16 LLRs per cycle, and the
other one strides through the buffer by ``R E`` or ``C E`` and takes, within
one row or column, the longest run of lanes whose LLRs fall in distinct RAMs.

In the SKEW layout the write phase takes one input beat (16 LLRs) per cycle
for each column that the beat touches, and the read phase forms one output
beat per cycle for each row that the beat touches, so it moves at least 5
LLRs per cycle each way, and 16 when ``R E`` and ``C E`` are multiples of 16.
A strided run holds 16 lanes for an odd stride, 15 for a stride of 4 with
E = 1, and at least 8 otherwise. A block of at least 64 LLRs therefore moves
at least four LLRs per cycle in each phase. ``make test TESTS=bit_rate_amber``
and ``TESTS=bit_rate_stride4_amber`` measure 26 shapes against that limit.

4.3 DEINT_TAB
-------------

Entry ``j`` of the table names the input position of output LLR ``j``:

``out[j] = in[T[j]]`` if ``T[j] < N``, and ``out[j] = 0`` otherwise,

for ``j < N``.

.. list-table:: Parameter word 0, DEINT_TAB
   :header-rows: 1

   * - Bits
     - Field
     - Range
   * - 11:0
     - N, LLRs
     - 1 to 2,048

Result word 0 is the number of table entries at or above N, word 1 zero. The
write phase stores the input at up to 16 LLRs per cycle and the read phase
gathers one LLR per cycle.

4.4 DESCRAMBLE
--------------

The descrambler is additive. The sequence ``s`` obeys

``s[i] = XOR over k in K of s[i - k]``

where K is the set of tap distances, ``k`` in K when bit ``k - 1`` of the
polynomial word is set (k = 1 to 32). The degree L is the largest tap. The
seed is the first L bits of the sequence, ``s[i]`` = seed bit ``i`` for
``i < L``. The output is ``out[i] = in[i] XOR s[i]`` for ``i < n``. For
example, the polynomial ``x^7 + x^4 + 1`` has taps 7 and 4, polynomial word
0x48 and L = 7.

With ``recover`` set, the plaintext of the first L bits is taken as zero, so
the seed is the first L input bits, seed bit ``i`` = ``in[i]``, and those
output bits are zero.

.. list-table:: Parameters, DESCRAMBLE
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Range
   * - 0
     - 15:0
     - n, bits
     - 1 to 32,768
   * - 0
     - 16
     - recover
     - 
   * - 1
     - 31:0
     - Polynomial, bit ``k - 1`` for tap ``k``
     - not zero
   * - 2
     - 31:0
     - Seed, bits at and above L ignored
     - 

The parameter check refuses n = 0, n > 32,768, a zero polynomial, and
``recover`` with n < L.

.. list-table:: Result words, DESCRAMBLE
   :header-rows: 1

   * - Word
     - Contents
   * - 0
     - The seed used, ``s[0]`` in bit 0 to ``s[L - 1]`` in bit L - 1, zero
       above
   * - 1
     - The next seed, ``s[n]`` in bit 0 to ``s[n + L - 1]`` in bit L - 1,
       zero above, so a job with this seed continues the sequence

The engine advances 32 sequence bits per cycle, one word per cycle.

4.5 CRC
-------

The CRC follows the usual parametrised model: width w, polynomial P (the
coefficients of ``x^(w-1)`` down to ``x^0`` in bits ``w - 1`` to 0, with
``x^w`` implied), initial value, input and output reflection and a final
XOR. The message is the first n bits of the input stream, and the received
CRC is the w bits after it.

The register ``r`` of w bits starts at the initial value. The message bits
are fed one at a time, each by

``f = r[w-1] XOR b``, ``r = (r << 1) mod 2^w``, and ``r = r XOR P`` if f = 1.

With ``refin`` = 1 the bits are fed in stream order. With ``refin`` = 0 they
are fed a byte at a time, the eight stream bits ``8m`` to ``8m + 7`` as
``8m + 7`` first and ``8m`` last, so a byte stored in memory is fed most
significant bit first, and n must be a multiple of 8. The CRC is then

``crc = (refout ? reflect_w(r) : r) XOR xorout``

where ``reflect_w`` exchanges bits ``i`` and ``w - 1 - i``. The received
value V holds stream bit ``n + i`` in bit ``i`` for ``i < w``, and the match
flag is ``V == crc``. A CRC transmitted with its highest coefficient first
matches with ``refout`` = 1. The catalogue's CRC-32 (w = 32, P = 0x04C11DB7,
init and xorout 0xFFFFFFFF, refin = refout = 1) over the bytes of "123456789"
stored one per byte in stream order gives 0xCBF43926.

.. list-table:: Parameters, CRC
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Range
   * - 0
     - 15:0
     - n, message bits
     - 1 to 32,768
   * - 0
     - 21:16
     - w, width
     - 1 to 32
   * - 0
     - 22
     - refin
     - 
   * - 0
     - 23
     - refout
     - 
   * - 1
     - 31:0
     - P, bits at and above w ignored
     - 
   * - 2
     - 31:0
     - Initial value, bits at and above w ignored
     - 
   * - 3
     - 31:0
     - Final XOR, bits at and above w ignored
     - 

The parameter check refuses n = 0, n > 32,768, w = 0, w > 32, and
``refin`` = 0 with n not a multiple of 8.

.. list-table:: Result words, CRC
   :header-rows: 1

   * - Word
     - Contents
   * - 0
     - crc, zero above bit w - 1
   * - 1
     - Bit 0 the match flag, bits 31:1 zero

The engine takes 32 message bits per cycle.

4.6 PACK
--------

PACK takes one bit of each input byte: ``out[i]`` = bit ``s`` of byte ``i``
of the input (byte ``i mod 4`` of word ``i div 4``), for ``i < n``. With
``s`` = 5 it packs the hard decisions of LLRs (1 for a negative LLR), and
with ``s`` = 0 it packs bits held one per byte.

.. list-table:: Parameter word 0, PACK
   :header-rows: 1

   * - Bits
     - Field
     - Range
   * - 15:0
     - n, bits
     - 1 to 4,096
   * - 18:16
     - s, bit select
     - 0 to 7

The result words are zero. One input beat (16 bytes) is taken per cycle.

4.7 UNPACK
----------

UNPACK turns each input bit into an LLR of magnitude M: ``out[i] = +M`` if
bit ``i`` is 0 and ``-M`` if it is 1, for ``i < n``, written as in section 1.1.

.. list-table:: Parameter word 0, UNPACK
   :header-rows: 1

   * - Bits
     - Field
     - Range
   * - 15:0
     - n, bits
     - 1 to 4,096
   * - 20:16
     - M, magnitude
     - 0 to 31

The result words are zero. One output beat (16 LLRs) is written per cycle.

5 Performance
=============

Every job spends two cycles on its checks, the memory unit's load-to-first-beat
latency on its first input beat, and the OUT port's write latency before it
can drop. The descrambler and the CRC build their matrix in eight cycles,
which overlap the first beat's latency. The target is that a deinterleave of
1,200 LLRs (R = 75, C = 16, E = 1), a descramble of 900 bits and a CRC of
900 bits, issued back to back, take at most 450 cycles together from the
first issue to the last completion. The following table gives the measured
figures. Both tests fail above 450 cycles.

.. list-table:: Measured job times
   :header-rows: 1

   * - Quantity
     - Cycles
     - Make target
   * - The three jobs through the top level, first issue to last completion
     - 283
     - ``make test TESTS=bit_budget``
   * - The same jobs in the unit testbench, through the memory unit
     - 284
     - ``make test TESTS=bit_budget_unit_amber``
   * - Of these, the deinterleave of 1,200 LLRs, issue to completion
     - 189
     - ``make test TESTS=bit_budget_unit_amber``
   * - Descramble of 900 bits, after the deinterleave
     - 51
     - ``make test TESTS=bit_budget_unit_amber``
   * - CRC of 900 bits, after the descramble
     - 44
     - ``make test TESTS=bit_budget_unit_amber``

Synthesis of ak_bit alone at the ASAP7 slow corner (``make synth-bit``)
gives 87,809 cells, 17,948 of them registers, and meets the 2.78 ns clock
with 15 ps to spare by the synthesis estimate of wires, clock tree and port
buffers. Synthesis trades spare time for area up to the clock, so the unit is
also built for the period less a tenth of it (``make synth-margin-bit``).
That build meets the clock with 290 ps to spare by the synthesis estimate,
with 88,068 cells. The netlist timing of ``tools/timing.sh`` on it (ideal
clock, wires by fan-out) gives a worst slack of 263.1 ps, with one endpoint
under the 278 ps margin, from ``u_ctl.job_r`` through the row-block product
into ``u_ctl.rows_used_r``. The miss is listed in the known-issues list. The deinterleaver RAMs are below the smallest macro,
so the RAM wrapper builds them from flip-flops, 12,288 bits of the
registers. The deinterleaver registers the lanes of each write and read run
ahead of the crossbar to the sixteen RAMs, and the RAM requests after it, so
a write reaches its RAM two cycles after its run and a read run's LLRs
reach the output beat four cycles after it. The strided position of a run
is formed from the start of its row or column and the place in it, and the
LLRs left in the input beat and in the column are kept as registers, so the
run length is the last step of each run's path. The run limit of each first
element is read from a constant table of every job shape, one cycle after
the start.

The unit alone is placed and routed at the WC and BC corners
(``make pnr-bit``, run on commit 60dfb71). Every net is routed with no router
violation, and setup and hold are met at both corners. The routed netlist is
proved equal to the RTL of commit e9d6741. That ak_bit RTL is unchanged in
this commit and differs from the one laid out only in assertions. The
following table gives the figures of the layout.

.. list-table:: Layout of ak_bit alone
   :header-rows: 1

   * - Quantity
     - Result
   * - Cells after synthesis
     - 87,566
   * - Cells after layout
     - 131,977
   * - WC setup slack
     - 157.5 ps
   * - WC hold slack
     - 93.9 ps
   * - BC setup slack
     - 646.8 ps
   * - BC hold slack
     - 17.6 ps
   * - Router violations
     - 0

6 Requests that meet
====================

.. list-table:: Requests on one resource
   :header-rows: 1

   * - Requests
     - Outcome
   * - A kill and the completion of a job of a killed group
     - The record is offered as usual. The scheduler discards it by epoch.
   * - A kill and a bounds fault of the running job in one cycle
     - ``CST_BOUNDS``
   * - A fast job and a queued job
     - A fast job is only offered while ``o_idle`` is high, so none is queued
   * - IN and OUT naming the same bank
     - Refused by the controller at issue (BANK_TWICE fault)
   * - A job writing a bank that the next job reads
     - The tickets order them. The writing job drops OUT only after ``idle``.

7 Verification
==============

The tests are listed in ``dv/tests/lists/bit.list`` and run with
``make test TESTS='bit_*'``. Expected values come from NumPy and Python
implementations written from this document (``dv/unit/bit/bit_ref.py``)
that run bit by bit and LLR by LLR, so they share no structure with the
matrix engine or the banked buffer. ``bit_ref.py`` checks itself
(``bit_ref_selfcheck``) against independent implementations: its CRC against
the catalogue values of CRC-32, CRC-16/CCITT-FALSE and CRC-24/OPENPGP and
against ``zlib.crc32`` on random messages, its deinterleaver against a NumPy
reshape and transpose, and its LFSR against SciPy's maximum-length sequence
generator at degrees 3 to 32.

The unit testbench (``dv/unit/bit/tb_bit.sv``) connects ak_bit to the
memory unit's RTL, loads and reads the banks by back door, and inserts
random stalls on the three ports and on ``i_cpl_ready``. Its scenarios are
generated by ``dv/unit/bit/gen_case.py`` on fixed seeds.

.. list-table:: Unit tests
   :header-rows: 1

   * - Scenario
     - What it checks
   * - ``ops``
     - Every op with edge shapes: a 1 x 1 block, 2,048 LLRs, element sizes
       2 and 8, lengths of 1, 31, 32, 33 and 4,096, and the catalogue CRC-32
   * - ``random``
     - 24 random jobs of three groups with back-to-back issue and fast start
   * - ``refuse``
     - Each configuration check, slot 3 named, each followed at once by a
       good job of another group
   * - ``kill``
     - A long job killed at a random point, a queued job of the same group
       dropped without a completion, and another group's job behind them
   * - ``reset``
     - Reset in mid-job and a job offered in the first cycle after reset,
       also with a reset of one cycle driven just after the rising edge
       (``+reset_cycles=1 +reset_at_edge``)
   * - ``bounds``
     - A window that each kind of job leaves, giving ``CST_BOUNDS``
   * - ``budget``
     - The three jobs of section 5 against 450 cycles

The top-level tests (``bit_top_*`` and ``bit_budget``) run firmware
(``dv/tests/cases/top/bit_jobs.S`` and ``bit_budget.S``) on the real
``ak_top``. Two tasks of two groups run random job tables, with two refused
jobs each, and the abort tests abort one group at a random point and let its
task run its table again. ``dv/unit/bit/top_case.py`` generates the tables
and checks the result slots and output banks.

``bit_model_cross_amber`` and ``bit_model_cross_birch`` run the jobs of
the ``ops``, ``random`` and ``refuse`` scenarios through the reference model
(``dv/model``, written from this document) and compare status, both result
words and every bank word with the expectations that the RTL meets in
``tb_bit``. The top-level tests check against ``bit_ref.py``, not directly
against the reference model.

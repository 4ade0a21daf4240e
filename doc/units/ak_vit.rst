.. ============================================================================
.. ak_vit.rst : Viterbi decoder unit datasheet
.. ============================================================================

==============================
ak_vit Viterbi Decoder
==============================

1 Design
========

ak_vit decodes rate 1/2 convolutional codes of constraint length 7 (64
states) with both generator polynomials and the puncturing pattern taken from
the job. It reads 6-bit soft inputs from one bank through the stream port
VIT_IN and writes hard decisions, packed 32 to a word, to another bank
through VIT_OUT. It runs one job at a time from the common two-slot queue.

The decoder advances one trellis step per cycle. Sixty-four add-compare-select
(ACS) units update every state in that cycle from registered branch metrics.
Path metrics are 12-bit modulo numbers, never renormalized (section 5.3).
The 64 decision bits of each step are collected eight steps at a time into
a 512-bit word of the survivor memory. The memory holds 32 such words and is
built from eight single-port RAMs of 128 x 64 bits behind the RAM wrapper,
side by side on one address, of which the lower 32 rows are used (128 rows is
the smallest macro depth of the PDK). A traceback engine reads one survivor
word per cycle through an output register and follows eight steps in that
cycle. A save reads each survivor word once and keeps it in the same register
while its four beats go out. The unit uses the RAM's read data only in the
cycle after its read. A traceback pass reads 13 words, from its decision
point down to the oldest undecided word, and releases the 16 bits of the last two, so each
pass costs 13 reads and two survivor writes against 16 ACS cycles. The decision depth is 89 to 104
steps, about 13 to 15 constraint lengths, which is enough for every
puncturing rate up to 5/6 (section 5.6). The start state of each traceback
is the best state of the path metrics, found by a pipelined comparator
tree.

A code block longer than one job is decoded by a chain of jobs. A job that is
not the last of its block saves its path metrics and the survivors that are
not yet decoded to a state area in its output bank, and the next job of the
chain restores them, so the decoded bits of a block do not depend on how it
is cut into jobs or on what runs on the decoder between them. The decoded bits
of a chain are also contiguous in the output bank. A job that is not last
writes only complete output words and carries the bits of its last, partial
word in the state area, and the next job writes them back as the low bits of
its own first word (section 4.3).

The unit is made of these modules. The file list is ``rtl/vit/ak_vit.f``.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``ak_vit``
     - Unit top, queue and module connections
   * - ``ak_vit_ctl``
     - Stream loads and drops, restore and save, completion, kill
   * - ``ak_vit_check``
     - Job checks, carried bit count and output word counts
   * - ``ak_vit_bm``
     - Soft input unpacking, depuncturing and branch metrics
   * - ``ak_vit_acs``
     - 64 ACS units, path metrics, start and restore
   * - ``ak_vit_best``
     - Pipelined best-state comparator tree
   * - ``ak_vit_trace``
     - Survivor memory, traceback engine and output packing
   * - ``ak_vit_pkg``
     - Widths, parameter fields and the state area layout

2 Ports
=======

The ports follow the common unit contract. The two stream ports are indexed
IN = 0 and OUT = 1, matching descriptor slots 0 and 1 of the job and the
ports ``PORT_VIT_IN`` and ``PORT_VIT_OUT``.

.. list-table:: ak_vit ports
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
   * - ``o_strm_req[2]``
     - out
     - ``strm_req_t``
     - Stream requests of VIT_IN and VIT_OUT
   * - ``i_strm_rsp[2]``
     - in
     - ``strm_rsp_t``
     - Stream responses of VIT_IN and VIT_OUT
   * - ``o_strm_ctl[2]``
     - out
     - ``strm_ctl_t``
     - Generator load and connection drop of VIT_IN and VIT_OUT
   * - ``o_cpl_valid``, ``o_cpl``
     - out
     - logic, ``cpl_t``
     - Completion record, held until taken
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
     - Registered. High while ``i_kill`` is valid and no job of its groups is
       queued or running (section 3.6).

3 Job control
=============

3.1 Queue and start
-------------------

Queueing, the ticket check, the start order between the two queued jobs and
the fast start are those of the common job queue, exactly as in the complex
MAC cluster document (section 3.1 there). A queued job starts with a ``load``
on each port whose ``desc_valid`` bit is set, carrying the descriptor as
issued. A fast job has had its ports loaded by ak_mem at issue and gets no
such load.

In the cycle after the start the job's configuration is checked (section
3.4). A job that passes then reloads VIT_OUT for its first use, which is the
restore read for a job that is not first and the output write otherwise. The
descriptor that the job issued for VIT_OUT therefore only names the bank and
the output window, and its ``dir``, ``mode`` and ``step`` fields are
ignored. Descriptor 0 is used as issued and must be a linear read.

3.2 Phases of a job
-------------------

A job runs the following phases. A first job skips the restore and a last
job skips the save.

1. Restore (not first). VIT_OUT reads the 236-word state area (section 6).
   Decoding starts once the header, the partial survivor word and the path
   metrics have arrived (beat 10), and the first trellis step waits for the
   spread check of the restored metrics (section 3.4). The remaining survivor words are written
   into the survivor memory while decoding runs, and tracebacks wait until
   they are in.
2. Decode. One trellis step per cycle while soft inputs are available.
   Segments of 16 bits are traced back as they become decidable and
   their bits are written through VIT_OUT, reloaded as a linear write of
   exactly the job's output words.
3. Flush (last job only). After the last step, the final traceback of
   section 5.6 decodes the remaining bits.
4. Save (not last). When every output word has reached its bank
   (``wr_last``), VIT_OUT is reloaded as a linear write of the state area
   and the 59 beats of section 6 are written, beat 0 with its marker field
   zero. A job that wrote no output word (``Wout`` = 0) can still hold its
   issued write stream open at this point. ak_mem registers the load, so
   the first beat of its save is offered two cycles after the reload rather
   than one, when the bank no longer answers for the old stream. When the 59
   beats have all reached the bank, VIT_OUT is reloaded once more
   and beat 0 is written again with the marker (section 6).
5. End. When the last write of VIT_OUT has reached its bank, ``drop`` is
   sent on both ports and the completion record is offered in the same
   cycle.

Every reload of VIT_OUT keeps ``bank``, ``lo`` and ``hi`` of the issued
descriptor, uses mode 0 (linear) and step 0, and sets ``dir``, ``base`` and
``count`` as the following table shows. ``S0`` is the state offset and
``Wout`` the number of output words (section 4.3).

.. list-table:: VIT_OUT reloads
   :header-rows: 1

   * - Use
     - dir
     - base
     - count
   * - Restore
     - read
     - ``S0``
     - 236
   * - Output
     - write
     - ``desc[1].base``
     - ``Wout``, omitted when ``Wout`` is 0
   * - Save
     - write
     - ``S0``
     - 236
   * - Save header
     - write
     - ``S0``
     - 4

3.3 Completion record
---------------------

The record carries ``unit`` = ``UNIT_VIT`` and the job's ``ctx``, ``group``,
``epoch`` and ``slot``. The status is one of the following. The unit has no
saturating path, so it never reports ``CST_SATURATED``.

.. list-table:: Completion status
   :header-rows: 1

   * - Status
     - Condition
   * - ``CST_DONE``
     - The job completed
   * - ``CST_ERROR``
     - The configuration was refused (section 3.4), the restored header was
       invalid, or the input stream ran out of soft inputs (section 4.1)
   * - ``CST_BOUNDS``
     - A port of the job reported ``fault``. The scheduler aborts the group.
   * - ``CST_ABORTED``
     - The job was stopped by a kill

The result words are zero unless the status is ``CST_DONE``, when they hold
the following fields.

.. list-table:: Result words
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 31:0
     - ``Nout``, the number of decoded bits written by the job
   * - 1
     - 5:0
     - End state: the traceback start state ``sigma_T`` of the final
       traceback for a last job, and ``best(tau_end)`` otherwise
   * - 1
     - 15:6
     - ``A``, the words by which descriptor 1 of the next job of the chain
       moves on: ``Wout`` for a job that is not last, zero for a last job
       (section 4.3)
   * - 1
     - 31:16
     - ``tau_end`` mod 65,536, the block step count at the end of the job

3.4 Refused jobs
----------------

The following checks are made in the cycle after the start, from the job as
issued. A job that fails any of them is refused.

* The op code is not 0x01.
* ``desc_valid[0]`` or ``desc_valid[1]`` is clear, or ``desc_valid[2]`` or
  ``desc_valid[3]`` is set.
* Descriptor 0 has ``dir`` = write or a mode other than linear.
* ``G0`` or ``G1`` is zero.
* The pattern keeps no bit: ``(KEEP0 | KEEP1) & (2^P - 1)`` is zero.
* ``L`` is zero.
* ``CONT`` is set and ``FIRST`` is set too, or neither ``FIRST`` nor
  ``CONT`` is set. (A job is first, continue or last by the flags of
  section 4.2, and this combination names none of them.)
* For a job that is not both first and last, the state window
  ``[S0, S0 + 236)`` leaves the bank (``S0 + 236 > 1024``), is not inside
  ``[lo, hi]`` of descriptor 1, or overlaps the output window
  ``[base, base + N1)`` of descriptor 1, where ``N1`` is its count with 0
  meaning 1,024.
* For a first job, ``Wout > N1``.
* For a first job that is not last, ``L`` is below 6. Before step 6 the
  spread of metrics started from state 0 can exceed the bound that the
  restore checks (up to ``1024 + 128 t``, section 5.3), so such a state is
  never saved.

A job that is not first makes more checks when the restore has read the
header and path metrics (beat 10), and is refused if any fails:

* the header marker is not 0x7E11, or the phase is not below ``P``. A
  continue or last job whose first job never ran, or whose area was left
  by a save that was stopped (section 6), finds no marker and is refused
  this way,
* ``U`` is not the value that a save writes for the step count
  ``tau_start``, which is ``tau_start`` when ``tau_start`` is below 104 and
  ``88 + ((tau_start - 88) mod 16)`` otherwise. ``u_start = tau_start - U`` is then
  the ``u_end`` of the job that wrote the area (section 4.3),
* the path metrics spread more than 768. The spread is taken relative to
  ``PM[0]``: with ``d[s]`` the value of ``(PM[s] - PM[0]) mod 4096`` as a
  signed 12-bit number (-2,048 to 2,047), the job is refused when
  ``max d - min d > 768``, which for metrics within 2,047 of ``PM[0]`` is
  the spread of section 5.3,
* ``Wout > N1``.

The spread bound 768 is the bound of section 5.3 for ``t >= 6``, so every
area that a save can write passes. From any restored metrics that pass, the
spread grows by at most 128 per step, to at most 1,408 in the five steps
before every state has been reached from every state, and is at most 768
after that. The modulo compare is then exact and the assertion of section
5.3 holds for restored metrics as for a first job.

A refused job writes nothing through VIT_OUT, drops the ports that were
loaded for it and offers its completion with ``CST_ERROR`` two cycles after
the check. The check is made in the cycle after the start for the first list
and in the cycle after beat 10 of the restore for the second, except the
spread, which is found in a four-stage pipeline and checked in the fifth
cycle after beat 10. Until then the restore read goes on and no trellis step
is taken. A refused job waits for no soft input.

3.5 Bounds faults
-----------------

A ``fault`` on either port stops the job at once, as for a kill, with status
``CST_BOUNDS``. An output window that leaves the bank or the ``[lo, hi]``
range of descriptor 1 faults this way when the first write reaches it. The
address generator of VIT_IN reads ahead of the decoder, so a word of
descriptor 0 outside its window but beyond the last word the job consumes may
or may not fault before the job ends. Firmware must keep the whole count of
descriptor 0 inside its window.

3.6 Kill
--------

While ``i_kill.valid`` is high, jobs of the groups in ``i_kill.groups`` are
handled as follows:

* a queued job of those groups is removed without a completion,
* a running job stops at once: no further read beat is taken, no further
  write beat is offered from the next cycle, ``drop`` is sent on each port
  loaded for it two cycles after the kill is first seen, and a completion
  with ``CST_ABORTED`` is offered,
* a job of those groups offered while the kill is high is taken and
  discarded without a completion.

``o_kill_ack`` is registered and rises at most 3 cycles after ``i_kill.valid``
rises, whatever the unit is doing. It is then high while ``i_kill.valid``
stays high. The bound is asserted in the unit. Jobs of other groups are not
affected, and a queued job of another group starts as soon as the unit is
free.

3.7 Reset
---------

``i_rst_n`` clears the queue and stops a running job without drops or a
completion. While ``i_rst_n`` is low, and in the cycle in which it is first
sampled low, ``o_job_ready``, ``o_cpl_valid`` and every ``load`` and
``drop`` are low. A job offered in the first cycle after reset is taken in
the cycle after that. The survivor memory is not cleared. No result depends
on its contents before they are written by a job.

4 Job parameters and streams
============================

4.1 Soft inputs
---------------

Soft inputs are read through VIT_IN as a linear read of ``N0`` words, the
count of descriptor 0 with 0 meaning 1,024. Each word holds four soft values,
one per byte, as written by the soft demapper. Value ``v`` of the stream
(from 0) is byte ``v mod 4`` of word ``v div 4``, that is bits
``8(v mod 4) + 5`` to ``8(v mod 4)`` of that word, taken as a 6-bit two's
complement number from -32 to 31. Bits 7:6 of each byte are ignored. A
positive value means that the coded bit is more likely 0.

Values are consumed in order as the depuncturer (section 5.1) needs them.
The job ends with ``CST_ERROR`` if it needs a value when all ``4 * N0``
values have been consumed. Output beats that were complete before that point
may have been written, so the output window's content is undefined after
such a stop, and the state area is not written. Values left over at the end
of the job are not consumed, and the stream is dropped.

4.2 Parameters
--------------

The op code 0x01 (DECODE) is the only operation. The four parameter words
are laid out as follows. Reserved bits are ignored and should be written
zero.

.. list-table:: Parameter word 0
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 6:0
     - ``G0``
     - Generator of coded bit c0 (section 5.2)
   * - 14:8
     - ``G1``
     - Generator of coded bit c1
   * - 16
     - ``FIRST``
     - The job starts a block. Its path metrics are initialized.
   * - 17
     - ``LAST``
     - The job ends a block and runs the final traceback
   * - 18
     - ``CONT``
     - The job continues a block and restores its state. Exactly one of
       ``FIRST`` and ``CONT`` is set.
   * - 19
     - ``TRUNC``
     - End mode of a last job: 0 terminated (final traceback from state 0),
       1 truncated (from the best state)
   * - 20
     - ``EQUAL``
     - Start mode of a first job: 0 from state 0, 1 all states equal

A first job has ``FIRST`` = 1 and ``CONT`` = 0, a continue job has
``FIRST`` = 0 and ``CONT`` = 1, and either can have ``LAST`` = 1. A job with
``FIRST`` = 1 and ``LAST`` = 1 decodes a whole block alone.

.. list-table:: Parameter word 1
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 11:0
     - ``L``
     - Trellis steps of the job, 1 to 4,095
   * - 25:16
     - ``S0``
     - Word offset of the state area in the bank of descriptor 1

.. list-table:: Parameter word 2
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 7:0
     - ``KEEP0``
     - Bit i set: coded bit c0 of pattern pair i is sent
   * - 15:8
     - ``KEEP1``
     - Bit i set: coded bit c1 of pattern pair i is sent
   * - 18:16
     - ``PM1``
     - Pattern period less one, so ``P`` = ``PM1`` + 1 pairs (1 to 8)

Parameter word 3 is reserved. The usual patterns are listed below.

.. list-table:: Puncturing patterns
   :header-rows: 1

   * - Rate
     - P
     - KEEP0
     - KEEP1
   * - 1/2
     - 1
     - 0x01
     - 0x01
   * - 2/3
     - 2
     - 0x03
     - 0x01
   * - 3/4
     - 3
     - 0x03
     - 0x05
   * - 5/6
     - 5
     - 0x0B
     - 0x15

Every job of a chain must carry the same generators, pattern, ``TRUNC`` and
``S0``, and the same bank in descriptor 1. The unit does not check this.

4.3 Output
----------

Let ``tau_start`` be the block step at which the job starts (0 for a first
job, the restored step count otherwise), ``tau_end = tau_start + L``, and
``u_start`` the first block step whose bit is not yet decoded at the start
(0 for a first job, ``tau_start - U`` otherwise). The job decides the bits of
block steps ``u_start`` to ``u_end - 1``, where

* ``u_end = T = tau_end`` for a last job,
* ``u_end = 16 * floor((tau_end - 88) / 16)`` for any other job with
  ``tau_end >= 104``, and 0 when ``tau_end < 104``.

``Nout = u_end - u_start`` is the number of bits the job decides. It is
never negative, because a restore accepts only the ``U`` that the save
writes for its step count (section 3.4), so ``u_start`` is the ``u_end`` of
the job before, and ``u_end`` does not decrease as ``tau_end`` grows.

The output of a block is one bit stream. Bit ``u`` of the block, the decoded
bit of step ``u``, belongs in bit ``u mod 32`` of output word ``u div 32``,
counted from the ``desc[1].base`` of the first job. A job starts in the
middle of a word when ``u_start`` is not a multiple of 32. The
``c = u_start mod 32`` bits of that word that earlier jobs decided are
restored from the state area (section 6), so every job writes whole words.
``c`` is 0 for a first job and 0 or 16 for any other job, because
``u_start`` is then a multiple of 16.

Word ``j`` of a job's output is word ``desc[1].base + j`` of the bank and
holds the block bits ``u_start - c + 32j`` to ``u_start - c + 32j + 31``.
Bits 0 to ``c - 1`` of word 0 are the carried bits, and bit ``c + i`` of the
output, counted from bit 0 of word 0, is the bit of block step
``u_start + i``. The number of words written is

* ``Wout = ceil((c + Nout) / 32)`` for a last job, with the bits of the last
  word above ``c + Nout`` zero,
* ``Wout = floor((c + Nout) / 32)`` for any other job, which writes only its
  complete words and saves the ``c' = (c + Nout) mod 32`` bits that remain
  in its state area as the next job's carried bits.

Exactly ``Wout`` words are written, and none when ``Wout`` is 0. Result word 1
gives ``A = Wout`` for a job that is not last. The next job of the chain must
be issued with ``desc[1].base`` moved on by exactly ``A`` words, so that its
first word is the word that holds the ``c'`` carried bits, and it continues
at bit ``c'`` of that word. The whole block then occupies
``ceil(T / 32)`` consecutive words from the first job's base, exactly as if
one job had decoded it. An unchained job (``FIRST`` and ``LAST``) has
``c = 0`` and writes ``ceil(Nout / 32)`` words from bit 0 of its base, and
its result word 1 bits 15:6 are zero.

5 Arithmetic
============

5.1 Depuncturing
----------------

Each trellis step ``t`` takes a soft pair ``(y0, y1)``. The step's pattern
pair is ``i = phi(t)``, where ``phi`` starts at 0 for the first job of a
block, at the restored phase for any other job, and advances by one modulo
``P`` per step. If ``KEEP0`` bit ``i`` is set, ``y0`` is the next soft value
of the stream, otherwise 0. Then, if ``KEEP1`` bit ``i`` is set, ``y1`` is
the next soft value, otherwise 0. A step can take zero, one or two values.

5.2 Trellis
-----------

The encoder's shift register holds ``r = (u_t, u_t-1, ..., u_t-6)`` with the
newest input bit ``u_t`` in bit 6. Coded bit ``c_i`` is the parity of
``r & G_i``. The state before step ``t`` is ``s = r[5:0]`` =
``(u_t-1, ..., u_t-6)`` and the state after it is ``s' = r[6:1]``. Each
state ``s'`` therefore has the two predecessors ``p_b = {s'[4:0], b}`` for
``b`` = 0, 1, and the branch from ``p_b`` carries the input bit ``s'[5]``
and the coded bits ``c_i(s', b) = parity({s', b} & G_i)``. With the common
generators 0x5B (133 octal) and 0x79 (171 octal), the top bit of each taps
the newest input.

5.3 Branch and path metrics
---------------------------

The branch metric of step ``t`` for coded bits ``(c0, c1)`` is

   ``BM(c0, c1) = (c0 ? -y0 : y0) + (c1 ? -y1 : y1)``

exactly, from -64 to 64. Path metrics are larger for more likely paths.
Path metric ``PM_t[s]`` is a 12-bit unsigned number taken modulo 4,096. For
each ``s'`` the ACS unit forms

   ``a_b = (PM_t[p_b] + BM(c0(s', b), c1(s', b))) mod 4096``

for ``b`` = 0, 1, and ``D = (a_1 - a_0) mod 4096``. Branch 1 wins when
``1 <= D <= 2047``, and branch 0 wins otherwise, including a tie. The
decision bit ``d_t[s']`` is the winning ``b`` and ``PM_t+1[s'] = a_b``.

A first job starts from ``PM_0[s] = 0`` for every ``s`` when ``EQUAL`` is
set. Otherwise ``PM_0[0] = 0`` and ``PM_0[s] = 3072`` (that is -1024) for
``s`` from 1 to 63.

The modulo compare is exact because the spread of the true metrics is
bounded. In one step the four branch metrics lie within a range of
``2(|y0| + |y1|) <= 128``. Every state can be reached from every state in
six steps, so for ``t >= 6`` the spread ``max PM_t - min PM_t`` is at most
``6 * 128 = 768``. Before that, with the start from state 0, the spread is
at most ``1024 + 128 t``, at most 1,664 at ``t = 5``. Two candidates of one
state differ by at most the spread plus 128, so by at most 1,792, which is
below 2,048. Twelve bits are therefore enough, and metrics can wrap any
number of times without renormalization. A start penalty of 1,024 exceeds
the 768 that any path can gain in six steps, so a start from state 0 is
exact. The unit asserts that every metric lies within 1,664 of ``PM[0]`` in
the modulo sense.

5.4 Best state
--------------

``best(t)`` is the lowest-numbered state whose metric is the largest of
``PM_t``, comparing two metrics ``a`` and ``b`` as ``a > b`` when
``(a - b) mod 4096`` is from 1 to 2,047. It is found by a six-level
comparator tree in three pipeline stages, in which each node takes its
upper input only when that input's metric is strictly larger.

5.5 Traceback
-------------

A traceback from step ``tau`` in state ``sigma`` decodes the bits of steps
``tau - 1`` down to some step ``t0``. For each step ``t`` from ``tau - 1``
down to ``t0`` the bit of step ``t`` is ``sigma[5]``, and then
``sigma = {sigma[4:0], d_t[sigma]}``.

5.6 Decoded bits of a block
---------------------------

The block has steps 0 to ``T - 1``, over all the jobs of its chain. Segment
``k`` is steps ``16k`` to ``16k + 15`` and has the decision point
``tau_k = 16k + 104``. Its bits are decided as follows.

* If ``tau_k < T``, the 16 bits of segment ``k`` are the last 16 of a
  traceback from ``tau_k`` in state ``best(tau_k)``. The decision depth is
  therefore 89 to 104 steps. The depth is fixed for every puncturing
  pattern, and is set by rate 5/6, where a shorter one loses against a
  whole-block traceback.
* Every bit from ``u_f = 16 * #{k : tau_k < T}`` to ``T - 1`` is decoded by
  the final traceback from ``T`` in state ``sigma_T``, which is 0 when
  ``TRUNC`` is 0 and ``best(T)`` when ``TRUNC`` is 1.

The decoded bits depend only on the block's soft values, generators,
pattern and modes. A job that is not last decides exactly the segments with
``tau_k <= tau_end`` that were not decided before it, so the output words of
a chain, laid out as section 4.3 gives, are the same as those of one job
decoding the whole block. A terminated block must end with six zero tail bits,
which are decoded and written like any other bits.

6 State area
============

The state area is 236 words (59 beats) at word offset ``S0`` of the bank of
descriptor 1. A job that is not last writes all 59 beats, and a job that is
not first reads all of them. ``U = tau_end - u_end`` is the number of steps
whose survivors are kept, at most 103, and ``tau_end mod 8`` of them form the
partial survivor word. Lane ``m`` of beat ``j`` is word ``S0 + 4j + m``.

.. list-table:: State area beats
   :header-rows: 1

   * - Beat
     - Lane
     - Content
   * - 0
     - 0
     - Header: bits 6:0 ``U``, bits 10:8 the phase ``phi(tau_end)``, bits
       31:16 the marker 0x7E11, other bits zero
   * - 0
     - 1
     - ``tau_end``, the block step count
   * - 0
     - 2
     - Carried word: bits 0 to ``c' - 1`` are the block bits
       ``u_end - c'`` to ``u_end - 1``, with ``c' = u_end mod 32``, and the
       bits above them are zero
   * - 0
     - 3
     - Zero
   * - 1 to 4
     - 0 to 3
     - Partial word: row ``r`` (0 to 7) is in beat ``1 + r div 2``, lanes
       ``2(r mod 2)`` and ``2(r mod 2) + 1``
   * - 5 to 10
     - 0 to 3
     - Path metrics: beat ``5 + j`` lane ``m`` is bits ``128j + 32m + 31`` to
       ``128j + 32m`` of the vector in which ``PM[s]`` is bits ``12s + 11``
       to ``12s``
   * - 11 to 58
     - 0 to 3
     - Full survivor words, newest first: beat ``11 + 4i + q`` holds rows
       ``2q`` and ``2q + 1`` of word slot ``i``, laid out as for the partial
       word

A row is the 64 decision bits of one step as two words, ``d_t[s]`` in bit
``s`` of the first word for ``s`` below 32 and in bit ``s - 32`` of the
second word otherwise. Row ``r`` of the partial word is step
``8 floor(tau_end / 8) + r``, and the rows at and above ``tau_end mod 8``
are zero. Word slot ``i`` holds steps ``8w`` to ``8w + 7`` with
``w = floor(tau_end / 8) - 1 - i``, for the ``(U - tau_end mod 8) / 8``
slots from ``i = 0`` whose steps are not below ``u_end``, at most 12. The
other slots are zero.

The path metrics are ``PM_tau_end``, the metrics after the job's last step.
A restoring job takes ``tau_start``, ``U`` and the phase from the header and
the metrics and survivors from the rest, and continues as if the block had
never been cut. It takes its carried bit count as
``c = (tau_start - U) mod 32`` and its carried bits from bits 0 to ``c - 1``
of the carried word. The bits of the carried word at and above ``c`` are
ignored.

A save writes beat 0 twice. Its first pass writes beats 0 to 58 in order
with bits 31:16 of the header zero, so the area holds no marker from its
first write on. When every beat of that pass has reached the bank, a second
pass writes beat 0 again with the marker. A save that a kill or a reset stops
therefore leaves one of the following:

* the area as it was, when the job was stopped before its first save beat
  was written (in the restore, the decode or the output write),
* an area without a marker, which every continue or last job refuses with
  ``CST_ERROR``,
* the complete new area, when the job was stopped after the marker beat had
  reached the bank but before its completion.

A chain whose job was killed is therefore restarted from its first job,
unless the job was killed before its save began. The job that was stopped
reports ``CST_ABORTED`` in every case.

7 Timing
========

7.1 Throughput
--------------

The decoder takes one trellis step per cycle while soft inputs are
available. A beat of VIT_IN holds 16 values, enough for eight steps at rate
1/2 and more at higher rates, so the input port is never the limit when it
delivers a beat per cycle.

A traceback pass takes 13 survivor reads, and the decoder writes two
survivor words in the 16 steps that each pass releases. The survivor RAM
has one port and its writes go first, so the traceback keeps up with the
decoder with one cycle to spare per pass. The read data
is registered before the eight-step traceback logic, so a word is traced two
cycles after its read. The decoder is held while it is 30 words ahead of
the oldest undecided word, which happens only when output writes are held
back long enough to fill the output buffer. Tracebacks of a continue job
wait until every restored survivor word is in the memory, and the spare
cycle of each later pass makes up that lead of about 40 cycles.

A long job of ``L`` steps that restores and saves completes about
``L + 130`` cycles after its start. A short one has not yet made up the
restore lead, so a continue job of 104 steps at rate 3/4 that restores 103
undecided steps completes 275 cycles after its start
(``make test TESTS=review_vit_restore_lead_seed_amber``). The restore reads 59 beats, and decoding starts
after beat 10 while the rest arrive. The save writes 59 beats and then the
header beat a second time (section 6). The target is that a job of 900 steps
at rate 3/4 with both completes within 1,200 cycles of its start. The
measured figure is given in section 8.

7.2 Where requests meet
-----------------------

The following table gives the outcome where two requests meet on the unit.

.. list-table:: Requests on the unit
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two queued jobs
     - Start order of the common queue: issue order within a group, deadline
       between groups
   * - Kill of a group and the completion of its running job in one cycle
     - The completion that is already offered stays offered until taken. A
       job that has not yet offered its record completes with
       ``CST_ABORTED``.
   * - Kill and the start of a job of the group in one cycle
     - The job does not start. It is removed from the queue.
   * - Two jobs of one chain with another group's job between them
     - The other job runs with its own state. The chain's decoded bits are
       those of the unbroken block.
   * - Bounds fault and kill in one cycle
     - ``CST_BOUNDS``

8 Verification
==============

The unit testbench ``dv/unit/vit/tb_vit.sv`` runs ak_vit against
behavioural banks with random read and write backpressure. Expected output
words, state areas and result words come from ``dv/unit/vit/vit_model.py``,
a job model written from this document, and the testbench checks every word
that a job must write when the job completes. ``gen_case.py`` builds the
cases from fixed seeds. The tests are listed in ``dv/tests/lists/vit.list``
and run with ``make test TESTS='vit_*'``.

.. list-table:: Unit and top-level tests
   :header-rows: 1

   * - Test
     - What it checks
   * - ``vit_basic_*``
     - Whole blocks in one job at every rate, both end modes and both start
       modes
   * - ``vit_chain_*``
     - Blocks cut at random into two to five jobs, interleaved with a second
       stream's chain in other banks, some queued behind each other, each job
       issued with its output base moved on by the previous job's ``A``. The
       case generator also checks that the chain's output words, laid out
       from the first base, equal those of the whole block in one job.
   * - ``vit_wrap_*``
     - All soft inputs at 31 or at -32 for 1,200 steps, so every metric wraps
       about 18 times, in one job and chained
   * - ``vit_errors_*``
     - Every refused configuration of section 3.4, a continue job without
       a first, one whose restored header gives ``tau_start - U`` off a
       multiple of 16, one whose ``U`` is not the saved one for its step count
       and one whose metrics spread by 769, each followed at once by a chained job of another
       group, an input run-out and an output window that faults
   * - ``vit_kill_*``
     - Kills of a running chain job at random points with another group's job
       queued behind it, and a kill of a queued job
   * - ``vit_false_detect_*``
     - A packet group's job killed while queued behind the narrowband chain
       and while running ahead of it. The narrowband jobs must match the
       model and finish within ``L + 160`` cycles of their start.
   * - ``vit_save_stop_*``
     - A chain of a first job that is not last, three continue jobs and a
       last job, every save checked in full, then 44 saves of a first or
       continue job stopped by a kill or a reset at points from before the
       save to after its completion. Before the chain is restarted from its
       first job, the testbench checks that the area is the old one, the
       complete new one or one without a marker (section 6).
   * - ``vit_throughput``
     - The 900-step continue job at rate 3/4, failing above 1,200 cycles from
       its start
   * - ``vit_reset_mid_job_*``
     - Reset while decoding, in the restore and in the save of a continue
       job, each followed by a job offered in the first cycle after it
   * - ``vit_reset_one_cycle_seed_gale``
     - The same with resets of one cycle, driven just after the rising edge
   * - ``vit_random_*``, ``vit_backpressure_*``, ``vit_random_init_*``
     - Random chains, patterns, generators and modes, with heavy
       backpressure, and from a random initial state. In every case about a
       third of the jobs issued to an idle unit are fast-started.
   * - ``vit_top_decode_amber``, ``vit_top_decode_model_amber``
     - Firmware ``vit_decode`` in the top-level testbench: a chained rate 3/4
       block of 1,300 steps through the real memory unit, each job issued
       with its output base moved on by the previous job's ``A``, the
       block's contiguous bits checked against the source by the firmware and
       every output and state word by ``dv/unit/vit/check_top.py``. The second run also has the scoreboard
       compare every retired instruction, the loads of the output words among
       them, and every completion with the reference model.
   * - ``vit_top_false_detect_amber``, ``vit_top_false_detect_model_amber``
     - Firmware ``vit_false_detect`` in the top-level testbench: a software
       trigger of capture channel 0 hands the ring to packet group 2, whose
       context queues a decode job on it while the narrowband chain of group
       1 holds the decoder and then aborts its group. The narrowband bits must
       match the source and the job model, each narrowband job must finish
       within its steps plus 160 cycles of its issue, and the packet group
       must show one abort. The second run compares with the reference model
       as above.
   * - ``make vit-ber``
     - Bit-error rate over AWGN at every rate, through the reference model
       of this document, against a decoder with a whole-block traceback fed
       the same 6-bit soft inputs. The top-level tests hold the design to the
       model bit for bit.
   * - ``vit_ber_quick``
     - The middle Eb/N0 point of each rate, 25 blocks of 1,000 bits through
       the design in the unit testbench, against a floating-point decoder
       with a whole-block traceback. The design must make no more bit
       errors at each point than the floating-point decoder makes 0.5 dB
       lower.

The bit-error rate criterion is that at every rate from 1/2 to 5/6 the
decoder is within 0.15 dB of a decoder with a whole-block traceback fed the
same 6-bit soft inputs, at a bit-error rate of 1e-4 and with at least 100 bit
errors per point. Inputs are quantized at 8 per unit amplitude.

The sweep of ``make vit-ber`` gave the following Eb/N0 at a bit-error rate
of 1e-4, found by log-linear interpolation between points with at least 100
errors each.

.. list-table:: Eb/N0 at a bit-error rate of 1e-4
   :header-rows: 1

   * - Rate
     - Decision depth 89 to 104
     - Whole-block traceback
     - Loss
   * - 1/2
     - 3.460 dB
     - 3.460 dB
     - 0.000 dB
   * - 2/3
     - 3.873 dB
     - 3.873 dB
     - 0.000 dB
   * - 3/4
     - 4.501 dB
     - 4.501 dB
     - 0.000 dB
   * - 5/6
     - 5.009 dB
     - 5.009 dB
     - 0.000 dB

The following results were measured.

.. list-table:: Measured results
   :header-rows: 1

   * - Quantity
     - Result
     - Target
     - Measured by
   * - 900-step continue job at rate 3/4, start to completion
     - 1,031 cycles
     - 1,200
     - ``vit_throughput``
   * - The same job at the top level, issue to the return of ``vwait``
     - 1,029 cycles
     - 1,200
     - ``vit_top_decode_amber``
   * - Kill to acknowledge
     - 3 cycles, asserted at most 3
     - 3
     - ``vit_kill_*``
   * - Bit-error rate against a whole-block traceback, every rate
     - 0.000 dB at every rate
     - 0.15 dB
     - ``make vit-ber``
   * - ak_vit alone at the slow corner, 2.78 ns
     - met, worst slack 20 ps by the synthesis estimate, 39,270 cells and
       eight 128 x 64 RAMs
     - 0 ps
     - ``make vit-synth``
   * - ak_vit alone built for the period less 278 ps, netlist timing with
       ideal clock and wires by fan-out
     - worst slack 350 ps, no endpoint under 278 ps
     - 278 ps
     - ``make synth-margin-vit``, then ``tools/timing.sh`` on its netlist

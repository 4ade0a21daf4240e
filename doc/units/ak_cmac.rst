.. ============================================================================
.. ak_cmac.rst : complex MAC cluster unit specification
.. ============================================================================

==============================
ak_cmac Complex MAC Cluster
==============================

1 Design
========

ak_cmac is a cluster of four complex multipliers of 16 x 16 bits with 40-bit
accumulators. It runs one job at a time from a two-slot queue. A job reads
its operands as streams of four complex words per beat from the banks named
by its descriptors A and B, and writes vector results to a bank as a stream,
or returns scalar results in its completion record. Each stream port of the
cluster is connected by ak_mem to one bank, and the bank's address generator
produces every address, so the cluster sees only beats of four lanes.

The datapath is one pipeline of twelve stages shared by every job: input
capture, operand select with twiddle lookup, three multiply stages, complex
add, two butterfly or lane-sum adder stages, accumulate, clamp, and two
rounding stages. Each stage holds one multiply or one add of at most 40 bits
with its mux. The four complex multipliers are sixteen 16 x 16 multipliers.
Each is taken as four 8 x 8 byte products in the first multiply stage, the
two cross products are summed in the second, and the third adds that sum,
shifted by eight bits, to the high and low byte products.
The accumulator keeps its sum and a clamp flag, and the clamp to 40 bits is
applied in the stage after it, so the accumulate loop holds one add and its
mux. The two butterfly stages also form the lane sums of a VMUL (section
5.8), which adds the products of several lanes of one beat before rounding,
so that a receiver combines its antennas inside the cluster. A beat issues every
cycle while the streams flow. Output beats go through a sixteen-entry output
queue, and a read beat is taken only while the queue has room for every beat
in flight, so the pipeline never stalls on the write port.

The unit is made of nine modules: ``ak_cmac`` (top), ``ak_job_queue`` (job
queue and start choice), ``ak_cmac_ctl`` (passes, stream control,
completion and kill), ``ak_cmac_strm`` (stream read and write handshakes),
``ak_cmac_check`` (configuration check), ``ak_cmac_dp`` (pipeline and output
queue), ``ak_cmac_mul`` (complex product stages), ``ak_cmac_acc``
(accumulate and clamp stages) and ``ak_cmac_result`` (output headroom, DOT
result and saturation count), with the twiddle table ``ak_cmac_twiddle``.
The file list is ``rtl/cmac/cmac.f``.

A complex word holds I in bits 15:0 and Q in bits 31:16, both two's
complement. Lane ``m`` of a beat is bits ``32m+31:32m`` of ``rd_data`` and
``wr_data``.

2 Ports
=======

The following table lists the ports. ``UNIT`` is a parameter of type
``unit_e`` (``UNIT_CMAC0`` or ``UNIT_CMAC1``), used in the completion record.
The three stream ports are indexed A = 0, B = 1, D = 2, matching descriptor
slots 0, 1 and 2 of the job.

.. list-table:: ak_cmac ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous active-low reset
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
     - The queue has a free slot. Registered, and low while ``i_rst_n`` is
       low.
   * - ``o_idle``
     - out
     - logic
     - Registered. No job queued or running and no completion pending.
   * - ``i_bank_stat[16]``
     - in
     - ``bank_stat_t``
     - Bank status from ak_mem, ``ticket_serve`` used
   * - ``o_strm_req[3]``
     - out
     - ``strm_req_t``
     - Stream requests of ports A, B, D
   * - ``i_strm_rsp[3]``
     - in
     - ``strm_rsp_t``
     - Stream responses of ports A, B, D
   * - ``o_strm_ctl[3]``
     - out
     - ``strm_ctl_t``
     - Generator load and connection drop of ports A, B, D
   * - ``o_cpl_valid``
     - out
     - logic
     - A completion record is offered. Never depends on ``i_cpl_ready``.
   * - ``o_cpl``
     - out
     - ``cpl_t``
     - The completion record
   * - ``i_cpl_ready``
     - in
     - logic
     - The record is taken
   * - ``i_kill``
     - in
     - ``kill_t``
     - Kill of a task group, a level
   * - ``o_kill_ack``
     - out
     - logic
     - Registered. High while ``i_kill`` is valid and no job of its group is
       queued or running (section 3.5).

3 Job control
=============

3.1 Queue and start order
-------------------------

A job is taken when ``i_job_valid`` and ``o_job_ready`` are both high. It
enters the queue, which holds two jobs in issue order. A queued job is ready
when, for every descriptor slot ``d`` with ``desc_valid[d]`` set,
``i_bank_stat[desc[d].bank].ticket_serve`` equals ``ticket[d]``. The compare
is registered, so a job becomes ready at the earliest one cycle after it is
queued.

When no job is running and no completion is pending, the cluster starts one
ready job. A job taken in cycle t whose tickets are already served starts
with its loads in cycle t + 3. If both queued jobs are ready and belong to one group, the older one starts.
If they belong to different groups, the one with the earlier deadline starts:
an armed job ranks before an unarmed one, two armed jobs compare as
``deadline_a - deadline_b`` taken as a signed 32-bit number, and a tie starts
the older. The newer job never starts before an older job of its own group.

A job with ``fast`` set must only be offered while ``o_idle`` is high. It
starts in the cycle after it is taken, without a ticket check. ak_mem has
already loaded its generators with the job's descriptors, so the cluster
sends no load for the first pass of a fast job. A fast job offered while the
cluster is busy is queued and starts as soon as the cluster is free, still
without a load for its first pass. For every other job the cluster sends
``load`` with the job's descriptors, as issued, on each of ports A, B and D
whose ``desc_valid`` bit is set, in the first cycle of the job.

3.2 Passes and stream control
-----------------------------

A job runs as one or more passes. The first pass uses the descriptors as
issued. Before a later pass, the cluster waits until the previous pass has
taken its last read beat (``rd_last``), its pipeline is empty and every
output beat has been accepted. The lag passes of CORR are the exception and
follow each other as soon as the last read beat is taken. Where the next pass reloads the written port,
it also waits until that port shows ``idle``. It then sends
``load`` on the ports that the pass reloads, with a descriptor built from the
job's own descriptor of that slot. ``bank``, ``lo`` and ``hi`` are kept,
the fields that the job names are replaced, and the step field of a
reloaded linear descriptor is zero. Because the written bank shows
``idle`` before it is reloaded for reading, a pass never reads a word that
the previous pass has not yet written.

On the two-operand jobs a beat is taken from ports A and B together, when
both show ``rd_valid``. The lane mask of a read beat is the mask of port A.
Lanes whose mask bit is clear contribute zero and are written with their
mask bit clear.

At the end of a job, when its last output beat has been accepted and every
written port shows ``idle``, the cluster sends ``drop`` on every port whose
``desc_valid`` bit is set, and in the same cycle offers the completion
record. The record is held until ``i_cpl_ready``, and the next job starts
at the earliest in the cycle after the record is taken.

3.3 Completion record
---------------------

The completion record carries ``unit`` = ``UNIT``, and the job's ``ctx``,
``group``, ``epoch`` and ``slot``. Its status is chosen as follows, and
result words are zero unless a job says otherwise.

.. list-table:: Completion status
   :header-rows: 1

   * - Status
     - Condition
   * - ``CST_ABORTED``
     - The job was stopped by a kill (section 3.5). The result words are
       zero.
   * - ``CST_ERROR``
     - The job failed the configuration check (section 3.4). The result
       words are zero.
   * - ``CST_BOUNDS``
     - A port of the job reported ``fault``. The job stops as for a kill
       (no further writes, ports dropped). The result words are zero.
   * - ``CST_SATURATED``
     - The job completed and its saturation count (section 4.2) is not zero
   * - ``CST_DONE``
     - The job completed with no saturation

The common result word layout is shown below. Each job may add fields.

.. list-table:: Result word 1, common fields
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 15:0
     - sat_count
     - Number of saturation events of the job, saturating at 0xFFFF

3.4 Configuration check
-----------------------

Every job is checked when it starts. The following table gives the rules,
where ``|X|`` is the count of descriptor X with 0 read as 1,024, and N the
FFT size. A job that breaks one of them would wait for a stream that never
delivers, or leave a written port short of or past its count, so it is
refused instead. It starts like any other job, with its ports loaded, reads
and writes nothing, drops its ports two cycles later (in the next cycle for
an op code not in section 5) and completes with ``CST_ERROR`` (4). The next
job starts in the cycle after the record is taken.

.. list-table:: Configuration rules
   :header-rows: 1

   * - Op
     - Descriptor mask
     - Rules
   * - FFT
     - A, B
     - A read, ``|A| = N``, ``A.base`` a multiple of N, A linear with
       ``scan`` = 1 or mode 6 with the stage-0 step (p = 0, r = 1) with
       ``scan`` = 0. B write, mode 6, stage-0 step (p = 0, r = 0),
       ``|B| = N``, ``B.base`` a multiple of N.
   * - DOT
     - A, B
     - A and B read, ``|B| >= |A|``
   * - CORR
     - A, B, D
     - A linear read, B read, D write, ``|A| = |B|``
   * - VMUL
     - A, B, D
     - A and B read, D write, ``|B| >= |A|``. With ``sum`` = 0,
       ``|D| = |A|``. With ``sum`` = 1 (G = 2) or 2 (G = 4), ``|A|`` a
       multiple of G and ``|D| = |A| / G``. ``sum`` = 3 is refused.
   * - MATVEC
     - A, B, D
     - A and B read, D write, ``|B| = 16``, ``|D| = |A|``
   * - other
     -
     - always refused

The controller already refuses at issue a job that names descriptor slot 3,
for which the cluster has no port (illegal instruction fault).

3.5 Kill
--------

While ``i_kill.valid`` is high, jobs of the groups in ``i_kill.groups`` are
handled as follows:

* a queued job of the group is removed from the queue without a completion,
* a running job of the group stops at once: no further read beat is taken,
  every output beat not yet accepted is discarded and ``wr_valid`` is
  lowered in the next cycle, ``drop`` is sent on each of its ports, and a
  completion with ``CST_ABORTED`` is offered,
* a job of the group offered while the kill is high is accepted and
  discarded without a completion.

A write beat can still be accepted in the cycle in which the kill is first
seen. The drops of a stopped job are sent two cycles after that cycle.
``o_kill_ack`` is high, one register late, while ``i_kill.valid`` is high and
no job of the set is queued or running. It rises at the earliest in the cycle
of the drops and at the latest 2 cycles after the first kill cycle
(``CMAC_ACK_MAX``), which ``a_kill_ack_bound`` asserts. Jobs of other groups
continue.

3.6 Reset
---------

``i_rst_n`` clears the queue, stops a running job without drops or a
completion, and clears the output queue. ak_mem is reset with the unit. While
``i_rst_n`` is low, and in the cycle in which it is first sampled low,
``o_job_ready``, ``o_cpl_valid`` and every ``load`` and ``drop`` are low. A job
offered in the first cycle after reset is taken in the cycle after that,
when ``o_job_ready`` rises.

4 Arithmetic
============

4.1 Products and accumulation
-----------------------------

Every multiplier takes two 16-bit two's complement operands and gives the
exact 32-bit product. A complex product of ``a`` and ``b`` is

* ``re = a.re * b.re - a.im * b.im`` and ``im = a.re * b.im + a.im * b.re``,
* with conjugation of ``b``: ``re = a.re * b.re + a.im * b.im`` and
  ``im = a.im * b.re - a.re * b.im``,

both exact (33 bits). Accumulators hold 40 bits per component. An
accumulate adds an exact value to the accumulator and saturates the sum to
``[-2^39, 2^39 - 1]``, component by component.

4.2 Rounding and saturation
---------------------------

An output component is produced from an exact or accumulated value ``y`` and
a right shift ``k`` by ``out = sat16(rnd(y, k))``.

* ``rnd(y, 0) = y``. For ``k >= 1``, let ``q = floor(y / 2^k)`` and
  ``r = y - q * 2^k``. Then ``rnd(y, k) = q + 1`` if ``r > 2^(k-1)``, or if
  ``r = 2^(k-1)`` and ``q`` is odd, and ``q`` otherwise (round half to even).
* ``sat16`` clamps to ``[-32768, 32767]``.

A saturation event is one component clamped by ``sat16``, or one component of
one accumulate clamped to 40 bits. Output components written with their mask
bit clear are not rounded and count no event. The saturation count of a job
is the number of its events.

4.3 Headroom
------------

The headroom ``h(v)`` of a 16-bit value is the number of its leading bits
that equal its sign bit, less one (0 for 32767 and -32768, 15 for 0 and -1).
The headroom of a block of complex words is the minimum of ``h`` over the I
and Q components of every word of the block.

5 Jobs
======

5.1 Operations
--------------

The op code is the funct7 field of the ``issue`` instruction. The following
table lists the operations.

.. list-table:: Operations
   :header-rows: 1

   * - Op
     - Name
     - Descriptors
     - Description
   * - 0x01
     - FFT
     - A, B
     - Radix-4 FFT of 16, 64, 256 or 1,024 points, forward or inverse
   * - 0x02
     - DOT
     - A, B
     - Dot product, result in the completion record
   * - 0x03
     - CORR
     - A, B, D
     - Correlation of A against the taps in B, one output per lag
   * - 0x04
     - VMUL
     - A, B, D
     - Complex vector multiply, optionally summed over lanes
   * - 0x05
     - MATVEC
     - A, B, D
     - Matrix-vector product, matrix up to 4 x 4

Parameter word 0 configures every job. Parameter word 1 is read only by a
VMUL with lane sums (section 5.8), and parameter words 2 and 3 are unused.
Descriptor slot 3 must not be named by a job, because the cluster has no
port for it and would never drop its bank.

.. list-table:: Parameter word 0, FFT
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 1:0
     - size
     - N = 16, 64, 256, 1,024 for 0, 1, 2, 3. ``S = size + 2`` stages.
   * - 2
     - inverse
     - 1 for the inverse transform
   * - 3
     - scan
     - 1 to run the headroom pass before the first stage
   * - 7:4
     - h_in
     - Input headroom assumed by the first stage when ``scan`` is 0
   * - 31:8
     - 
     - Reserved, write zero

.. list-table:: Parameter word 0, other jobs
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 4:0
     - shift
     - Output right shift ``k`` of section 4.2, 0 to 31
   * - 5
     - conj
     - 1 to conjugate the B operand (DOT, CORR, VMUL)
   * - 7:6
     - sum
     - VMUL lane sums (section 5.8): 0 none, 1 pairs (G = 2), 2 all four
       lanes (G = 4), 3 refused. Reserved for the other jobs, which ignore it.
   * - 9:8
     - rows
     - Matrix rows R less one (MATVEC)
   * - 11:10
     - cols
     - Matrix columns C less one (MATVEC)
   * - 31:12
     - 
     - Reserved, write zero

5.2 FFT
-------

The FFT is a radix-4 decimation-in-time transform of ``N = 4^S`` points run
in ``S`` stages. Stage ``s`` reads one bank and writes the other, and every
beat is one butterfly: four operands read in one beat and four results
written in one beat. The input is read in digit-reversed order by the first
stage, so the last stage writes in natural order. The stages alternate
between the banks of descriptors A and B, and descriptor D is not used.

The input vector is in bank A at ``A.base``, in natural order, ``A.base`` a
multiple of N. Bank B is the work bank, at ``B.base``, also a multiple of N.
The output is in natural order in bank A when S is even (N = 16 and 256) and
in bank B when S is odd (N = 64 and 1,024), at the base of that descriptor.
Each bank is read and written in the memory unit's FFT-stage mode. Its step
field holds ``S`` in bits 2:0, the operand digit position ``p`` in bits 5:3
and the digit-reverse flag ``r`` in bit 6. Beat ``b`` (0 to N/4 - 1), lane
``m`` addresses offset ``((b >> 2p) << 2(p+1)) | (m << 2p) | (b mod 4^p)``
from the base, digit-reversed over S base-4 digits when ``r`` is set.

The passes are listed below. Passes that the table marks as issued use the
job's descriptors unchanged, so the firmware must write A and B exactly as
shown there. Reloaded descriptors take ``bank``, ``base``, ``lo`` and ``hi``
from the job's descriptor of the same port, with ``count`` = N and mode 6.

.. list-table:: FFT passes
   :header-rows: 1

   * - Pass
     - Port A
     - Port B
   * - Headroom (``scan`` = 1)
     - issued: mode 0 (linear), dir read, count N
     - issued: mode 6, dir write, p = 0, r = 0, count N (idle)
   * - Stage 0
     - read, p = 0, r = 1 (issued when ``scan`` = 0, reloaded otherwise)
     - write, p = 0, r = 0 (issued)
   * - Stage s, s odd
     - reloaded: write, p = s, r = 0
     - reloaded: read, p = s, r = 0
   * - Stage s >= 2, s even
     - reloaded: read, p = s, r = 0
     - reloaded: write, p = s, r = 0

The headroom pass reads the N input words and takes their block headroom
(section 4.3) as ``H_0``. Without it ``H_0`` is ``h_in``. Stage ``s`` is
scaled by the headroom ``H_s`` of its input block. For ``s >= 1``, ``H_s`` is
the block headroom of the N words written by stage ``s - 1``.

In beat ``b`` of stage ``s`` the operand in lane ``m`` is ``x_m``. Let
``j = b mod 4^s``. The operand is first multiplied by its twiddle:

* twiddle index ``e_m = (m * j * 4^(4-s)) mod 1024``, which is 0 for lane 0,
  and for every lane in stage 0,
* ``w_m = T(e_m)`` for the forward transform and its conjugate for the
  inverse (section 5.3),
* ``z_m = x_m * w_m``, the exact complex product of section 4.1.

The four products are then combined without rounding. In the forward
transform

* ``s02 = z0 + z2``, ``d02 = z0 - z2``, ``s13 = z1 + z3``, ``d13 = z1 - z3``,
* ``y0 = s02 + s13`` and ``y2 = s02 - s13``,
* ``y1 = (d02.re + d13.im, d02.im - d13.re)`` and
  ``y3 = (d02.re - d13.im, d02.im + d13.re)``.

The inverse transform exchanges ``y1`` and ``y3``. Result ``k`` of the beat
is ``sat16(rnd(y_k, 17 - H_s))`` for both components, written in lane ``k``.

Stage ``s`` multiplies the data by ``2^(H_s - 3)``. A block with headroom
``H`` has every component inside ``[-2^(15-H), 2^(15-H))``, and one stage
grows a component by at most ``4 * sqrt(2)``, so an FFT whose ``H_0`` is no
greater than the true input headroom never saturates.

The completion record carries the block exponent ``E``, the sum of
``3 - H_s`` over the S stages. The output word at offset ``k``, multiplied by
``2^E``, approximates ``X[k] = sum_n x[n] exp(-2 pi i n k / N)``, or
``sum_n x[n] exp(+2 pi i n k / N)`` for the inverse, which includes no
division by N.

.. list-table:: FFT result words
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 31:0
     - Block exponent E, signed
   * - 1
     - 15:0
     - sat_count
   * - 1
     - 19:16
     - Block headroom of the output
   * - 1
     - 20
     - Output bank: 0 A, 1 B
   * - 1
     - 31:21
     - Zero

5.3 Twiddle table
-----------------

The twiddle ``T(e)`` for index ``e`` stands for
``exp(-2 pi i e / 1024)`` in signed Q2.14, so 1.0 is 16,384. It is built from
a table of 256 entries. Entry ``t`` holds ``C(t) = round(16384 cos(2 pi t /
1024))`` and ``S(t) = round(16384 sin(2 pi t / 1024))``, rounded to the
nearest integer (no entry is a tie). The index of section 5.2 is always
below 768. With ``q = e >> 8`` (0 to 2) and ``t = e mod 256``, ``T(e)`` as
(re, im) is:

.. list-table:: Twiddle by quadrant
   :header-rows: 1

   * - q
     - Forward ``T(e)``
     - Inverse (conjugate)
   * - 0
     - (C, -S)
     - (C, S)
   * - 1
     - (-S, -C)
     - (-S, C)
   * - 2
     - (-C, S)
     - (-C, -S)

The table is generated by ``rtl/cmac/gen_twiddle.py`` into
``rtl/cmac/ak_cmac_twiddle.sv``.

5.4 DOT
-------

A and B are read together for the length of A, so ``B.count`` must be at
least ``A.count``. Every lane of a beat gives ``z_m = A_m * B_m``, with B conjugated when ``conj`` is set. Lanes with
their mask bit clear give zero. The beat sum ``z0 + z1 + z2 + z3`` (exact) is
accumulated into a 40-bit accumulator that starts at zero. At the end the
result is ``sat16(rnd(acc, shift))`` for each component. Result word 0 holds
the result with I in bits 15:0 and Q in bits 31:16.

5.5 CORR
--------

The taps are ``L = B.count`` words in B and the output is ``K = D.count``
words in D (a count of 0 means 1,024). Lag ``n`` (0 to K - 1) is

``acc_n = sum over i = 0 .. L - 1 of A[A.base + n + i] * B[B.base + i]``,

with B conjugated when ``conj`` is set, accumulated beat by beat as in DOT.
Beat ``t`` of lag ``n`` holds ``i = 4t`` to ``4t + 3``. The output word
``D[n] = sat16(rnd(acc_n, shift))`` for each component.

Each lag is one pass. Pass 0 uses A and B as issued, so A must be a linear
read of L words at ``A.base``. Pass ``n`` reloads A with ``base = A.base + n``
(modulo 1,024), ``count = L``, mode linear, dir read, and reloads B as issued.
D is loaded once, as issued, and is written one beat per four lags, lane
``m`` holding lag ``4u + m``, the last beat with the mask of the remaining
lags.

5.6 VMUL
--------

A and B are read together for the length of A, and D is written with one
beat per read beat. ``B.count`` must be at least ``A.count`` and ``D.count``
must equal it. Lane ``m`` of the written beat is
``sat16(rnd(A_m * B_m, shift))``, with B conjugated when ``conj`` is set, and
its mask is the mask of the read beat of A. This holds for ``sum`` = 0, and
a VMUL with lane sums follows section 5.8.

5.7 MATVEC
----------

The matrix M has R rows and C columns, and ``A.count`` is four times the
number of vectors. M is read from B as 16 words,
``M[r][c]`` at word ``4r + c`` from ``B.base`` (B.count must be 16), in the
first pass. The second pass reads A and writes D. Each beat of A is one
vector ``x``, with ``x[c]`` in lane ``c`` for ``c < C``. For each vector one
beat of D is written, with

``y[r] = sat16(rnd(sum over c = 0 .. C - 1 of M[r][c] * x[c], shift))``

in lane ``r`` for ``r < R``, accumulated in the order of ``c``, and zero in
lanes ``r >= R``. Every lane of the written beat has its mask bit set.
Conjugation does not apply. Both passes use the descriptors as issued.

5.8 Lane sums
-------------

A VMUL whose ``sum`` field is 1 or 2 adds the products of G = 2 or G = 4
consecutive elements before rounding and writes one word per group, so D
receives ``|A| / G`` words. It reads A and B and writes D as a plain VMUL
does, one read beat per cycle. With ``p_e`` the exact product (section 4.1)
of element ``e`` of the aligned A operand defined below and element ``e`` of
B, B conjugated when ``conj`` is set, output word ``k`` (0 to
``|A| / G - 1``) is

``D[k] = sat16(rnd(sum over i = 0 .. G - 1 of p_(G k + i), shift))``

for each component. The sum is exact (35 bits), and it is neither
accumulated nor clamped to 40 bits, so saturation events come only from
``sat16``, two per output word at most. Because ``|A|`` is a multiple of G,
a group never spans two beats. With G = 2 a beat gives the sums of lanes 0
and 1 and of lanes 2 and 3, or only the first when the last beat holds two
elements. With G = 4 a beat gives one sum. Output word k goes to element k
of D, so a write beat is filled by two read beats (G = 2) or four (G = 4),
and the last write beat has the mask of the words that remain.

The A operand of each lane can be shifted right before the multiply, to
bring operands with different block exponents to one scale. Parameter word 1
holds a shift ``r_m`` (0 to 15) for each lane ``m`` of the read beat, and lane
``m`` multiplies ``floor(A / 2^r_m)``, taken for each component, in place of
``A``. Element ``e`` travels in lane ``e mod 4``.

.. list-table:: Parameter word 1, VMUL with lane sums
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 3:0
     - align0
     - Right shift ``r_0`` of the A operand in lane 0
   * - 7:4
     - align1
     - Right shift ``r_1`` of the A operand in lane 1
   * - 11:8
     - align2
     - Right shift ``r_2`` of the A operand in lane 2
   * - 15:12
     - align3
     - Right shift ``r_3`` of the A operand in lane 3
   * - 31:16
     -
     - Reserved, write zero

To combine antennas, each group of G elements must hold one bin of G
antennas. The memory unit's reversed address modes deliver that from
antennas stored one after another, 256 words apart, with one beat per cycle
(ak_mem sections 3.3 and 3.5). The following table gives the descriptors
for 256-bin spectra. Bins come out in reversed order, and the D descriptor
puts them back in natural order.

.. list-table:: Descriptors for antenna combining of 256 bins
   :header-rows: 1

   * - G
     - Antennas in A and B
     - A and B
     - D
   * - 2
     - antenna ``a`` at ``base + 256 a``, a = 0, 1, base a multiple of 512
     - bit-reversed, w = 9, count 512. Element ``2 j + a`` is bin
       ``rev_8(j)`` of antenna ``a``.
     - bit-reversed, w = 8, count 256, base a multiple of 256
   * - 4
     - antenna ``a`` at ``256 a``, a = 0 to 3
     - digit-reversed, d = 5, count 1,024. Element ``4 j + a`` is bin
       ``drev_4(j)`` of antenna ``a``.
     - digit-reversed, d = 4, count 256, base a multiple of 256

No circular window serves instead. Over a window of 512 words a step of 256
returns to the same bin every two elements, and a window of 511 words, whose
offsets do interleave the two antennas, is refused as a bounds fault because
four steps exceed its length (ak_mem sections 3.3 and 3.4).

6 Performance
=============

A pass takes one cycle per beat while its streams flow. A beat spends twelve
cycles in the pipeline before it enters the output queue. Between two FFT
passes the pipeline drains and the written bank must show ``idle``, so each
pass adds its drain and the bank's read latency to the N/4 beats. CORR runs
one pass per lag, each adding the read latency of its reload, and MATVEC
takes one cycle per matrix column of each vector. A VMUL with lane sums takes
one cycle per read beat, the same as without them. Through the memory
unit's RTL, a pair sum of 512 elements in bit-reversed order takes 157
cycles from the cycle after the job is taken to its completion, and an
all-lane sum of 1,024 elements in digit- or bit-reversed order 285 cycles,
against 93 for a plain VMUL of 256 elements (``make test TESTS=cmac_lane_sum_with_mem_seed_amber``).

The following table gives the FFT job time from issue to completion with the
headroom pass. The first column is measured by ``make test
TESTS=cmac_fft_sizes_seed_amber``, whose bank model delivers the first read
beat two cycles after a load and lands writes three cycles after they are
taken. The second is measured by ``make test TESTS=cmac_with_mem_seed_amber``
through the memory unit's RTL.

.. list-table:: FFT job time, headroom pass included
   :header-rows: 1

   * - N
     - Passes
     - Cycles, bank model
     - Cycles, memory unit
   * - 16
     - 3
     - 57
     - 75
   * - 64
     - 4
     - 128
     - 152
   * - 256
     - 5
     - 403
     - 433
   * - 1,024
     - 6
     - 1,638
     - 1,674

The FFT's SQNR against a double-precision FFT of the same 16-bit input is
measured by ``make sqnr`` on the RTL with the headroom pass, for every size,
forward and inverse, with OFDM-like and Gaussian inputs whose largest
component lies from full scale down to 48 dB below it in 3 dB steps. The
target is 60 dB at every point. The worst measured point is 65.0 dB
(N = 1,024, 18 dB below full scale).

7 Verification
==============

The unit testbench (``dv/unit/cmac``) connects the unit to a behavioural
model of three bank ports, with bank tickets, read prefetch, write latency,
random backpressure and injected bounds faults. Expected bank contents and
completion records come from a NumPy model written from sections 4 and 5
(``dv/unit/cmac/cmac_model.py``), and the test inputs are listed under
``dv/tests/cases/cmac``. The tests are listed in ``dv/tests/lists/cmac.list``
and cover every FFT size forward and inverse, FFTs without the headroom pass
and with saturation, back-to-back FFTs with both exponents checked, every
other job with partial beats and saturation, deadline order and fast start,
kill of a running and of a queued job, bounds faults, reset in mid-job
(also for one cycle, driven just after the rising edge, with write
backpressure), random job mixes on fixed seeds and random initial state.
``cmac_bad_config_seed_amber`` issues a job that breaks each rule of section
3.4 in turn, each followed at once by a VMUL of another group, and checks that
the refused job completes with ``CST_ERROR`` and writes nothing and that the
VMUL takes no more than 8 cycles longer than it does on an idle cluster. The bank model
leaves the data of masked read lanes unknown, as the memory unit does. A
further test (``cmac_with_mem_seed_amber``) runs FFTs of every size and each
other job through the memory unit's RTL, loading and checking the banks
through its debug port.

The lane sums of section 5.8 are tested by ``cmac_lane_sum_*``. Their
expected values come from the same NumPy model, which forms each group sum
from the element products as section 5.8 states. The cases cover both group
sizes at lengths of one partial beat, several whole and partial beats and the
full bank, operand alignment including the largest shift, saturation at
shifts 0, 30 and 31, the bit- and digit-reversed layouts of the table above,
a fast start, and plain jobs of every kind after a lane sum.
``cmac_lane_sum_kill_seed_amber`` kills a running and a queued lane sum,
lets another group's lane sum finish meanwhile, and injects a bounds fault on
the written port of a fourth.
``cmac_lane_sum_refused_seed_amber`` issues each refused setting of section
3.4, each followed at once by a VMUL of another group held to 44 cycles, and
``cmac_lane_sum_random_*`` mixes lane sums of random length, alignment and
backpressure with the other jobs. ``cmac_lane_sum_with_mem_seed_amber`` runs
the layouts of the table above through the memory unit's RTL and fails if a
job of N elements takes more than N / 4 + 32 cycles. The bank model of the
unit testbench also fails a write beat that sets a mask bit past the count of
its port.

8 Second instance
=================

The top level holds two instances of the cluster. CMAC0 is
``ak_cmac #(.UNIT(UNIT_CMAC0))`` on stream ports ``PORT_CMAC0_A``, ``_B`` and
``_D``, and CMAC1 is ``ak_cmac #(.UNIT(UNIT_CMAC1))`` on ``PORT_CMAC1_A``,
``_B`` and ``_D``. The two share nothing but the job bus, the kill and the
completion arbiter, so they run jobs at the same time on different banks.
Firmware addresses them by the unit field of ``issue`` (0 or 1), and the
same program runs on either. The parameter only sets ``unit`` in the
completion record.

The top-level tests ``top_jobs_three_clusters_*`` run DOT, CORR, VMUL and
MATVEC jobs on both instances from two contexts running the same program,
with both clusters busy at once, and compare every result slot and output
word with the reference model. ``top_dr04_same_cycle_completions`` issues
pairs of jobs to CMAC0 and CMAC1, and to CMAC0 and the ALU cluster, so that
both complete for one context in the same cycle, and checks that both
records reach their slots in unit-number order.

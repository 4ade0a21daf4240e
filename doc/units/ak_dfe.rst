.. ============================================================================
.. ak_dfe.rst : front end unit datasheet
.. ============================================================================

=================================
ak_dfe Front End
=================================

1 Design
========

ak_dfe takes samples from the five sample ports and writes them into capture
rings in the data banks. It has two capture channels. A channel owns a set of
ports that strobe together, and each of those ports writes its own ring bank
at a common write index, so sample ``n`` of every antenna of a channel sits at
the same word of its bank. A ring is a whole bank of 1,024 words.

Before a trigger a channel overwrites its ring continuously. A trigger
records the trigger index, keeps a programmable amount of history before it,
hands every ring bank of the channel to the channel's packet group and posts
DETECT to that group. From then on the channel keeps writing, but never over
a sample that firmware has not released. Firmware releases consumed samples
by writing an index. A sample that finds the ring full is dropped and counted.
When the group gives the banks back, the channel returns to overwriting.

A trigger comes from the software trigger register or from the channel's
delayed-autocorrelation detector, which is gated by a noise-floor estimate
(section 8). An AGC per channel steps the gain words mapped to it before a
packet, with a settle time after each step.

2 Ports
=======

The unit's ports are listed below. Types are those of the shared package.

.. list-table:: ak_dfe ports
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1, 1
     - Clock and synchronous active-low reset
   * - ``i_sample_valid``
     - in
     - ``[5]``
     - Sample strobe per port
   * - ``i_sample_i``, ``i_sample_q``
     - in
     - ``[5][12]``
     - Sample per port, two's complement
   * - ``o_gain_word``
     - out
     - ``[4][6]``
     - Gain words toward the radio
   * - ``o_gain_strobe``
     - out
     - 1
     - High for the one cycle in which any gain word changes
   * - ``o_cap_wr``
     - out
     - ``cap_wr_t [5]``
     - Capture write per sample port to ak_mem
   * - ``o_cap_chan``
     - out
     - ``[5][1]``
     - Channel that drives each port's capture write, valid with it
   * - ``o_cap_own``
     - out
     - ``cap_own_t [2]``
     - Ring ownership request per channel to ak_mem
   * - ``i_bank_stat``
     - in
     - ``bank_stat_t [16]``
     - Bank status from ak_mem (only ``owner`` is used)
   * - ``i_chan_home``
     - in
     - 2
     - Per channel: every bank bound to it is back with no ticket
       outstanding and no return owed (from ak_mem)
   * - ``o_ev_post``
     - out
     - ``ev_post_t [4]``
     - Event posts to ak_sched, slot ``e`` carries event ``e`` (DETECT0,
       DETECT1, WMARK0, WMARK1)
   * - ``i_kill``
     - in
     - ``kill_t``
     - Abort in progress for a set of groups (level)
   * - ``i_rearm_valid``, ``i_rearm_groups``
     - in
     - 1, 32
     - Pulse at the last step of an abort, naming the set of aborted groups
   * - ``i_reg_req``, ``o_reg_rsp``
     - in, out
     - ``bus_req_t``, ``bus_rsp_t``
     - Register bus from ak_cfg
   * - ``o_overflow``
     - out
     - 1
     - High for one cycle after each cycle in which a channel drops a sample
   * - ``o_cap_trace``
     - out
     - ``capture_trace_t``
     - Capture trace for testbenches (``doc/interface.rst`` section 10),
       unused by the design

3 Capture
=========

3.1 Channels, ports and banks
-----------------------------

``CAP_CFG.PORTS`` of a channel is the set of ports it captures. The lowest
port of the set is the lead port. The lead port's strobe decides when the
channel writes. At each lead strobe every port of the set writes the sample
present on its inputs in that cycle, whether or not its own strobe is high.
A port of the set whose strobe differs from the lead's in any cycle sets
``CAP_STAT.SKEW``.

Port ``p`` of a channel writes to bank ``CAP_BANKS.BANKp`` of that channel. A
port must belong to one enabled channel at most. If both channels name a
port, the port belongs to channel 0 in every cycle in which channel 0 is
ARMED, HANDING or TRIGGERED, and channel 1's write of the port is lost for a
sample that channel 1 takes in such a cycle. Nothing else of channel 1
changes. Its lead port still decides when
it takes a sample, its other ports are written, and WR, FILL and DROP count
the sample as section 3.4 gives, so a lost write still steps WR. While
channel 0 is disabled or ARMING, channel 1 writes the port.

A captured sample is one 32-bit word with I in bits 15:0 and Q in bits 31:16,
each the 12-bit input shifted left by four. Sample index ``n`` is written to
word ``n mod 1024`` of every bank of the channel.

3.2 Ring ownership
------------------

When a channel is enabled it sends ``COP_BIND`` with the bank of each of its
ports. ak_mem makes each of those banks that is FREE owned by the channel,
with the channel as its home. The channel stays in ARMING until every ring
bank shows the channel as owner, and only then starts writing. When a channel
is disabled it sends ``COP_UNBIND``, which gives every bank whose home is the
channel home FREE, and owner FREE where the channel still owns it.

A trigger sends ``COP_HAND`` with the packet group ``CAP_CFG.GROUP``. ak_mem
gives every bank owned by the channel to the group. The channel keeps writing
to its banks while the group owns them. The ring has come back when every
ring bank again shows the channel as owner, which happens after the group
releases each bank with ``release`` or after an abort of the group.

The channel registers the owners of its ring banks, so it acts on an owner
change a cycle late. Let X be the edge from which ``i_bank_stat`` shows the
new owner on every ring bank. The channel then reacts as listed below, for
every sample rate.

.. list-table:: Reaction to an owner change
   :header-rows: 1

   * - Change
     - Reaction
   * - Bind done (ARMING, every ring bank owned by the channel)
     - ARMED from edge X+2. The first sample written is the lead-port
       sample presented at edge X+2.
   * - Hand-over done (HANDING, every ring bank owned by the packet group)
     - TRIGGERED from edge X+2. DETECT is on ``o_ev_post`` in the cycle
       after edge X+2.
   * - Ring back (TRIGGERED, every ring bank owned by the channel)
     - ARMED, or HANDING for a held trigger, from edge X+2. The lead-port
       sample presented at edge X+1 is the first handled after the return,
       so it is overwritten in ARMED or taken under the held trigger, whose
       TRIG and K use WR and AGE from before that sample.

The ring back also needs ``i_chan_home`` high in the cycle after edge X+1.
If it rises later, at edge Y, the return is taken at edge Y+1 with the
sample presented at edge Y. ak_mem registers ``o_chan_home`` from the owners,
so for a ring with no ticket outstanding and no return owed it is high from
edge X+1 and the table holds.

3.3 Channel states
------------------

A channel is always in one of the states below. ``CAP_STAT.STATE`` reads it.

.. list-table:: Channel states
   :header-rows: 1

   * - Code
     - State
     - Writes
     - Leaves when
   * - 0
     - DISABLED
     - none
     - ``CAP_CTRL.ENABLE`` is set (to ARMING)
   * - 1
     - ARMING
     - none
     - every ring bank is owned by the channel (to ARMED)
   * - 2
     - ARMED
     - overwrite
     - a trigger is applied (to HANDING)
   * - 3
     - HANDING
     - flow
     - every ring bank is owned by the packet group (to TRIGGERED, DETECT
       is posted)
   * - 4
     - TRIGGERED
     - flow
     - the ring has come back, which means every ring bank is owned by the
       channel and ak_mem reports no ticket outstanding and no return owed
       on them (``i_chan_home``) (to HANDING if a trigger is held, else to
       ARMED)

Clearing ``CAP_CTRL.ENABLE`` goes to DISABLED from every state.

3.4 Indexes and fill
--------------------

A channel keeps the counts below. Indexes are 16 bits and wrap modulo 2^16.
They are set to zero when the channel is enabled.

.. list-table:: Channel counts
   :header-rows: 1

   * - Name
     - Width
     - Meaning
   * - WR
     - 16
     - Index of the next sample to be written (``CAP_WRIDX``)
   * - BASE
     - 16
     - Oldest sample not yet released, meaningful in HANDING and TRIGGERED
       (``CAP_REL`` read)
   * - FILL
     - 11
     - Samples held, 0 to 1,024 (``CAP_FILL``). In ARMED it is the number of
       samples of history in the ring. In HANDING and TRIGGERED it is
       ``WR - BASE``.
   * - INTACT
     - 11
     - Samples written since the channel was enabled, held at 1,024
       (internal)
   * - TRIG
     - 16
     - Index of the trigger sample of the last applied trigger
       (``CAP_TRIGIDX``)
   * - DROP
     - 32
     - Samples dropped since the channel was enabled, held at
       0xFFFF_FFFF (``CAP_DROP``)

Every lead strobe in ARMED, HANDING or TRIGGERED is one sample. It is handled
by the first rule that applies:

1. In ARMED the sample is written at index WR. WR increments and FILL
   increments unless it is already 1,024, in which case the oldest sample is
   overwritten.
2. In HANDING or TRIGGERED with FILL below 1,024 the sample is written at
   index WR, and WR and FILL increment.
3. In HANDING or TRIGGERED with FILL at 1,024 the sample is dropped. DROP
   increments, ``CAP_STAT.OVF`` is set and ``o_overflow`` pulses for one
   cycle. WR does not move, so the indexes of written samples stay
   contiguous and DROP is the only record of the gap.

INTACT increments with every written sample up to 1,024. Samples in ARMING
and DISABLED are ignored and not counted.

3.5 Trigger and pre-trigger history
-----------------------------------

A trigger is applied in ARMED when the packet group is not being aborted. Let
``PRE`` be ``CAP_PRE`` (0 to 1,023). Applying a trigger at write index WR
sets:

* ``TRIG = WR``, so the trigger sample is the next sample written,
* ``K = min(PRE, FILL)``, the history kept,
* ``BASE = WR - K`` and ``FILL = K``,
* state HANDING, and ``COP_HAND`` is sent.

The sample of the same cycle is then handled by rule 2. Because K is at most
1,023 the trigger sample is never dropped. The history before the trigger is
``BASE`` to ``TRIG - 1``, and samples older than BASE may be overwritten from
then on. When every ring bank shows the packet group as owner, the channel
goes to TRIGGERED and posts DETECT (DETECT0 for channel 0) to the packet
group. ``CAP_TRIGIDX`` is valid from the time DETECT is posted.

A software trigger is a write to ``CAP_TRIG`` with bit 0 set. For a write
taken on the register bus at rising edge ``e``, the first sample after the
trigger is the first lead-port sample presented at edge ``e`` or later.

3.6 Release
-----------

Firmware releases consumed samples by writing the index of the oldest sample
it still needs to ``CAP_REL``. For a write of R, the amount is
``A = (R - BASE) mod 2^16``. The release is applied only if the channel is in
HANDING or TRIGGERED and A is at most FILL. It then sets ``BASE = R`` and
``FILL = FILL - A``. Otherwise it has no effect and sets ``CAP_STAT.RELERR``.
Writing the current BASE releases nothing and is not an error.

For a release taken at edge ``e``, the amount is computed against BASE at
edge ``e+1`` and applied at edge ``e+2``. The freed space is available to the
lead-port sample presented at edge ``e+1`` and later. A release is ignored
with RELERR if a trigger is applied, the ring returns to ARMED or the channel
is disabled at edge ``e+1`` or ``e+2``. The register bus is not ready in the
cycle after a release is taken, so two releases never overlap.

3.7 Watermark
-------------

``CAP_WMARK`` sets a fill level L. Level 0 and levels above 1,024 disable the
watermark. The channel has a watermark flag, which is set at every edge at
which FILL is below L. At an edge in TRIGGERED at which the flag is set and
FILL is at least L, WMARK (WMARK0 for channel 0) is posted to the packet group
and the flag is cleared. So WMARK is posted once each time FILL rises to L,
and again only after releases have brought FILL below L. FILL here is the
registered value before the edge's own update. A fill already at L when
DETECT is posted gives a WMARK right after it. No WMARK is posted while the
channel waits for an abort to finish (section 3.9).

3.8 Held trigger
----------------

A trigger that arrives in HANDING or TRIGGERED, or in ARMED while the packet
group is being aborted, is held. Only one trigger is held. A second trigger
while one is held has no effect, except in the cycle in which the held
trigger is applied, where the new trigger is held in its place. A trigger
in DISABLED or ARMING has no effect. ``CAP_STAT.HELD`` shows a held trigger.
The channel counts the samples written since the trigger was held as AGE
(held at 1,024), and notes ``PRE`` at that time.

A search point can discard a held trigger (section 3.10).

A held trigger is applied as soon as the ring is available: in ARMED once the
group's abort has ended, and in TRIGGERED when the ring has come back. The
ring then goes straight back to HANDING without passing through ARMED. The
held trigger is applied as in section 3.5 with these values:

* ``TRIG = WR - AGE``,
* ``K = min(AGE + PRE, INTACT)``,
* ``BASE = WR - K`` and ``FILL = K``.

While a trigger is held the channel keeps writing under the flow rules, so
the samples from TRIG on stay in the ring unless firmware released them. If
more than 1,024 samples have been written since the trigger was held, AGE
stays at 1,024 and TRIG is the oldest sample in the ring at the cycle that
applies it, which for a ring back is set by the edge of the return
(section 3.2). When K is 1,024, the sample of the applying cycle is dropped
by rule 3.

When the ring comes back with no trigger held, the channel goes to ARMED
with ``FILL = INTACT`` and overwrites again.

3.9 Abort and re-arm
--------------------

When ``i_kill`` names the packet group of a channel in HANDING or TRIGGERED,
the channel sets ``CAP_STAT.ABORT_WAIT``. While it is set, the return of the
ring is not acted on and no WMARK is posted. Writing continues under the flow
rules. The re-arm pulse from ak_sched for the packet group clears ABORT_WAIT
and moves a channel in HANDING to TRIGGERED without posting DETECT. The
channel then acts on the ring as in section 3.8, so a trigger held during a
false detect is posted after the abort has ended and the group's deadline has
been disarmed. A re-arm for any other group, or with ABORT_WAIT clear, has no
effect.

ABORT_WAIT is registered, so it is set only in the cycle after ``i_kill``
first names the packet group. A held trigger is not applied in that first
cycle either, also when the ring comes back in it, so the ring is never
handed to a group that is being aborted and the trigger is posted after the
re-arm.

3.10 Search point
-----------------

Firmware sets a search point to name the sample from which it wants the next
detection. Set at the end of the packet it is receiving, it drops a fire held
from inside that packet, so that the one held trigger is left for the first
fire of the packet behind. The restart also lets the detector fire again on a
preamble, or any periodic signal, that is still on air at the point, as long
as the power gate still holds against NF, which follows the preamble while
the channel is ARMED (section 8.3). It is
written to ``CAP_TRIG`` with FROM set and the index in INDEX, alone or with a
software trigger. For a write taken at edge ``e``, the following happens in the
cycle after edge ``e``:

* a held trigger whose trigger sample (WR when it was held) is before the
  index is discarded, unless the held trigger is applied in that cycle,
* detector fires are muted from the fire that acts as a trigger taken at
  edge ``e`` (section 8.4) up to the decision of the restart sample, so they
  are counted in ``DET_STAT`` but do not act on the channel,
* ``CAP_STAT.FROM`` is set.

The restart sample is the first lead-port sample presented at edge ``e+1`` or
later that the channel takes in ARMED, HANDING or TRIGGERED with WR at or past
the index. The detector sample presented with it, or the next detector sample
if the detector port has no strobe then, is decided from SEARCH with count
zero (section 8.4). Its fire and every later one act on the channel again.
``CAP_STAT.FROM`` clears when the restart sample is taken.

Indexes compare modulo 2^16, so an index is before another when their
difference modulo 2^16 is 32,768 or more. A search point must therefore lie
less than 32,768 samples ahead of WR when it is written, and a held trigger
more than 32,767 samples older than the point is kept rather than dropped,
because the compare sees it as after the point. Firmware sets the point within
one packet's length of WR, far inside that range. An index that WR has already passed
makes the next sample taken the restart sample. WR does not move while the
ring is full, so an index ahead of WR is reached only after releases make
room. A software trigger in the same write is handled as in sections 3.5
and 3.8 and is never discarded, and it is held in place of a held trigger
that the point discards. A new search point written before the restart
sample of the previous one is decided cancels that restart. The restart
sample is decided at edge ``k+8``, where k is the edge at which its detector
sample is presented, so a point taken at edge ``k+8`` or earlier cancels the
restart and a later one does not. A search point written
while the channel is disabled has no effect, and disabling the channel
clears it.

4 Gain words
============

The four gain words are the bytes of register ``GAIN``. They are set by a
write to ``GAIN`` and stepped by the AGC (section 8.5). A write that changes
any word updates ``o_gain_word`` and raises ``o_gain_strobe`` for one cycle,
both from the edge at which the write is taken. A write that changes no word
gives no strobe.

5 Registers
===========

The unit's registers lie at offsets 0x900 to 0x9FF from 0x2_0000. Channel
``c`` has its registers at 0x900 + 0x40 c, listed below with the offset
within the channel block. Every register is 32 bits. Unlisted bits read zero
and are ignored on write. The bus answers every taken request one cycle later.
An access to an unlisted offset, and a write to ``CAP_CFG``, ``CAP_BANKS`` or
``DET_CFG`` while the channel's ENABLE is set, has no effect and returns an
error. Writes to read-only registers and writes without all four byte
strobes return an error too. The detector and AGC registers are given in
section 8.6.

.. list-table:: Channel registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Bits
     - Description
   * - 0x00
     - CAP_CTRL
     - RW
     - 0 ENABLE
     - Enable. Setting it sends BIND and resets WR, BASE, FILL, INTACT, TRIG,
       DROP, the held trigger and the status bits. Clearing it sends UNBIND.
       For a write clearing it taken at edge ``e``, reads taken at edge
       ``e+3`` or later return zero in CAP_WRIDX, CAP_REL, CAP_FILL and
       CAP_TRIGIDX and in HELD and ABORT_WAIT while the channel is disabled.
       DROP, OVF, RELERR and SKEW keep their values until the next enable,
       and the three flags can still be cleared by writing 1.
   * - 0x04
     - CAP_CFG
     - RW
     - 4:0 PORTS, 12:8 GROUP
     - Ports of the channel and its packet group
   * - 0x08
     - CAP_BANKS
     - RW
     - 4p+3:4p BANKp, p = 0 to 4
     - Ring bank of port p
   * - 0x0C
     - CAP_PRE
     - RW
     - 9:0 PRE
     - Pre-trigger history in samples
   * - 0x10
     - CAP_WMARK
     - RW
     - 10:0 LEVEL
     - Watermark fill level
   * - 0x14
     - CAP_TRIG
     - W
     - 0 TRIG, 1 FROM, 31:16 INDEX
     - Software trigger when written with TRIG set, search point at INDEX
       when written with FROM set (section 3.10). Reads zero.
   * - 0x18
     - CAP_REL
     - RW
     - 15:0 INDEX
     - Write releases up to INDEX. Read returns BASE.
   * - 0x1C
     - CAP_WRIDX
     - R
     - 15:0 WR
     - Write index
   * - 0x20
     - CAP_TRIGIDX
     - R
     - 15:0 TRIG
     - Trigger index
   * - 0x24
     - CAP_FILL
     - R
     - 10:0 FILL
     - Fill
   * - 0x28
     - CAP_DROP
     - R
     - 31:0 DROP
     - Dropped samples
   * - 0x2C
     - CAP_STAT
     - R, W1C
     - 2:0 STATE, 4 HELD, 5 ABORT_WAIT, 6 FROM, 8 OVF, 9 RELERR, 10 SKEW
     - State and flags. OVF, RELERR and SKEW are sticky and cleared by
       writing 1. A write only affects those three bits.

The global registers are listed below.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Bits
     - Description
   * - 0x980
     - GAIN
     - RW
     - 5:0 WORD0, 13:8 WORD1, 21:16 WORD2, 29:24 WORD3
     - Gain words

All fields reset to zero.

6 Reset
=======

While ``i_rst_n`` is low, including the cycle in which it is first sampled
low, the unit drives no capture write, ownership request, event, overflow or
register response, the gain words are zero, and ``o_reg_rsp.ready`` is low.
These outputs are gated with ``i_rst_n`` for that reason. Both channels are
DISABLED after reset. A register access at the first edge at which
``i_rst_n`` is sampled high is handled normally. A sample at that edge is
ignored because no channel is enabled yet. Reset sends no UNBIND, because
ak_mem is reset together with the unit and returns every bank to FREE.

7 Timing
========

The unit is pipelined for the 360 MHz clock. A port sample is registered at
its input edge and its capture write leaves on ``o_cap_wr`` at the next edge.
The channel update holds at most one 16-bit add with its compare and mux per
stage, and the release amount is computed a stage ahead of its use. The
abort input only selects between results computed with and without it,
because it arrives late in the cycle.

The detector takes ten stages, listed below. A fire for the sample presented
at edge ``k`` reaches the channel at edge ``k+10`` (section 8.4).

.. list-table:: Detector stages
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - Delay line
   * - B
     - Products (12 x 12), each as two halves of the delayed sample
   * - C
     - Correlation and power terms, each the sum of four halves
   * - D
     - Window difference, zero in a cycle without a sample, with the term
       that leaves at the next sample picked now
   * - E
     - Window sums
   * - F
     - Magnitudes, threshold product rows added in pairs
   * - G
     - Noise-floor update, larger and smaller magnitude, threshold pairs
       added in fours, gate product rows added in pairs
   * - H
     - Metric, threshold products completed, gate pairs added in fours
   * - I
     - Threshold compares, gate product completed within its compare
   * - J
     - Decision and AGC step

The threshold and gate products (8 by 29 bits) are sums of shifted rows spread
over three stages. The noise-floor update is a three-input add in one stage,
so that each sample sees the estimate left by the sample before it. It is
built as a carry-save step and a carry-select add. ``DET_NF`` shows a
sample's update from edge ``k+7``.

Built alone for the period less 278 ps (``make synth-margin-dfe``), the unit
has a worst slack of 434.5 ps at the 2.78 ns clock by the netlist timing of
``tools/timing.sh ak_dfe 278`` on that netlist, with the search point
included, so no endpoint is under the 278 ps margin. Its ports are timed
there with 30 % of the period outside the unit on each side. In the whole
design built the same way (``make synth-margin``, then ``make
timing-margin``), four ak_dfe endpoints are under 278 ps, all in the
detector and the worst at 245.0 ps from ``h_gate_r`` into ``i_gate_r``. The
clock is met there, and the margin is listed as missed in the known issues.

8 Detector, noise floor and AGC
===============================

8.1 Detector samples
--------------------

Each channel has a delayed-autocorrelation detector on one port,
``DET_CFG.PORT``, which may be any of the five ports (values 5 to 7 select no
port). The detector arithmetic runs while the channel is enabled. Every strobe of its port is one detector
sample. If the write that sets
``CAP_CTRL.ENABLE`` is taken at edge ``e``, sample 0 is the first strobe
presented at edge ``e+1`` or later. The sample is ``x[n] = I + jQ`` with the
12-bit input values, and ``x[n] = 0`` for ``n < 0``. Enabling the channel
clears the delay line, the window, the sums, NF, the decision state, the
settle count and the fire count at edge ``e+1``, together with DROP. While
the channel is disabled, NF, the decision state and the fire count keep
their values and can be read. If the write that clears ``CAP_CTRL.ENABLE``
is taken at edge ``e``, NF takes the detector samples presented at edge
``e-6`` or earlier and the decision takes those presented at edge ``e-9`` or
earlier. ``DET_CFG`` can be written only while the channel is disabled.

8.2 Arithmetic
--------------

Let ``D`` be ``DET_CFG.DELAY`` and ``W`` be ``DET_CFG.WINDOW``, each 1 to 32,
where a field value of 0 means 32. For each sample:

* ``cr[n] = I[n] I[n-D] + Q[n] Q[n-D]`` and
  ``ci[n] = Q[n] I[n-D] - I[n] Q[n-D]``,
* ``p[n] = I[n-D]^2 + Q[n-D]^2``,
* ``Cr[n]``, ``Ci[n]`` and ``P[n]`` are the sums of ``cr``, ``ci`` and ``p``
  over samples ``n-W+1`` to ``n``,
* ``M[n] = max(|Cr|, |Ci|) + floor(min(|Cr|, |Ci|) / 2)``,
* ``HI[n]`` is true when ``P[n] > 0`` and ``256 M[n] >= TH_HI P[n]``,
* ``LO[n]`` is true when ``P[n] > 0`` and ``256 M[n] >= TH_LO P[n]``,
* ``GATE[n]`` is true when ``16 P[n] > GATE NF[n-1]``.

All of it is exact integer arithmetic. The widths hold every value without
overflow (``Cr`` and ``Ci`` 30 bits signed, ``P`` and NF 29 bits unsigned).
TH_HI and TH_LO are therefore thresholds on ``|C| / P`` in units of 1/256,
and GATE is a factor on the noise floor in units of 1/16.

8.3 Noise floor
---------------

The noise-floor estimate NF starts at zero and is updated by every detector
sample:

``NF[n] = NF[n-1] - floor(NF[n-1] / 2^S) + floor(P[n] / 2^S)``

where S is ``DET_CFG.NF_SHIFT`` (0 to 15). A sample that enters the detector
while its channel is HANDING or TRIGGERED leaves NF unchanged, so the
estimate holds the noise level from before the packet however long the
packet is, and the power gate of the next detection is not raised by it.
The detector sample presented at the edge at which its channel's trigger is
applied still updates NF.
``DET_NF`` reads NF.

8.4 Decision
------------

The detector has the states SEARCH, DWELL and LATCH and a count. Let
``DWELL`` be ``DET_THR.DWELL``, where 0 counts as 1. Each sample is handled in
order, and the restart sample of a search point (section 3.10) enters with
state SEARCH and count zero:

1. If the settle count (section 8.5) is above zero, it is decremented, the
   state becomes SEARCH, the count becomes zero, and nothing else happens for
   this sample.
2. If ``DET_CFG.EN`` is clear, the state stays SEARCH and steps 3 to 5 are
   skipped.
3. In SEARCH, if HI and GATE hold, the count becomes 1. If the count has
   reached DWELL the detector fires, otherwise the state becomes DWELL.
4. In DWELL, if LO and GATE hold, the count increments, and the detector
   fires if it has reached DWELL. Otherwise the state becomes SEARCH with
   count zero.
5. In LATCH, if LO fails, the state becomes SEARCH.

A fire sets the state to LATCH and the count to zero. It acts on the channel
exactly as a software trigger taken at edge ``k+10``, where ``k`` is the edge
at which the fired sample was presented, unless a search point mutes it. A
software trigger and a fire at the same edge are one trigger. ``DET_STAT``
counts the fires.

8.5 AGC
-------

The AGC of a channel drives the gain words selected by ``AGC_CFG.MAP``
(bit k for word k). It decides on each detector sample that reaches step 2 of
section 8.4, while ``AGC_CFG.EN`` is set and the channel is ARMED. It never
decides while the channel captures a packet. If ``P[n] > AGC_HI`` each mapped
word becomes ``max(word - STEP, 0)``. Otherwise, if ``P[n] < AGC_LO``, each
mapped word becomes ``min(word + STEP, 63)``. If any word changes, the settle
count is loaded with ``AGC_CFG.SETTLE``, so the next SETTLE samples are
ignored by the detector and the AGC while the gain settles at the radio.

The new words appear on ``o_gain_word`` at edge ``k+10`` for the sample
presented at edge k, with ``o_gain_strobe``. The decision for that sample is
made at edge ``k+10`` from the words as they stand before that edge, so a
``GAIN`` write taken at edge ``k+10`` loses the mapped words to the AGC. In a
cycle in which an AGC
changes the gain, every word mapped to it takes the AGC's value, over a
``GAIN`` write in the same cycle. When both AGCs change the gain in one cycle,
channel 0 takes the words that both map.

8.6 Detector and AGC registers
------------------------------

The detector registers sit in each channel block and the AGC registers in a
block per channel at 0x9A0 + 0x10 c. They are listed below, with the offsets
of the detector registers given within the channel block.

.. list-table:: Detector and AGC registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Bits
     - Description
   * - 0x30
     - DET_CFG
     - RW
     - 2:0 PORT, 4 EN, 12:8 DELAY, 20:16 WINDOW, 27:24 NF_SHIFT
     - Detector port and shape. Writable only while the channel is
       disabled.
   * - 0x34
     - DET_THR
     - RW
     - 7:0 TH_HI, 15:8 TH_LO, 23:16 GATE, 31:24 DWELL
     - Thresholds and dwell count
   * - 0x38
     - DET_NF
     - R
     - 28:0 NF
     - Noise-floor estimate
   * - 0x3C
     - DET_STAT
     - R
     - 1:0 STATE (0 SEARCH, 1 DWELL, 2 LATCH), 15:8 COUNT, 31:16 FIRES
     - Decision state, count, and fires since enable, muted ones included,
       held at 0xFFFF
   * - 0x9A0 + 0x10 c
     - AGC_CFG
     - RW
     - 0 EN, 7:4 MAP, 13:8 STEP, 31:16 SETTLE
     - AGC enable, words driven, step and settle samples
   * - 0x9A4 + 0x10 c
     - AGC_HI
     - RW
     - 28:0 LEVEL
     - Power above which the gain steps down
   * - 0x9A8 + 0x10 c
     - AGC_LO
     - RW
     - 28:0 LEVEL
     - Power below which the gain steps up

The offsets 0x984 to 0x99F, 0x9AC to 0x9AF, 0x9BC to 0x9FF are unmapped.

The detector reads ``DET_THR`` at several of its stages, so a write while it
runs can judge the samples in flight with a mix of old and new values. The
firmware writes it while the channel is disabled, or at a time when such a
decision does not matter.

9 Unit tests
============

The unit testbench (``dv/unit/dfe``) holds a transaction-level model of a
channel and its detector written from sections 3 to 8, and a model of the
bank owners that
serves ownership requests after a latency of one to three cycles. Every
capture write is compared in order with the model's next write for that port
(bank, word and data), so a lost, extra or misplaced sample fails the test.
Register read-backs (indexes, fill, drops, state, NF, detector state and
fires) and the gain words are compared with the model after the traffic has
been stopped for fourteen cycles. Detector fires reach the channel model ten
edges after their sample, as section 8.4 gives. At a disable the model keeps
NF and the decision state, count and fires as they stood after the last
samples that section 8.1 names, and drops the later samples and their fires.
Most ring returns and aborts are applied with the sample traffic stopped. The held_apply, overlap
and owner_delay tests bind and return rings under traffic, and the model
takes each change at the edge that section 3.2 gives. Each test ends by
checking that no expected write is left and that the ``o_overflow`` pulses
equal the model's drops. Every cycle,
the capture trace is compared with the capture writes of the cycle before,
its drop bits with the ``o_overflow`` pulse and the channel's ports, and each
write and drop with the channel's live bit. A watchdog
ends a run after 400,000 cycles. The tests, listed in
``dv/tests/lists/dfe.list``, are the following.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - Checks
   * - history
     - Pre-trigger history after a long overwrite phase, exact drops with no
       release, one DETECT
   * - release
     - Releases by index under traffic, including releases past WR
       (RELERR)
   * - watermark
     - WMARK once per rise to the level, none while full, none when
       disabled
   * - held
     - A held trigger posted when the ring comes back, a second trigger
       while held, a hold longer than the ring
   * - held_apply
     - A software trigger one edge before, at and one edge after the edge at
       which a held trigger is applied on the ring's return, under traffic,
       then the trigger held in its place posted on the next return
   * - abort
     - False detect with a held real trigger, abort and re-arm, abort with
       no trigger held, trigger during an abort in ARMED, abort before the
       hand-over completes
   * - abort_return
     - A held trigger with the ring coming back two cycles before, one
       cycle before and in the first kill cycle, posted only after the
       re-arm, and no hand-over toward a group under kill in any test
   * - reset
     - Reset under full-rate traffic, a sample and a register write at the
       first edge after reset, normal capture afterwards
   * - two
     - Both channels at different rates, disable with UNBIND and enable
       again
   * - regs
     - Error responses, RELERR in ARMED, SKEW, gain words
   * - random
     - Random triggers, releases, returns, rates and ownership latency on
       both channels
   * - detect
     - Noise, then a periodic preamble and data, with one detection per
       packet, and a second packet held while the group owns the ring
   * - nf_packet
     - NF unchanged over a long packet at high power, moving again once the
       ring is back, and a second packet detected at the same gate
   * - detrandom
     - Random detector shapes, thresholds and signal kinds on both channels,
       with random triggers, releases and returns
   * - agc
     - AGC steps down on a loud signal and up on a quiet one with settling,
       a GAIN write while the AGC runs, and both channels stepping their own
       words
   * - init
     - The reset, random, detrandom and detsearch tests from a random start
       state of every register of the unit
   * - overlap
     - A port named by both channels, written by channel 1 while channel 0
       is disabled or ARMING and by channel 0 while it is live, channel 1's
       index stepping on its lost writes and its drops covering the port
   * - owner_delay
     - The reactions of section 3.2 measured at the outputs over twelve
       binds, hand-overs and returns with an ownership latency of one to
       three cycles, exact at a sample every cycle
   * - search
     - A held fire inside a packet discarded by a search point so that the
       packet behind is posted with its own trigger, a restart out of LATCH
       on a preamble that runs on, a point already passed with one fire on
       the DWELL-th sample from its restart, and fires muted up to a far
       point. The preamble phase steps every cycle, so the strobes stopped
       for a register check break its period. The passed point is written
       80 samples after such a check, when the delay line and window hold
       only later samples. Before then the metric dips, and on the seed of
       ``dfe_search_stormy`` the detector leaves LATCH there and fires again
   * - detsearch
     - The detrandom test with search points written at random indexes
       around WR, alone or with a software trigger
   * - disable_keep
     - 33 drops with OVF, RELERR and SKEW set, then a disable: DROP and the
       flags kept and the indexes at zero, RELERR cleared by a write of 1
       while disabled, everything cleared by the next enable, and a later OVF
       cleared by a write of 1 with DROP kept
   * - det_keep
     - Fires on three preamble bursts after NF has settled on noise, then a
       disable with the port still running: DET_NF and DET_STAT read as
       before the disable, both read zero after the next enable, and NF
       follows the noise again
   * - det_cutoff
     - A disable with the detector port strobing every cycle across it, in
       15 rounds: 6 to 13 and 16 to 18 edges after the sample that fires, 11
       and 14 edges after the sample that enters DWELL, and twice on noise.
       DET_NF and DET_STAT are read about 20 and 170 edges after the disable
       with the port still running. A cut one edge earlier or later, for NF or for the
       decision, must change the expected value in at least three rounds
   * - agc_level
     - A write of 0x2000_1234 to AGC_HI and AGC_LO of both channels read back
       as 0x0000_1234, with each AGC stepping its word down on power above
       0x1234 and up on power below it
   * - reset_short
     - A reset of one cycle that rises right after a clock edge, as from a
       reset synchronizer, with channel 1 dropping and the detector of
       channel 0 searching, then an access at the first edge after it and
       capture again on both channels


.. ============================================================================
.. design_review.rst : design review findings, fixes and covering tests
.. ============================================================================

===========================
Angklung-BBP Design Review
===========================

1 Method
========

The architecture was reviewed before design work by reviewers who had no part
in it and worked only from the requirements and the architecture. Each
finding below is a concrete case that fails, worked step by step, with its
severity, the fix taken or the reason for none, and the test or model run that
covers it. Section 3 holds the findings of the reviews of later changes.
A covering test is named only once it exists in the test lists, and a row
whose test has not landed says so.

2 Architecture review
=====================

The following table lists the findings on the architecture.

.. list-table:: Architecture findings
   :header-rows: 1
   :widths: 8 40 8 24 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A yield is in ID at cycle t and the next context's first instruction
       issues a job at t+3. Through the queue, a registered ticket compare
       and the unit's start choice, the crossbar connection is live only at
       t+5 or t+6, against the limit of 4 cycles.
     - high
     - Fast start. Registered unit-idle and bank-ready flags are read in ID,
       and the issue in EX loads the address generators and crossbar selects
       directly.
     - ``top_yield_latency``
   * - DR-02
     - The next context resumes at a PC that is 2 mod 4 with a 32-bit job
       issue. The instruction straddles two ITCM words and needs two reads,
       so the issue slips to t+4 and the connection to t+5.
     - high
     - ITCM is built as even and odd word macros with a 64-bit fetch, so any
       halfword-aligned instruction comes from one read.
     - ``top_yield_latency`` (both alignments)
   * - DR-03
     - The registered pick is one or two cycles old. A context that has just
       executed ``wait``, has just been aborted, or is the yielding context is
       still named and resumes without its event.
     - medium
     - First and second choice registered and masked at use with the current
       READY vector and the yielding context. All pairs are compared at once
       to fit one stage.
     - ``top_dr03_wait_yield_loops``, ``top_dr03_abort_before_yield``,
       ``top_dr03_yield_alone_after_abort``
   * - DR-04
     - A context issues two FFTs on one cluster and waits with ``vwait``. The
       second completion overwrites the first's exponent and status in a
       single set of result registers, and two units completing together
       collide.
     - high
     - Each job names a result slot of its context. Completions reach the
       slots through an arbiter, one per cycle.
     - ``top_fft_back_to_back_amber``, ``top_dr04_same_cycle_completions``
       (two units completing for one context in one cycle, records written
       in unit-number order)
   * - DR-05
     - An FFT alternates between two banks, but with directional ports and a
       connection fixed for the job, stage 2 cannot read the bank that stage
       1 wrote.
     - high
     - Stream ports carry read and write lanes. The bank's address generator
       sets the direction, and the FFT reverses both banks between stages
       while its pipeline drains.
     - ``top_fft_16_amber``, ``top_fft_64_amber``, ``top_fft_256_amber``,
       ``top_fft_1024_amber``, ``cmac_fft_sizes_seed_amber``
   * - DR-06
     - Group g gives a bank to h and posts h. h reads the bank with scalar
       loads while g's last job still writes it, so the loads either fault
       and abort h, or read stale data.
     - medium
     - A scalar access needs the current owner, and with a hand-over pending
       the context waits and retries. The receiving group gets a bank event
       when the hand-over is served.
     - ``top_dr06_handover_load``
   * - DR-07
     - Group n runs a long job on bank B and queues its release. g claims B
       and queues a job on it, then g is aborted. Dropping g's job either
       advances B's serving count under n's running job or leaves it stuck,
       and the served claim leaves B owned by the aborted g.
     - high
     - Tickets of dropped jobs are marked void and skipped in order. The
       abort returns every bank whose final pending owner is g after the
       operations already ticketed.
     - ``top_dr07_release_claim_abort``, ``top_dr07_random_init_birch``,
       ``make model`` (ownership)
   * - DR-08
     - Kill reaches the units one cycle after the abort request while g is
       issuing in EX. A job of g enters a queue after the drop, survives the
       abort, writes banks already returned, and its completion underflows
       the reset outstanding count.
     - high
     - Kill is held as a level for the whole sequence and g's contexts are
       parked in its first cycle. Jobs and completions carry the group epoch,
       and completions of an old epoch are discarded.
     - ``top_dr08_abort_issue_amber``, ``top_dr08_abort_issue_birch``,
       ``top_dr08_abort_issue_cedar``
   * - DR-09
     - A false detect gives g the ring and the real trigger is held. g is
       aborted, the ring returns, the held trigger arms g's deadline and the
       last abort step disarms it. Late error responses of g's orphaned
       bursts then abort g again and take the ring from the real packet.
     - high
     - The deadline is disarmed in the first cycle and the capture channel
       re-armed in the last. Abort requests carry the group epoch, and stale
       or duplicate requests are ignored.
     - ``top_dr09_false_detect_held`` (software trigger as the false detect),
       ``top_dma_dr09_false_detect_error`` (DECERR on all eight reads during a
       false detect with a held real trigger, the packet received with its
       deadline armed and the group aborted once), ``dma_error_first_seed_amber``
   * - DR-10
     - ``i_rst_n`` asserts with a write burst half sent and reads
       outstanding. The subordinate takes later beats as the old burst's tail
       and returns stale read data into new transfers.
     - high
     - ``i_rst_n`` also resets the AXI interface, so the subordinate is reset
       with the block. A DMA stop control and idle status let software
       quiesce before a reset of the block alone.
     - ``tb_reset_mid_traffic_amber``, ``tb_reset_mid_traffic_basalt``,
       ``tb_axi_idle``, ``top_dma_reset_quiesce_amber``,
       ``dma_reset_mid_traffic_seed_*``, ``dma_quiesce_reset_seed_*``
   * - DR-11
     - Group g has eight 16-beat reads in flight when it is aborted. The
       entries stay busy for over 128 cycles, which breaks the 64-cycle
       release, and the other stream cannot issue reads meanwhile.
     - medium
     - Orphaned entries are freed at once and owed beats are discarded by a
       per-ID count. ARID is the context, and each beat goes to its own
       descriptor's bank.
     - ``top_dma_dr11_abort_eight_reads``, ``dma_abort_inflight_seed_*``
   * - DR-12
     - Context A divides and yields. Context B's first instruction is a
       divide, which waits about 30 cycles in EX and stalls every context,
       and A's quotient has no write-back slot.
     - medium
     - A divide that finds the divider busy makes its context wait and
       retry. The quotient returns through a reserved write-back slot to its
       own context's register bank.
     - ``ctl_div_yield_div``, ``ctl_div_starve``, ``top_div_yield_div``

The review also recomputed the budgets that held: a 256-point FFT with its
headroom pass and stage drains in about 390 cycles, the Viterbi
add-compare-select loop with 12-bit modulo metrics in about 2.3 ns, CORDIC at
two iterations per stage in 2.3 to 2.5 ns, one capture write per ring bank
every 9 cycles at 40 Msps, and one abort sequence in about 25 cycles. The
sub-bank map is one-to-one and keeps butterfly operands apart. The FFT's
estimated SQNR of 61 to 67 dB leaves little margin at its worst scaling
point, so the SQNR test covers every scaling point across the 48 dB range
(``cmac_fft_sqnr``).

3 Review of later changes
=========================

The following table lists the findings on the changes made after the first
review, numbered on from section 2. Each later review was made as the first
one was, by reviewers with no part in the changes, from their documents and
RTL. Rows DR-18 to DR-21 hold the three findings of the review of the first
landing's RTL and documents, the second of them split into the missing
acknowledge (DR-19) and the job that waits for ever on a bad configuration
(DR-20). Rows DR-25 to DR-31 come from a review of the abort squash point,
the DMA kill acknowledge, the contiguous chained Viterbi output and the
capture trace. Rows DR-32 to DR-38 come from a review of the MAC cluster's
lane sums, the front end's shared port, owner-change delays and search
point, and the pipeline stages added for timing. DR-39 was found while the
reference model's workload failures were traced. Rows DR-40 to DR-42 come
from a review of the controller and scheduler timing changes and of the
Viterbi decoder's traceback at a depth of 89 to 104.
DR-43 was found by the scheduler testbench's random traffic after the
scheduler's input register change, and its fix was reviewed by working the
run control commands around every leave kind through the amended rule.
DR-44 was found by the directed tests written for the ownership model's
counterexamples. DR-45 was found by reading ak_mem while DR-44 was fixed,
and was then shown by a unit test.

.. list-table:: Findings on later changes
   :header-rows: 1
   :widths: 8 40 8 24 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-13
     - Jobs of the two streams alternate on the Viterbi decoder. A code block
       longer than one job loses its path metrics and survivors when the
       other stream's job runs in between.
     - high
     - Viterbi jobs are marked first, continue and last. A job that is not
       last saves its path metrics and unfinished survivors in a state
       area of its output bank, and the next job restores them
       (ak_vit.rst section 6).
     - ``vit_chain_seed_*``, ``vit_false_detect_seed_*``,
       ``vit_top_decode_*``, ``vit_top_false_detect_*``
   * - DR-14
     - g owns bank 5 and runs J1 on it, then gives bank 5 to h behind J1. h
       issues J2 on bank 5, and g is aborted. Returning g's banks at once
       takes bank 5 from h, and the give then meets a bank that g no longer
       owns.
     - high
     - Gives and releases that g ticketed before the abort take effect in
       ticket order, and only banks whose final pending owner is g return
       home.
     - ``top_give_under_job_abort``, ``make model`` (ownership, and its
       failing variant)
   * - DR-15
     - Two jobs on one unit and bank issue back to back. The second reads the
       registered fast-start flags in ID while the first takes its ticket in
       EX, so both start at once on the same unit and bank.
     - high
     - Fast start is blocked when an issue or ownership operation that the
       flags do not yet show names the same unit or bank.
     - ``top_adjacent_jobs_one_bank``, ``make model`` (issue pipeline, and
       its failing variant)
   * - DR-16
     - A DMA write transfer is aborted after its bursts were sent. A write
       response owed to it arrives after the restarted task has issued a
       write on the same ID and completes the new write early.
     - high
     - A per-ID count of write responses owed to aborted bursts discards
       that many before any response is matched to a new entry, and new
       writes on the ID wait while the count is full (ak_dma.rst).
     - ``top_dma_dr16_late_write_response``, ``dma_late_response_seed_amber``
   * - DR-17
     - The earliest-deadline task yields to let background work run. The
       yield always gives the controller away, so the urgent task waits for
       the background task's slot and can miss its deadline.
     - medium
     - At a plain yield the yielding context competes as if READY and
       continues when it ranks first.
     - ``top_edf_yield_background``
   * - DR-18
     - Several groups fail in one cycle: deadlines of equal value miss
       together, both channels detect falsely and a bounds fault follows. The
       sequencer served one group per sequence at 6 to 12 cycles each, so the
       sixth group in its queue was released after more than 64 cycles.
     - high
     - Requests join a pending set. One sequence takes the whole set and
       kill names a set of groups, so a request waits for at most the
       sequence in progress. The watchdog requests every missed group in one
       cycle.
     - ``sched_abort_all_groups_seed_amber``,
       ``sched_abort_all_groups_seed_birch`` (26 groups in one sequence, two
       more during it, acknowledges at their bound), ``top_abort_all_groups``
       (20 groups, 18 with contexts, banks, jobs or armed deadlines in one
       sequence and two more aborted through registers, taken by the next)
   * - DR-19
     - A unit never raises its kill acknowledge. The sequencer waits for
       ever and no other group can be aborted. CMAC0 also lowered its
       acknowledge for one cycle when it started the next job, because the
       check looked at the finished job's group.
     - high
     - Every unit states its acknowledge bound and asserts it (CMAC 2
       cycles, other units 8, ak_mem 20), and ak_sched_abort asserts the kill
       length and the release of every accepted request. There is no
       time-out that skips a unit. CMAC0 checks the group of the job it
       holds next.
     - ``a_kill_ack_bound`` in ak_cmac_ctl and ak_mem, ``a_kill_bound`` and
       ``a_release_bound`` in ak_sched_abort, in every test;
       ``top_give_under_job_abort`` fails on the earlier acknowledge
   * - DR-20
     - An FFT whose B descriptor reads instead of writing, or a VMUL whose D
       count exceeds its A count, waits for ever for a stream that never
       comes. CMAC0 is held until the deadline watchdog aborts the group, and
       the other stream's jobs on the cluster wait behind it.
     - high
     - Every unit checks its job's configuration when the job starts and
       completes a bad one at once with status 4 (refused), writing nothing.
       The controller refuses at issue what it can decide alone: a unit not
       built and a descriptor slot without a port (illegal instruction).
     - ``cmac_bad_config_seed_amber`` (every rule of the cluster's check,
       each followed at once by the other group's job),
       ``top_bad_job_other_stream`` (eight refused jobs and a slot-3 issue,
       each followed by the other stream's VMUL, which takes exactly as long
       as on an idle cluster), and in the other units every refusal followed
       at once by another group's job (``calu_bad_config_seed_amber``,
       ``vit_errors_seed_amber``, ``bit_refuse_*``,
       ``dma_refused_seed_amber``)
   * - DR-21
     - Group 1 holds the ring after a trigger and gives it to group 2, which
       gives it back behind a long job, and group 1 queues jobs behind that.
       Group 1 is aborted: the give back is served as a release, the ring is
       the channel's while the return of group 1's ring is still owed, and a
       held trigger hands it over in the very cycle in which the return
       comes due. Only the order of two statements in ak_mem kept the return
       from taking the ring from the fresh packet, and a hand-over one cycle
       earlier would have been dropped, leaving the channel waiting for ever
       (the protocol model's counterexample).
     - high
     - A return is owed only for a bank the group holds at the kill and
       takes effect only if the owner has not changed since. A give toward a
       group under kill is ticketed as a release. ak_dfe hands a ring over
       only when ak_mem reports it back with nothing outstanding and no
       return owed, which ``a_hand_quiet`` asserts.
     - ``top_owed_return_after_convert`` (the counterexample; fails on the
       earlier design with ``a_hand_quiet``), ``make model`` (ownership, with
       the failing variants ``HAND_QUIET`` and ``RETURN_CHECK`` false),
       ``fv_mem_sva_*``
   * - DR-22
     - A long packet at high power raises the noise-floor estimate of its
       channel. After the packet the power gate sits near the packet's power
       until the estimate has decayed, so a following packet at a lower
       level can be missed.
     - medium
     - The estimate holds for samples that enter the detector while the
       channel is HANDING or TRIGGERED.
     - ``dfe_nf_during_packet``, and every other ``dfe_*`` test through the
       testbench model's NF
   * - DR-23
     - In the Verilator build of the class-based testbench, with every flop
       starting at one, no APB access got PREADY after reset.
     - medium
     - Not reproduced in the design. A testbench that drives ``ak_top``
       directly, built with every variable starting from
       ``+verilator+rand+reset`` (unique initial values), leaves reset from
       all ones, all zeros and a random state with every handshake output
       low during reset and answers APB accesses to registers, DTCM and a
       bank window in the first cycles after reset. A second testbench that
       drives only the ports passes from the same three start states with a
       reset from the start state and three during traffic. The class-based
       testbench's own Verilator build, rebuilt for coverage, still sees no
       PREADY after reset, while the same test passes in the simulator, so
       the remaining cause lies in that testbench's Verilator build.
     - ``top_reset_init_ones``, ``top_reset_init_zeros`` (Verilator),
       ``top_reset_init_random_amber`` (simulator, random start),
       ``reset_vl_ones``, ``reset_vl_zeros``, ``reset_vl_random_amber``,
       ``reset_sim_random_amber``
   * - DR-24
     - Review of the abort pending set (DR-18) from interface section 8, the scheduler document section 6
       and ak_sched_abort. Cases worked: a request in the cycle in which
       another sequence takes its set, a stale request in the first cycle,
       a miss for a group already pending, four sources naming one group in
       one cycle, the kill gap between sequences, and a new request for g in
       the last step of g's own sequence. No failing case. The last case is
       ignored although g's epoch has already advanced, which the
       specification's wording covers.
     - low
     - Section 8 now says that a request in the last step of the group's
       own sequence is ignored.
     - ``sched_abort_seed_amber`` (requests for a group in its own
       sequence). The last step has no test, only the review.
   * - DR-25
     - ak_vit.rst 3.4 checked only the header of a restored state area. A
       continue job was accepted with path metrics of any value, or with the
       area left by a save that a kill stopped after its header was written,
       and then ran with a metric spread beyond the bound of its modulo
       arithmetic (``a_spread`` failed; in the kill case the job reported
       tau_end 260 instead of 160).
     - medium
     - A restore is refused (status 4) when the restored path metrics
       spread by more than 768, the most a save can write, and a first job
       that is not last is refused below 6 steps. A save writes its beats
       with the marker clear and then rewrites beat 0 with the marker, so a
       killed save leaves an area that every continue job refuses
       (ak_vit.rst 3.4 and 6).
     - ``review_vit_metrics_random_seed_amber``,
       ``review_vit_kill_save_seed_amber``
   * - DR-26
     - A restored header with U below 40 and tau_start - U a multiple of 8
       passes the checks, and ak_vit.rst 4.3 as written gives a negative
       output count for a job that is not last with L = 1. The unit writes
       nothing and completes with status done.
     - low
     - A restore needs U exactly as a save writes it for its step
       count, so the output count is never negative (ak_vit.rst 3.4, 4.3).
     - ``review_vit_short_window_seed_amber`` (accepts either outcome)
   * - DR-27
     - Interface section 8 said nothing of a divide that has left EX and is
       still in the divider in the first kill cycle; only ak_ctl.rst 5.4
       said it is dropped. The design drops it, and the restarted context
       sees no write from it.
     - low
     - Section 8 now states that such a divide is dropped and its
       result never written.
     - ``review_abort_div`` (the case reached in 40 of 48 runs)
   * - DR-28
     - Interface section 8 said in one item that an accepted access retires
       and in the next that an access answered with a fault or retry in or
       after the first kill cycle is dropped.
     - low
     - Section 8 now says that an accepted access retires unless it is
       answered with a fault or retry.
     - No test. The finding was made by reading, and the corrected
       wording has no directed case.
   * - DR-29
     - Interface section 10 says every port of a live channel shows a
       write or a drop bit, against its own rule that channel 1 loses its
       write for a port that channel 0 also names, and neither document says
       whether channel 1's word index steps on that lost write. The RTL also
       gave the port to channel 0 from its ENABLE, so during channel 0's
       ARMING channel 1's writes of the port were lost with nothing written.
     - low
     - The port belongs to channel 0 only while channel 0 is ARMED, HANDING
       or TRIGGERED (ak_dfe.rst 3.1). Channel 1's write of it is lost, its
       drop bit still marks a drop, and its index steps on the lost write.
       Interface section 10 states the exception and the index rule.
     - ``dfe_overlap_calm``, ``dfe_overlap_gusty`` (both fail on the earlier
       RTL)
   * - DR-30
     - The delay from a bank owner change to the capture channel's reaction
       is not given. With a held trigger older than the ring, CAP_TRIGIDX
       depends on it, and the design and the reference model read it one
       sample apart.
     - low
     - ak_dfe.rst 3.2 gives the reactions from the edge X at which
       ``bank_stat`` shows the new owner on every ring bank: ARMED and the
       first write from the sample presented at X+2, DETECT in the cycle
       after X+2, the ring's return with the sample presented at X+1, later
       if ``i_chan_home`` rises later. Section 3.8 ties a saturated held
       trigger's index to that sample.
     - ``dfe_owner_delay_calm``, ``dfe_owner_delay_gusty`` (2, 2 and 1
       edges measured in every full-rate round), ``model_capture_window_*``
       (ARMING and HANDING against the reference model)
   * - DR-31
     - Review of the abort squash point, the DMA kill acknowledge within 8
       cycles, the contiguous chained Viterbi output and the capture trace,
       from their documents and RTL changes. Cases worked without a failure:
       an abort met by the group's own deadline-arm stores (the group is
       left unarmed), a claim, store and release met by an abort followed by
       another group's claim, two groups aborted 4 to 34 cycles apart, an
       abort at a yield that switches contexts, junk bits above the carried
       count of a Viterbi state word, and the recomputed DMA acknowledge (8
       cycles with eight loaded heads) and release (55 cycles) budgets. Not
       worked: a scalar access retrying for a hand-over, a job issue in MEM
       at the first kill cycle, two groups in one sequence, and the capture
       trace under traffic.
     - low
     - None needed
     - ``review_abort_arm_store``, ``review_abort_own``,
       ``review_abort_pair``, ``review_abort_yield``,
       ``review_vit_carry_high_seed_amber``
   * - DR-32
     - A kill of group g is held after g's ALU cluster job has ended, and a
       job of group h starts in the fifth kill cycle. ak_calu registered its
       acknowledge from the running job's group, which in the start cycle
       still names g, so ``o_kill_ack`` dropped for one cycle against
       ak_calu.rst 3.5 and ``a_kill_ack_bound`` failed.
     - low
     - The acknowledge is taken from the picked job's group, as in ak_bit
       and ak_vit.
     - ``review_calu_kill_ack_other_start``
   * - DR-33
     - RESUME is taken in the cycle in which a running context leaves for a
       single step or a breakpoint, with no halt pending. The context became
       READY while DEBUG was still raised, where the register map ignores
       RESUME for a context that is not halted.
     - low
     - RESUME and STEP are ignored for a context that the controller halts
       in the same cycle for a step, breakpoint or ebreak.
     - ``review_sched_resume_step_bp``
   * - DR-34
     - After the scheduler's timing change a group's own ``GRP_CMD`` ARM,
       or a rearm record, written in the first kill cycle reached the
       deadline table one cycle after the one-cycle disarm, so the group was
       ARMED after its restart in 12 of 48 runs against interface section 8,
       and a stale deadline could abort its next packet.
     - medium
     - An arm taken in its group's first abort cycle is dropped before the
       table.
     - ``review_abort_arm_store``
   * - DR-35
     - ak_cmac.rst 5.8 said that a circular window with a step of 256 gives
       the antenna-interleaved operand order. By ak_mem.rst 3.2 and 3.4 a
       window of 512 words never advances the bin, and a window of 511 words
       is a bounds fault.
     - low
     - The sentence is replaced. The bit- and digit-reversed modes give the
       order.
     - Found by reading. ``cmac_lane_sum_with_mem_seed_amber`` runs the
       layout.
   * - DR-36
     - A search point compares indexes modulo 2^16, so a point 32,768 or
       more samples ahead of WR counts as passed, and a trigger held that
       long before the point is kept, and ak_dfe.rst 3.10 did not say so.
     - low
     - ak_dfe.rst 3.10 states the range.
     - No test. The finding was made by reading, and no test places a
       search point 32,768 or more samples ahead.
   * - DR-37
     - Budgets recomputed with the measured 256-point FFT of 433 cycles. Each
       MAC cluster does two FFTs and one pair sum of 512 elements, about
       1,023 cycles, against 780 for CMAC0 and 1,080 for CMAC1. Combining
       all four antennas on CMAC1 alone would take 1,151 to 1,180. The ALU
       keeps about 572 cycles against 450, one ADD in place of three.
     - low
     - None for the symbol time of 2,304 cycles, which every figure meets.
       The per-unit figures of architecture section 6 are listed as missed
       in the known issues.
     - ``make workload-budget``
   * - DR-38
     - Review of the lane sums, the shared capture port, the owner-change
       delays, the search point and the pipeline stages added to ak_mem,
       ak_ctl and ak_sched. Cases worked without a failure: lane sums at
       lengths that are not a multiple of the group (refused), a masked last
       beat, alignment and saturation, a kill in mid-job and queued, output
       at the bank edge, the generator's bounds check moved to the offset,
       loop count steps applied a cycle late, the yield latency and the
       64-cycle release. Not worked: a bind meeting another group's claim on
       the same bank, the DMA unit, the mutants and the workload seeds.
     - low
     - None needed
     - ``cmac_lane_sum_*``, ``dfe_*``, ``mem_*``, ``ctl_*``, ``sched_*``,
       ``top_yield_latency``, ``top_abort_all_groups``
   * - DR-39
     - A detector fire inside a packet is held while the packet's group owns
       the ring. Only one trigger is held and the older stays, so that fire
       blocks the fire of a packet right behind, and firmware had no way to
       discard it (model seed 41).
     - medium
     - A search point in ``CAP_TRIG`` drops a held trigger from before its
       index and restarts the detector there (ak_dfe.rst 3.10). The receive
       program finds such a packet by searching the ring from the previous
       packet's end instead.
     - ``dfe_search_*``, ``dfe_detsearch_*``, ``wl_model_seed_036``
   * - DR-40
     - A continue job at rate 3/4 restores ``U`` = 103 and saves. Its
       tracebacks wait until the restored survivor words are in the survivor
       RAM, which costs about 40 cycles of lead. The RAM is single-port and
       its writes go first, so a pass of 13 reads beside two word writes
       has one spare cycle in 16, not the three that section 7.1 of the
       ak_vit Viterbi Decoder document gave, and the lead is made up at one
       cycle a pass. Jobs of 104, 150 and 200 steps take 275, 320 and 365
       cycles, above the steps plus 160 that ``vit_false_detect_*`` allows
       and the "about L + 130" that the section gave for every length. Jobs
       of 250, 400 and 900 steps take L + 156, L + 146 and L + 133.
     - low
     - None in the RTL, because the 900-step job meets 1,200 cycles. It
       takes 1,033 cycles in this test, where it restores ``U`` = 103 after
       a first job of 119 steps, and 1,031 in ``vit_throughput``, where it
       restores ``U`` = 100 after a first job of 100 steps. Section 7.1 of
       the Viterbi document gives one spare cycle a pass and the time of a
       short continue job. The test keeps the limit of steps plus 160 and
       is listed in the known issues.
     - ``review_vit_restore_lead_seed_amber`` (fails, known issue)
   * - DR-41
     - Review of the multiply from registered operands with its ID
       interlock, the retired and loop counts stepped from registers, and
       the scheduler's registered leave, run, breakpoint and abort request.
       Cases worked without a failure: a multiply on a load, on a multiply
       and on a returned quotient, a quotient returning inside the interlock
       of an unrelated chain, a divide whose ``rd`` a waiting multiply
       writes, a context switched out or aborted with a multiply in ID, a
       fault in EX or MEM during the interlock, a multiply at a loop end and
       a yield at a loop end behind it, a breakpoint or step on an
       interlocked multiply, a loop setup or undo next to a back edge, a
       retry's ``instret`` decrement, ``HALT``, ``HALT`` with ``STEP`` and
       ``RESUME`` in the cycle of a run and of a leave, a leave met by the
       first park cycle, controller and DMA requests in consecutive cycles,
       an ``abort`` of a group sent in the last cycle of that group's
       sequence (now taken as a new abort one cycle later, as one sent a
       cycle later already was), the yield latency, which the registered
       leave does not lengthen (3 cycles in ``ctl_yield_latency``), and the
       release bound of 2W + 8 = 56 cycles from the controller's request,
       which a run with every acknowledge at the bound gives exactly. Debug
       port traffic was run beside the multiply programs, with no check that
       a fetch steal met an interlock. Not worked: the fast start into the
       crossbar, the netlist timing and the mutants.
     - low
     - None needed
     - ``review_ctl_mul_edges``, ``review_ctl_mul_edges_debug``,
       ``review_ctl_mul_yield_loop``, ``review_ctl_mul_faults``,
       ``review_sched_worst_release``,
       ``ctl_*``, ``sched_*``, ``review_abort_*``,
       ``review_sched_resume_step_bp``
   * - DR-42
     - Review of the traceback at decision points 16k + 104 with 16-bit
       passes, the 32-word survivor RAM, the 236-word state area and its
       ``U`` rule. Cases worked without a failure: a first and last job of
       fewer than 104 steps, chained saves at 103, 104, 119 and 120 steps
       (``U`` of 103, 88, 103 and 88, and 12, 11, 12 and 11 full slots), the
       ``U`` rule at 103 and 104 and at every 16 steps after, a pass whose
       start state loads in the cycle of the previous pass's last word, the
       hold at 30 words against the 32-word RAM, a state area ending on
       word 1,023 and one word past it (refused), chains at rates 1/2 and
       5/6 with every soft value at an end of its range, coded or of random
       sign (no restore refused, every word as the model gives), and the
       1,200-cycle job (900 steps at rate 3/4 restoring ``U`` = 103, 1,033
       cycles in ``review_vit_restore_lead_seed_amber``), and a kill
       in each of 16 consecutive cycles of a running job, so in every cycle
       of a pass, with another group's chained job queued behind it. Under
       90 % backpressure across restores and saves the decoder was held at
       its 30-word limit for 1,068 cycles (counted by a probe that is not
       kept) and every word matched the model. Not worked: backpressure
       placed in a given cycle of a pass and the bit-error sweep.
     - low
     - None needed
     - ``review_vit_area_edge_seed_amber``,
       ``review_vit_max_inputs_seed_amber``,
       ``review_vit_kill_pass_seed_amber``,
       ``review_vit_hold_limit_seed_amber``, ``vit_*``, ``review_vit_*``
   * - DR-43
     - A ``CTX_CTRL`` write of HALT with STEP, or HALT with RESUME, reaches a
       RUNNING context in the cycle of its yield or wait. With the leave
       registered at the scheduler's input, the write found the context still
       RUNNING, so HALT only set ``HALT_PENDING``. The leave then took that
       request one cycle later, and the context was HALTED with the STEP
       lost, or the RESUME withdrew it and the context was WAITING. By
       ak_sched.rst 3.1 and the register map the leave acts first, HALT then
       halts the context and STEP or RESUME makes it READY (context 7 with
       0xB at an ``LV_WAIT``, traffic seed 5).
     - medium
     - The write's HALT, RESUME and STEP and the halt request as it stood
       before the write are registered beside the leave. The view takes the
       leave with that earlier request and then applies the write again,
       unless the leave itself halts the context. The leave stays
       registered, and the unit alone meets the 278 ps margin. A review of
       the fix against the document found that STEP written with RESUME
       stepped a HALTED context, where the register map's order leaves STEP
       ignored, and the RTL now ignores it. The first wording of the rule in
       ak_sched.rst 3.1 gave START and STEP an effect at a leave that halts
       the context, which neither the RTL nor the testbench's reference had,
       and the section now states that such a write has no effect.
     - ``sched_corner_seed_amber`` (every leave kind and a breakpoint,
       writes from two cycles before to two after),
       ``sched_traffic_seed_ember``, ``sched_traffic_seed_flint``, and
       ``sched_traffic_seed_amber`` and ``_birch`` on the coverage build.
       At the top level ``tb_ctx_ctrl_at_leave_*`` writes at every cycle of
       a yield turn and a wait turn, and the outcomes pass. The two wait
       runs are known issues for the DEBUG timing of a HALT in the cycle of
       the wait.
       The run control proof (``formal_runctl_*``, ``fv_runctl_*``)
       proves the rule at the scheduler's ports.
   * - DR-44
     - Group n releases bank 4 behind its VMUL and group g claims it behind
       that release. g is aborted so that n's release is served in the first
       kill cycle and g's claim is the serving ticket in the next, in which
       ak_mem takes the kill. The kill mark reaches the tickets one cycle
       later, so the claim is served as a claim. The bank shows g as its
       owner for one cycle and a bank event is posted to g, before the owed
       return, or g's own release or give, moves it on. Interface section 8
       and ak_mem.rst section 7 require a release to home. No connection,
       grant or RAM cycle reaches the bank in that cycle, and the end state is
       right.
     - low
     - The ticket serve reads the registered kill set, as the job load
       beside it does, so a claim by a killed group or a give toward it is
       served as a release to home in the cycle in which ak_mem takes the
       kill as well. The ownership harness expects the same rule.
     - ``top_protocol_claim_release_sweep``,
       ``top_protocol_claim_only_sweep``, ``top_protocol_claim_give_sweep``
       (round 34, with the access check), ``formal_mem_own_bank0`` to
       ``formal_mem_own_bank3``, ``fv_mem_sva_*``
   * - DR-45
     - Channel c holds a held trigger for packet group g, and its ring comes
       back in the first kill cycle of g, before ``ABORT_WAIT`` is set. The
       channel applies the held trigger and its hand-over reaches ak_mem in
       the next cycle, in which ak_mem takes the kill. The capture hand-over
       is decided after the kill marks, so the ring goes to g with no return
       owed. ak_mem never acknowledges the kill, and the abort sequence,
       which has no time-out, waits for ever. A hand-over in any later cycle
       of the kill leaves the ring with g as well.
     - high
     - ak_mem takes a capture hand-over toward a group of the registered kill
       set as a release to home, so the ring stays with its channel and no
       bank event is posted. ak_dfe does not apply a held trigger toward a
       group that is being killed when the ring comes back, as it already did
       in ARMED, so the trigger is posted after the re-arm.
     - ``mem_kill_hand_seed_amber`` (hand-over at 0, 1, 2, 3 and 6 cycles
       after the first kill cycle), ``dfe_abort_return_calm`` (ring back
       two cycles before, one before and in the first kill cycle), and at
       the top ``top_protocol_ring_hand_kill_sweep`` (hand-over from two
       cycles before to three after the first kill cycle, which hung the
       design before the fix)

Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second reading of the plan against the
requirements added four more cases. Each row gives the failing case, its
severity, the fix and the test that covers it. A row whose feature is not
built yet says so, and its test does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - R1
     - The aligner emits only full words and drops input once the gate falls,
       so the equalizer's post-cursor samples and up to three leftover samples
       wait for the next sector, and the last sector of a read never ends.
     - high
     - After the fall the aligner takes a flush of 12 samples and pads the
       last word with erased lanes.
     - ``top_idle_flush``, ``top_boundary_three``, ``top_boundary_five``,
       ``unit_aligner``, ``fe_aligner_smoke`` (erased padding),
       ``spath_r15_last_sector``

       Cover points ``c_r1_packet_closes_in_idle``,
       ``c_codeword_ends_in_three``, ``c_codeword_ends_in_five``
       (``make coverage``).
   * - R2
     - With the line FIFO full at a codeword's last beat, the closing beat is
       dropped too, and the sink sees two codewords merged.
     - high
     - Data beats of an open packet see the FIFO full one entry early, so the
       closing beat with tlast and the overflow flag always fits. A codeword
       whose first beat finds no room is dropped whole and its tag is
       reported.
     - ``bank_llr_out``, ``det_bank_overflow``

       Cover points ``c_close_into_last_entry``, ``c_close_after_truncation``,
       ``c_codeword_dropped`` (``make coverage``).
   * - R3
     - One working coefficient set committed at the gate rise serves a
       sector whose predecessor is still in the pipeline, so one zone's taps
       filter another zone's samples.
     - high
     - Commit and write-back travel in band with the sector's SEQ. Each unit
       commits at its own SOS, and the detector bank keeps a table set per
       sector in flight.
     - ``top_random_mix`` (all zones, write-back on), ``top_wb_discard``,
       ``top_zone_race``, ``det_bank_stream``, ``top_zone_targets``
       (alternating zones with different targets, the LMS and write-back on).

       Cover point ``c_r3_zone_change_in_flight`` (``make coverage``).
   * - R4
     - A quarter-bit shift of the interpolation phase and the opposite shift
       of the taps leave the equalizer output unchanged, so tracking and the
       LMS share a direction that drifts.
     - high
     - The LMS holds the cursor tap and both its neighbours (taps 7, 8 and 9)
       at their committed codes, and the target stays monic. Across sectors
       the AGC and the adapted taps shared a second direction, so the adapted
       taps now leak towards zero by ``2^-tap_shift`` of their value in every
       update, the target keeps ``g1 + g2`` at its committed sum, and the
       write-back record rounds to the nearest code. The written-back state
       then has one fixed point, and the equalizer write-back can stay on.
     - ``eqfr_equalizer`` (held taps, leakage, target sum and the rounded
       record against an independent reference of the chapter, and the
       checker's record-sum assertion), ``unit_equalizer`` (against the
       model), ``spath_slip_plus`` and ``spath_slip_minus`` (LMS on, timing
       write-back on), ``top_wb_eq_same_zone`` (seven same-zone sectors with
       the LMS and the equalizer write-back on, every stream, LLR and live
       tap read against the model), and the 200-sector same-zone run with the
       LMS and the equalizer write-back on (``make target-r4-wb``), which
       checks the chapter's bounds on the taps' phase delay and the sampling
       phase.

       Cover point ``c_r4_eq_write_back_adapting`` (``make coverage``).
   * - R5
     - A gate fall inside a window overlap leaves two windows open, and the
       second never closes.
     - high
     - The end marker carries the last received bit. Every open window ends
       there and is flushed with 64 erased samples, and a window without data
       bits is cancelled.
     - ``top_gate_drop``, ``bank_detector``, ``det_bank_stream``

       Cover points ``c_gate_fall_in_overlap``, ``c_gate_fall_in_window``,
       ``c_gate_fall_after_codeword``, ``c_gate_drop_before_codeword``,
       ``c_window_cancelled`` (``make coverage``).
   * - R6
     - A per-bit metric cap of 511 lets two candidates of one radix-4 compare
       differ by 3,066, which wraps in a 12-bit modulo compare.
     - high
     - The per-bit metric with its prior saturates at 255. Checkers assert the
       spread and the candidate difference on every compare.
     - ``sova_engine``, ``det_sova_engine`` (maximum priors against
       maximum-error samples, checkers on), ``det_sova_corners`` (the same
       with every coefficient and target field at its register limits)

       Cover point ``c_capped_with_extreme_prior`` (``make coverage``).
   * - R7
     - Acquisition ended with the aligner start at bit 64, so the loop coasted
       through bits 80 to 95, where the target is scored.
     - high
     - Acquisition stays closed to the end of the preamble, independent of
       the aligner.
     - ``spath_r13_acquisition`` and ``make target-acquisition-all``
       (16 phases at -0.3 %, 0 and +0.3 %).

       Cover point ``c_r7_tracking_starts`` (``make coverage``).
   * - R8
     - Extrinsic acceptance waits on replay dispatch, which waits on
       m_axis_rllr, so a decoder that sends a whole packet before reading
       replay output hangs.
     - medium
     - The interface specification states the stream dependency rule.
     - ``top_replay_stall_both`` (long extrinsic stalls and backpressure on
       both LLR streams during replays, cycle watchdog), ``top_replay_basic``

       Cover points ``c_ext_stall_both_backpressure``,
       ``c_ext_waits_rllr_backpressure`` (``make coverage``).
   * - R9
     - An extrinsic packet waiting on tready did not hold its slot, so a new
       sector could overwrite it.
     - medium
     - A waiting packet reserves its slot, and at most two slots are held.
     - ``top_replay_reserve`` (two sectors requested back to back, the second
       the oldest slot, a new sector arriving while it waits),
       ``top_replay_oldest_slot``

       Cover point ``c_lock_and_reserve`` (``make coverage``).
   * - R10
     - The asperity flag rises a few samples after the onset, so the first
       affected samples reach the loops.
     - medium
     - The front end delays its sample path and loop error inputs by more
       than the detection latency, as the front-end chapter states.
     - ``top_ta_mid_sector``: the words from the one before the onset to
       the end of the hangover are erased, the front-end loops and AFE codes
       hold over the whole window, so after the hangover they equal their
       values at its start, which no affected sample has reached, and the
       timing integrator holds over the erased samples. ``top_ta_preamble``
       and ``top_ta_sync_mark`` place the asperity in the preamble and over
       the marks.

       Cover point ``c_asperity_mid_sector`` (``make coverage``).
   * - R11
     - The aligner backlog sits inside the tracking and DC loops, so gains set
       for the short delay lose their margin at the end of long sectors, and
       gains set for the worst case still slip at the BER 1e-3 point.
     - high
     - The equalizer, the tentative detector and the loop errors sit ahead of
       the aligner, so the tracking loop delay is 18 to 20 cycles whatever
       the backlog, and the timing error is normalized to the sector's
       target.
     - ``spath_slip_plus`` and ``spath_slip_minus`` (three 36,864-bit sectors
       at +0.3 % and -0.3 % at 18.2 dB with the LMS on, any slip fails), and
       the 200-sector run of ``make target-slip-lms``.

       Cover point ``c_r11_longest_codeword`` (``make coverage``).
   * - R12
     - Replay window 0 needs the two samples before bit 0, and the slot did
       not hold them.
     - medium
     - Each slot keeps one 32-sample word before bit 0.
     - ``top_replay_head_word`` (replays with zero priors equal their line
       packets bit for bit, one sector found on the alternate mark)

       Cover point ``c_head_word_read`` (``make coverage``).
   * - T1
     - Two ready slots could hold the same tag after a re-read.
     - low
     - A new sector makes an older slot with the same tag not replayable.
     - ``top_replay_duplicate_tag``, ``top_replay_full``

       Cover points ``cg_slot.ready_to_lost``, ``c_not_replayable_event``
       (``make coverage``).
   * - C1
     - A sector read off track writes bad loop and equalizer values into its
       zone bank, and later sectors of the zone start from them.
     - high
     - A write-back record is applied only when the framer reports a sync hit
       completed without abort for that sector, and only if no staging copy
       has reached the zone since the sector started.
     - ``top_wb_discard``, ``regs_unit``, ``top_ns_discard`` and
       ``top_ns_replay_discard`` (no noise record from a sector without sync
       or an aborted one), ``top_ns_withhold`` (the noise record of a sector
       far below its zone's SNR estimate is withheld)

       Cover point ``c_c1_write_back_after_failed_result``
       (``make coverage``).
   * - C2
     - With an early abort, three or more line sectors can be in the
       detector at once, and a second table set was overwritten in use.
     - high
     - The table pool holds 16 sets, sized for the shortest spacing of
       codeword starts over the longest window lifetime. A set is freed when
       its last window leaves the engine, and an exhausted pool drops the
       sector with a status bit.
     - ``det_bank_spacing``, ``bank_detector``, ``top_pool_pinned_set``
       (a drained sector's set kept for its replay)

       Cover points ``c_three_unpinned_sets`` and ``c_most_sets_in_use``
       (``make coverage``). The second, the chapter's 15 sets, is not reached
       by any test and is listed as a known issue.
   * - C3
     - Samples after an erased run use the erased code -128 as predictor
       history, so the following bits get confident wrong LLRs.
     - medium
     - A sample adds no channel metric when it or either of its two history
       samples is erased. Noise statistics must follow the same rule.
     - ``sova_engine``, ``det_sova_engine`` (erased runs),
       ``noise_unit_stats`` (erased samples against the testbench's
       reference) and ``top_ta_mid_sector`` (erased bits left out of the
       noise statistics against the model), ``top_ns_replay_discard`` (the
       same with replays running).

       Cover point ``c_erased_sample`` (``make coverage``).
   * - C4
     - A sector start in the middle of a multi-register coefficient update
       commits half of the old set and half of the new one.
     - high
     - Software fills a staging bank and requests a copy. The whole set is
       copied into the live bank at the next sector start in that zone, and
       it takes priority over write-back.
     - ``top_zone_race``, ``regs_unit``

       Cover point ``c_c4_copy_at_sector_start`` (``make coverage``).

Review of the sample-path change
--------------------------------

The move of the equalizer ahead of the aligner and the new preamble
estimator were reviewed the same way by one reviewer with only the
requirements and the changed plan.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - R13
     - At the BER 1e-3 SNR a least-squares phase and frequency fit over the
       preamble bits that can still take effect leaves about 0.16 T of phase
       error over bits 80 to 95, four times the target.
     - high
     - A zone starts from its learned frequency word and the estimator
       measures the phase only, from complex DFT values averaged before one
       arctangent. The word is learned by write-back only after a sector that
       found sync without abort or erasure, clamped to 0.3 % of the
       programmed word. A first read still fits the frequency, and the timing
       chapter gives the noise bound of both cases.
     - ``spath_r13_acquisition`` (24 dB, first read and learned frequency),
       ``make target-acquisition-all`` (18.2 dB and 24 dB, 16 phases),
       ``top_learned_hold`` (an aborted sector and a sector with an ADC gap
       leave the learned word unchanged).

       Cover points ``c_r13_first_read``, ``c_r13_learned_frequency``
       (``make coverage``).
   * - R14
     - The arctangent of a four-sample DFT wraps, so a block across the wrap
       puts a step into the fit, and a fitted phase loaded without advancing
       it is 0.10 to 0.17 T stale at +0.3 %.
     - medium
     - The fit uses the angle differences of successive blocks, and the
       loaded phase is advanced by 3.5 words of the loaded frequency to the
       cycle in which it takes effect.
     - ``spath_r14_noise_free`` (16 phases at -0.3 %, 0 and +0.3 % without
       noise, error at preamble bit 80), ``unit_timing`` (fit, clamp and load
       against the model).

       No cover point: the wrap depends on the channel phase, which
       ``spath_r14_noise_free`` sweeps over 16 phases.
   * - R15
     - With a short Viterbi as tentative detector the 12-sample flush drains
       only the equalizer's look-ahead, so the last sector of a read never
       closes and an abort loses its last bits.
     - high
     - The tentative detector is a decision-feedback slicer that decides in
       the cycle of its sample, so it adds no decision depth, and the flush
       covers the eight-sample look-ahead.
     - ``spath_r15_last_sector`` (a single sector and no following one must
       close its packet), ``spath_r15_abort`` (a gate fall at codeword bit
       2,222 of the last sector: every bit received before the fall is in the
       packet), ``top_idle_flush``, ``fe_aligner_smoke`` (erased padding with
       decision 0).

       Cover points ``c_r1_packet_closes_in_idle``,
       ``c_r5_r15_abort_on_packet`` (``make coverage``).

Noise statistics read-back
--------------------------

The noise statistics now read their samples back from the sample buffer
instead of keeping a ring of their own. Rows N1 to N3 are the cases that its
designer worked through, with the test that covers each. Rows N4 on come from
a review by one reviewer who had only the requirements, the plan and the
chapters and ran nothing.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - N1
     - With two slots held by replays, or with short sectors, a later sector
       takes the slot of a sector whose decisions are still arriving and
       overwrites the words the statistics have not read yet, so the sector
       would be measured on another sector's samples.
     - high
     - A sector whose slot word was overwritten before the beat that needs it
       is lost and presents only ``evt_discard``. The rule depends only on
       ``fr_*`` and ``ns_*`` cycles, so the model follows it exactly.
     - ``noise_unit_stats`` (the decisions of one sector held back 1,500
       cycles), ``top_ns_slot_taken``

       Cover point ``c_n1_noise_sector_discarded`` (``make coverage``).
   * - N2
     - The read-back comes last at the buffer's port, so writes and two
       replay streams can hold it off while the decisions arrive at one beat
       a cycle, and a beat would find no samples.
     - medium
     - Four staged words let the requests run three words ahead. The
       decisions of a bit come at least 24 cycles after its word is complete,
       and the checker asserts that a request waits fewer than 12 cycles and
       that every beat finds a staged word.
     - ``noise_unit_stats`` (random replay reads on both streams),
       ``top_ns_replay``, ``top_ns_slot_lock``

       Cover point ``c_n2_read_back_held_off`` (``make coverage``).
   * - N3
     - The committed values of a run sit in one register set that the next
       run's first beat replaces, so a run that ends in its first two blocks
       and is followed within 9 cycles takes the next run's values in its
       last beats.
     - low
     - None in the RTL. Only aborted runs are that short, because the framer
       sends codewords of at least 512 bits, and their statistics are
       discarded. The chapter states the condition.
     - ``noise_unit_stats`` (aborted runs down to one beat)

       Cover point ``c_n3_one_beat_noise_run`` (``make coverage``) at the
       top level.
   * - N4
     - A noise record comes back long after its sector, and SEQ has only
       eight values. A 36,864-bit sector A of zone 0 ends with the gate
       falling in cycle G. Seven read-gate pulses, each one cycle high after
       16 low and each falling before codeword bit 0, take the next seven
       SEQ values, and a sector B of zone 1 starts in G + 135 with the SEQ of
       A. By the detector's latency figures the last beat of A is on
       ``ns_*`` in G + 185 or later, so its record reaches ``wrc_regs`` after
       the start of B has cleared the result of that SEQ and recorded zone 1
       and its generation. Neither WB_OVERRUN nor SEQ_OVERRUN is raised. The
       record waits for the result of B and, when B completes, is applied to
       the live bank of zone 1 and steps its record count. If B also aborts,
       the record is discarded with no status. Sectors that abort just after
       bit 0 at the 56-cycle spacing do the same when replay traffic delays
       the last window of A. The register chapter holds that the pipeline
       has far fewer than eight sectors in flight, while this chapter allows
       17 sectors taken and not yet reported and the detector chapter 13
       line sectors holding table sets.
     - high
     - Confirmed in the RTL. The noise statistics now watch ``sos_pulse``
       and drop the record of a queued sector whose SEQ a start has taken
       since the sector was taken, up to the cycle before the record, with
       ``evt_reused``, which ``wrc_regs`` counts as WB_OVERRUN. A start in
       the record's cycle or later was already covered by the record
       holder. A start that finds its SEQ without a result (SEQ_OVERRUN)
       now bars noise records of that SEQ until its next start. The register
       chapter gives the 17 sectors and the three rules, and the register
       map the status bits.
     - ``noise_unit_stats`` (16 sectors, each followed by six or seven
       one-cycle sector starts, records dropped with ``evt_reused``),
       ``regs_unit`` (a dropped record, and noise records of a SEQ started
       twice without a result), the noise-statistics checker's
       ``a_record_seq_not_reused`` (starts counted apart from the unit's
       flags) and the register checker's
       ``a_no_noise_record_on_shared_seq``, and at the top level
       ``top_ns_seq_reuse`` and ``top_ns_seq_reuse_abort`` (the sequence
       above with an 8,192-bit A and B complete or aborted, then a complete
       sector of zone 1, compared with the model)
   * - N5
     - The chapter bounds the read-back of a sector by the index of its CWE
       word, but a sector whose gate falls inside its codeword sends a run
       and no word of its bit ``L - 1``. With ``L`` = 36,864 and the gate
       falling after bit 520, the run has 131 beats that need slot words 1
       to 17, and the last word of the sector (index 138) carries ABORT. The
       chapter does not say which words are requested then. Read as written,
       the unit waits for a CWE word that never comes, no word of the next
       taken sector is requested, and the first beat of that sector finds no
       staged word.
     - medium
     - Refuted. The framer sets CWE on the last word of a sector whose gate
       falls before bit ``L - 1`` (framer chapter, Output words), so word
       138 carries CWE with ABORT and the unit requests words 1 to 17. The
       chapter now says so.
     - ``noise_unit_stats`` (aborts at any bit, the abort word carrying CWE
       as the framer sends it, each followed by sectors whose reports are
       compared)
   * - N6
     - A complete sector is discarded although none of the samples it needs
       was overwritten, and neither the interface specification nor the
       register map gives that outcome. Replays hold slot 0 (locked) and
       slot 1 (reserved), and a complete 36,864-bit sector S is in slot 2.
       The gate of the next sector T falls just after its codeword bit 0. T
       takes slot 2 and its EOS word comes about 57 cycles after that of S,
       while the last beats of S come about 190 cycles after it. T writes
       only slot words 0 and 1, but a sector that has ended counts as having
       written every word, so S presents only ``evt_discard``. Row N1
       describes the loss as a slot word overwritten before the beat that
       needs it. The register map and the status table of the chapter say
       that NS_DISCARD and ``evt_discard`` mean an aborted sector, while S
       has result 0 and ABORT_COUNT does not step. The interface
       specification (Sample buffer slots, Requests that meet) has no
       outcome for a new sector that takes a slot whose samples the noise
       statistics still read.
     - medium
     - Confirmed. The RTL discards S, because a later sector that has ended
       counts as having written every word. The rule is kept, since it costs
       only the statistics of a sector in a rare case and keeps one simple
       rule for the RTL and the model. The register map (NS_DISCARD), the
       chapter's status table and the interface specification (Sample
       buffer slots, Requests that meet) now give the outcome, also for a
       sector with result 0.
     - ``noise_unit_stats`` (decisions held back 1,500 cycles, later sectors
       lost), ``top_ns_slot_taken``, and at the top level
       ``top_ns_slot_taken_abort`` (the sequence above with 512-bit sectors
       and T's gate falling at codeword bit 2, compared with the model)
   * - N7
     - The unit commits a sector's noise coefficients in the cycle ``s`` of
       its SOS word on ``fr_*``, and the detector bank takes them in
       ``s + 2``. When a noise record of the same zone is decided in ``s``
       or ``s + 1`` (an earlier run whose ``ns_last`` beat was in ``s - 13``
       or ``s - 12``, which the abort points of short sectors in between can
       arrange), the detector derives its table set from the new values and
       the noise statistics keep the old ones. The chapter states that both
       take the same coefficients and that a sector whose SOS word arrives
       from ``t + 14`` on takes the new values, and the register chapter
       names the noise statistics as the last unit to commit. The sector is
       then whitened with predictors that the detector did not use, and its
       record later replaces the earlier result with values adapted from
       before it.
     - low
     - Confirmed. The unit now commits its register fields (``zone_np_*``,
       gear step, epoch and settings) in ``s + 2``, the cycle in which the
       detector bank takes its table set, and still takes the fields of the
       SOS word in ``s``. A record decided in ``s`` or ``s + 1`` now reaches
       both units. The chapter and the register chapter say so, and the
       model commits in ``s + 2`` too.
     - ``noise_unit_stats`` (zone fields changed between the SOS word and
       the commit, compared at the commit two cycles later), the
       ``top_ns_*`` tests against the model. A record landing in exactly
       these cycles at the top level is not set up by any test.
   * - N8
     - The budget figures of the read-back do not hold as stated. With
       ``L`` = 36,864 and the gate falling after bit 515, ``fr_*`` word 135
       completes slot word 16 in cycle ``f`` and the abort word 136
       completes slot word 17 in ``f + 1``, so the buffer writes in
       ``f - 7``, ``f + 1`` and ``f + 2``. That is three writes in 12 cycles
       against the sample buffer chapter's one in eight and two in any 12.
       The unit requests word 17 only after word 16 is granted, so with the
       stated bounds (a grant within 11 cycles, staged 3 cycles later) word
       17 is staged in ``f + 28``, while the 24-cycle rule lets the beat of
       bits 512 to 515 come in ``f + 25``. In the same way one request at a
       time with 11-cycle waits supplies a word every 12 cycles against one
       every eight beats. Both hold only because the real load of the port
       cannot make consecutive waits that long, which no chapter states. The
       reason given for the detector's margin, that a window's decisions
       come only after its 16 tail words, is also false, because the beat of
       word 16 of a later window leaves 98 cycles after its first warm-up
       word and its tail words arrive 144 to 159 cycles after it. The lead
       at the top level is still about 50 cycles by the detector's latency
       figures.
     - low
     - Confirmed for the reasoning, not for the RTL. The chapter now derives
       the budget from the load of the port over 24 cycles (at most four
       writes, including the partial word of an EOS word, and five reads per
       replay stream) and from the read-back taking every free cycle, and it
       no longer gives the tail words as the reason for the detector's lead.
       The sample buffer chapter's one write in eight cycles does not hold
       at an EOS word either, and is left to that chapter.
     - ``noise_unit_stats`` (random replay reads on both streams, beats
       from 24 cycles after their completing word, checker assertions on the
       wait and the staging). The abort above with both replay streams
       starting in that window is not set up by any test.
   * - N9
     - The values latched at the commit (``np_p1``, ``np_p2`` and
       ``np_var`` in 216 bits, SEQ 3, ``g1`` and ``g2`` 16, start state 4,
       ZONE 2, the three settings 9, epoch 3 and step 3) come to 256 bits,
       while the chapter keeps them in a RAM of 32 words of 252 bits.
     - low
     - Refuted. The RAM holds ``np_p1``, ``np_p2``, ``np_var``, ``g1``,
       ``g2``, the start state and ``y[-2]`` and ``y[-1]`` (252 bits), and
       SEQ, ZONE, the settings, epoch and step sit in flip-flops of each
       queue entry. The chapter now lists both.
     - ``noise_unit_stats`` (random values in every committed field)

First-read pull-in
------------------

The change of the timing loop for first reads (tracking from the load cycle
and the pull-in gear, timing chapter, Pull-in on a first read) was reviewed by
one reviewer with only the requirements and the changed chapter, who worked
cases through the chapter's arithmetic and a linear model of both loops and
ran nothing on the RTL or the model.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - T1
     - An erased lane zeroes its block, whose CORDIC angle is then fixed, so
       one erased edge word of the estimator window moves a first read's fit
       by up to 0.56 % at -0.3 % (block 21 erased, 45 degrees), beyond what
       the pull-in gear holds.
     - high
     - A first read uses its fit only when no window word had an erased
       lane. Otherwise it loads from ``256 * freq_init``, reports no fit and
       keeps the tracking from the load and the pull-in gear.
     - ``timing_fit_erase``
   * - T2
     - The chapter called the two slipping sectors of the -0.3 % run a draw
       of a normal residual, while its own expectation (0.003 slipping
       sectors in 200 after the change) is refuted by the one sector that
       still slips, and an estimator outlier (an erased, zero or edge block)
       was not excluded.
     - high
     - The block angles of sectors 40 and 123 were printed: no erased, zero
       or edge block, scatter 0.031 and 0.027 turn against 0.025. The spread
       is stated for ``Ifit0``, the layout of the sector is stated, the
       normal expectation was withdrawn, and the tail of the unclamped
       residual was counted over many short first reads.
     - ``make timing-fit-tail``, ``make timing-first-read-double``
   * - T3
     - The residual sweep had no row for the residual sign that the clamp
       leaves at +0.3 %, and none at zero offset.
     - medium
     - Rows for +0.3 % with positive residuals and for zero offset with both
       signs were added, before and after the change.
     - ``make timing-fit-sweep``
   * - T4
     - The pull-in gear's margin was quoted at ``D`` = 19 only. It is 6
       degrees at 20 and its gain margin 1.16, so a loop gain 20 % above the
       reference makes the gear unstable.
     - medium
     - The margins at ``D`` = 17 to 22, the gain margin and the gain
       tolerance are stated. The quartered integral shift was kept for its
       faster integrator. A shift of ``s - 1`` would add 5 degrees and was
       not swept.
     - ``timing_pullin_high`` (first-gear fields 20 % above the reference),
       which fails in one run of 16 (0.301 T against 0.30 T) and is listed
       as a known issue
   * - T5
     - No width or saturation was given for the count of tracking cycles
       that selects the pull-in gear, so a wrapping 12-bit count would bring
       the gear back 16,400 bits into a sector.
     - low
     - The count saturates at 4,095, which the RTL already did. No
       assertion checks it.
     - none beyond ``timing_slip`` (36,864-bit first reads)
   * - T6
     - The sum of the acquisition and tracking errors had no stated width,
       and a 32-bit sum could wrap when both are nonzero.
     - low
     - Each term is clamped to 26 bits and the sums are exact, as in the
       RTL. Both terms are nonzero only when gaps in ``fe_valid`` shorten the
       tracking delay. No directed test injects full-scale records there.
     - ``unit_timing`` once the bit-exact model follows the chapter

Detector bank scheduling
------------------------

The scheduling argument for rule 1 (Detector bank, Line window progress) was
reviewed by one reviewer with only the requirements, the plan and the
chapters, who worked cases through the chapter's arithmetic and a cycle-level
model of the scheduling policy built from the chapter.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - S1
     - Codeword starts were given as at least 56 cycles apart, but the framer
       counts the aligner's 12 flush samples and up to three padding lanes as
       received bits, so bit 0 of a 1-bit codeword can lie 15 bit times
       after the gate falls and the next bit 0 comes 209 bit times (52
       cycles) later. A 36,864-bit sector aborted at ``e`` = 35,840 opens its
       last window 16 words before its last word, which the aligner backlog
       delays by about 29 cycles while the next sector is not delayed, so the
       next window 0 opens only about 40 cycles after it. The replay hold-out
       of 40 cycles then left the Candidates step no margin, and the pool
       count, redone with 52 cycles and its 664-cycle set lifetime, reached
       every set.
     - low
     - The chapter gives 52 cycles between codeword starts and 38 cycles from
       a sector's last window to the next window 0, each with its derivation.
       A replay window must start within 32 cycles of its dispatch. The set
       lifetime is derived for each kind of window, at most 524 cycles after
       the last word of a complete sector and 540 after an aborted one, which
       leaves 14 sets in use at most. The order queue holds at most 14
       windows.
     - ``a_mask_short`` (32 cycles) in every top-level test, among them
       ``top_replay_basic``, ``top_replay_full``, ``top_replay_stall_both``,
       ``top_replay_back_to_back`` and ``top_replay_time``
   * - S2
     - Rule 1 and ``a_line_start_bound`` bound the start of a window, while
       the argument bounds its grant. A window placed at ``t`` behind a
       320-pair window granted at ``t - 1``, with another engine granted at
       ``t + 318``, is granted at ``t + 320`` and reads its first pair at
       ``t + 321``.
     - low
     - The start of a window is its table port grant, stated once with the
       scheduling. Rule 1 bounds it at 320 cycles from the cycle in which the
       window takes its half, which is what the checker asserts, and the
       argument gives 318.
     - ``a_line_start_bound`` in every top-level test
   * - S3
     - The pool count said that the last window of a sector has its first
       sample at least 16 words before the sector's last word. Window 0 of a
       512-bit read aborted at ``e`` = 8 has it two words before, and with
       ``e`` up to 3 in the last word itself.
     - low
     - The set lifetime is derived from the pairs of each window and the
       words it receives after its first sample, so a short window 0 is
       covered (at most 288 pairs, free at most 524 cycles after the last
       word).
     - no test, the count is arithmetic

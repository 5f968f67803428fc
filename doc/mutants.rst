Planted faults
==============

The mutant table (``dv/mutants/mutants.tsv``) holds deliberate one-line
faults in the RTL, each with the test that is meant to catch it. They are test
bugs. ``dv/mutants/apply.py`` writes a fault into a copy of ``rtl/`` in the
build folder, and the named test runs on that copy. No fault exists in the
product as a define, parameter or switch.

Drawing the lines
-----------------

``dv/mutants/draw.py`` draws the lines of one unit at a time and appends them
to the table. A candidate line holds an assignment or an ``if`` and is none of
the following: a comment, a declaration, a port, a parameter, a preprocessor
line, an assertion, a cover or bind statement, or a loop header (``for``,
``genvar``, ``integer``). A candidate is control logic when it names a
condition, a state or a handshake (``if``, ``case``, ``state``, ``valid``,
``ready``, ``last``, ``count``, ``sos``, ``abort`` and similar words), and
data logic otherwise. Half of a unit's rows, rounded up, come from control
logic.

The lines are picked by ``shuf -n`` with a fixed random source, the repeated
string ``watershed-<unit>-<class>``, so a draw can be repeated exactly. The
fault on a line is the first entry of a fixed operator list that occurs after
the assignment operator, which itself is never changed. The list swaps
``==`` and ``!=``, weakens ``<=`` to ``<`` and ``>=`` to ``>``, widens
``<`` and ``>``, swaps ``&&`` and ``||``, ``+`` and ``-``, ``&`` and ``|``,
``1'b0`` and ``1'b1``, and drops ``~`` and ``!``.

Rows are drawn once. A later draw only appends rows, and a row leaves the table
only if it does not build or its line is gone. Loop headers have been excluded
since the draw of M24 to M30. M01 and M23, which change a loop bound, were
drawn before that and stay in the table. The rows of the noise statistics and
the asperity detector are numbered from M51, and those of the sample buffer,
the extrinsic input and the replay windows from M61. M53 left the table because it did not build. Its line assigns to a
part select with a cast in the index, which the assignment pattern of the draw
does not recognize, so the nonblocking assignment itself was changed. M57 was
drawn after it.

Rows M61 to M70 were drawn for the sample buffer, the extrinsic input and the
replay windows, and rows M81 to M84 for the table pool after its storage was
narrowed (``draw.py --unit table_pool --test det_bank_spacing --count 4
rtl/wrc_table_pool.v``, renumbered into their block). The draw takes its
candidates from the whole file, so these four rows fall on the set bookkeeping
and none on the new read and write path of the storage. M82 was pointed to
``top_pool_pinned_set``, because the bank tests drive no pins. Row numbers are
given out in blocks, so the numbering has gaps.

Rows M71 to M74 were drawn from ``wrc_noise_stats.v`` when the noise
statistics moved to reading their samples back from the sample buffer. The
script numbers new rows after the last row of the table, so the four rows
were renumbered into the block M71 to M76. M73 hit the reset of the zone SNR
estimates, which no output can see because an estimate is used only after
its zone's flag is set. That reset was then removed as dead logic, so the
line is gone and M73 left the table.

Running
-------

``make mutants`` runs every row, and ``bash dv/mutants/run.sh M07 M08`` runs
the rows named. ``MUTANT_JOBS`` sets how many rows run at once and ``BUILD``
the build folder. Each row ends with one of these verdicts:

.. list-table::
   :header-rows: 1

   * - verdict
     - meaning
   * - ``KILLED``
     - the test was built and then failed
   * - ``EQUIVALENT``
     - the test passed, and the row has a proof in
       ``dv/mutants/equivalent.tsv``
   * - ``WAIVED``
     - the test passed, and the row has a reason in ``dv/mutants/waived.tsv``
   * - ``SURVIVED``
     - the test passed without a proof or waiver
   * - ``TIMEOUT``
     - the run hit the wall-clock limit (``MUTANT_TIMEOUT``, 1200 s)
   * - ``NOBUILD``
     - the simulation did not build
   * - ``GONE``
     - the line no longer matches the table

A build error or a time-out is not a kill. The script fails while any row
survives or times out.

Equivalent mutants
------------------

A fault that cannot change any output of its unit is proved equivalent
instead of being tested. ``dv/mutants/equivalent.tsv`` lists every such row
with its tool, the command that repeats the proof and the reason, and
``make mutant-proofs`` reruns all of them. ``run.sh`` reports a surviving row
as ``EQUIVALENT`` only when it has a row in that file.

A change to combinational logic is proved with eqy (``dv/mutants/equiv.sh``),
which matches the original and the mutated module net by net. A change in a
module that instantiates others is proved with the Yosys equivalence passes
(``dv/mutants/equiv_lib.sh``), with the named submodules read as black boxes
that both copies share. A change that
only shows over time, such as a reset value, is proved with SymbiYosys on a
miter built by ``dv/mutants/miter.py``. The miter holds two copies of the
module or unit, one of them mutated, drives both with the same inputs, asserts
reset in the first cycle and asserts every output equal from the second cycle
on. For k-induction the script can also assert every register of the two
copies equal (``--state``) and name registers that are equal only under a
condition (``--invariant``), so that the induction closes. These internal
assertions are proved along with the outputs. Note the following limits:

* Registers without reset start from zero in both copies, because two free
  start values would differ from each other.
* A submodule named with ``--cut`` is taken out of both copies. Its inputs
  must match, and its outputs become one set of free inputs shared by both
  copies, which covers any behaviour of the submodule.
* An input named with ``--hold`` is held high after reset. This is used only
  where every register of the module loads on that input, so a cycle without
  it repeats the state.
* A bounded proof covers every input sequence of the stated number of cycles
  after reset and no more.
* An output named with ``--invariant`` is compared only while its condition
  holds. Such a proof covers the unit only in a context that ignores the
  output otherwise, and the row states why its context does.

Each proved row, with the reason it cannot change an output:

.. list-table::
   :header-rows: 1

   * - id
     - tool and scope
     - reason
   * - M01
     - eqy, ``wrc_sova_acs``
     - The extra loop pass writes an element past the end of the array.
   * - M07
     - sby, 6-induction on ``wrc_farrow_lane``
     - The first rounding sum after reset becomes 32767 instead of 32768, and
       both round to the same sample. The register is reloaded on the next
       step.
   * - M11
     - sby, 2-induction on ``wrc_detector_bank_lane`` with the NP-SOVA engine
       cut out
     - The ready bit of a half is read only while the half is busy, and the
       open that sets busy also clears ready.
   * - M19
     - sby, 4-induction on ``wrc_frontend_loop``
     - The AGC preamble shift is read through the commit bypass until the
       first commit loads the register, and the loop does not step while it
       is closed.
   * - M20
     - sby, bounded to 8 cycles on ``wrc_frontend``
     - The extra preamble valid after reset reaches the loop while it is
       still closed. The proof also shows every register of the two copies
       equal from the second cycle after reset, so they stay equal after the
       bound. The loop module alone does differ when a commit follows reset
       at once, which ``wrc_frontend`` cannot issue.
   * - M21
     - sby, 2-induction on ``wrc_aligner``
     - When the position equals the skip, the other branch takes the same
       samples from lane 0, because the count is 3 bits wide. eqy cannot
       prove this row, because it cuts the arithmetic at named wires.
   * - M23
     - eqy, ``wrc_aligner``
     - The extra loop pass writes ``fits_by_count[6]``, past the end of the
       array.
   * - M30
     - sby, 3-induction on ``wrc_framer``
     - The search passes its stored length on only for words before the
       first SOS, and the track reads the length only on an SOS word.
   * - M54
     - sby, bounded to 12 cycles on ``wrc_noise_stats_bits``
     - The block-end flags set by the changed reset value leave the pipeline
       while every valid flag is still low, and no output uses a block-end
       flag without its valid flag. The proof also shows every other register
       equal in every cycle and the block-end flags equal from the eighth
       cycle after reset, so the copies are identical from then on.
   * - M64
     - sby, 3-induction on ``wrc_sample_buffer`` with the RAM cut out
     - The write data register is compared only while ``write_reg`` is high,
       and ``write_reg`` rises only in the cycle after a gathered line loads
       the register.
   * - M69
     - sby, 3-induction on ``wrc_detector_bank_replay``
     - ``ready_first`` is compared only while ``ready_valid`` is high, and
       ``ready_valid`` rises only in the cycle after a stream is served, which
       loads ``ready_first``.
   * - M70
     - sby, 3-induction on ``wrc_detector_bank_replay``
     - ``open_set`` is compared only while ``open_valid`` is high, and
       ``open_valid`` rises only in the cycle after a dispatch, which loads
       ``open_set``.
   * - M81
     - sby, 2-induction on ``wrc_table_pool`` with the derivation and the RAM
       cut out
     - A set's ready bit and its ``set_ready`` output are compared only while
       the set is in use, and the take that puts a set in use clears the ready
       bit in both copies. The lanes read ``set_ready`` only for the set of a
       placed window, which holds a reference or a pin, and the pool's checker
       asserts in every test that a granted set is in use.
   * - M33
     - Yosys equivalence on ``wrc_equalizer`` with its four submodules as
       black boxes
     - The wider zero padding of ``eq_desc`` is cut back to the port's 36
       bits, so the same bits leave.

Waived mutants
--------------

At most two rows can be waived, each with a reason in
``dv/mutants/waived.tsv``, and only where neither a test nor a proof could be
made. Two rows are waived.

M08 makes the CORDIC of the preamble estimator carry one entry from the
reset state. The entry has block index 0, so it only sets the angle of the
previous block, which the sector's own block 0 overwrites before any
difference is formed, and a difference of index 0 never reaches the weighted
sum. No output of ``wrc_timing`` changes and no test of the unit can catch
it. No proof was attempted on the reworked estimator. The earlier bounded
miter on ``wrc_timing`` reached 18 cycles in the time, short of one
sector.

M51 changes the saturation test of the variance update from ``>`` to
``>=``. A sum equal to the saturation value gives that value through either
branch, so no output can change. A 1-induction on a miter of
``wrc_noise_stats_update`` did not close, on a register that the line does
not feed, and was not pursued further.

Table and last run
------------------

The rework of the sample path moved the lines of rows M14 to M25, which were
pointed to their new lines, and removed the line of M26, which left the
table. Rows M31 to M34, M40 and M41 were drawn for the new equalizer files,
and M32 and M34 left again when the held taps and the level stage changed
their lines. The rows of the reworked timing files were pointed to their new
lines (M05, M06, M08), and M36 to M39 were drawn for them. A row M35 drawn
with them did not build (the draw turned an assignment into a comparison)
and left the table. The outcomes of
rows M17, M22, M24, M25, M31, M40 and M41 come from runs of those rows alone
(``bash dv/mutants/run.sh`` with the row names), and those of M19, M20, M21
and M33 from their proofs rerun on the reworked RTL. Rows M14 to M16 and M23,
whose lines only moved, keep the outcome of the last full run before the
rework, because their reruns did not finish in time. The other rows keep that
outcome too.

Rows M51 to M57 were added later and were run one at a time with
``bash dv/mutants/run.sh`` on the RTL before the units were merged. M52, M55, M56 and M57
were killed, M54 survived its test and is proved equivalent, M51 survived and
is waived, and M53 did not build.

The equalizer's tap leakage and target rule changed ``wrc_equalizer_lms.v``.
M31 was pointed to its new line, and M85 to M90 were drawn for the file and
run alone (``bash dv/mutants/run.sh M31 M85 M86 M87 M88 M89 M90``). M85 needs
a tap that reaches the top of its range exactly, and M88 to M90 act only
between a reset and the first commit, so the testbench gained a sector that
climbs one tap to its limit and a reset with an EOS word in every stage,
isolated erasures and a record before the first commit. M87 changes the
lower clamp of the record's ``g2`` from ``<`` to ``<=``, and a difference
equal to the limit gives the limit through either branch, so it is proved
equivalent with eqy.

Rows M61 to M70 came later and were run one at a time
(``bash dv/mutants/run.sh M61`` and so on, and the proofs listed above).

Rows M91 to M101 were drawn after the register block was split and the noise
statistics, the timing unit's sector sequence and the table pool changed. M91
to M96 fall on the noise-statistics estimate and the register zone and status
modules, M97 to M99 on ``wrc_timing_sector.v`` and M100 and M101 on the table
pool and the table derivation. Each was run alone on its branch before the
merge and killed. M97 changes the reset of the learned-frequency write-back,
which ``timing_pullin`` does not see, so its test is ``timing_learn``. The
rows that moved with the split of ``wrc_regs.v`` and ``wrc_timing.v`` and with
the noise, timing and table-pool changes point to their new lines.

Rows M81 to M84 were run one at a time on the narrowed table pool (``bash
dv/mutants/run.sh M82 M83 M84``). M82 was killed by the lane checker's start
bound, because the replay window of the first sector waited on its set, which
the pool had freed. M83 and M84 were killed by the pool checker, which
saw every set in use. M81 survives its test and is proved equivalent
(``python3 dv/mutants/miter.py M81``, listed above). ``make mutants`` was not
run on the whole table with these rows.

After the sample-path rework, the replay path and the noise statistics were
merged, the lines of every row were pointed to the merged RTL, and ``make
mutants`` ran the whole table of 53 rows in a clean ``.ci/run``: 38 were
killed by their tests, 13 survived and are proved equivalent, and 2 survived
and are waived. No row survived unexplained, none failed to build and no
line was gone. The 13 proofs were then rerun on that merged RTL, each with
its command from ``dv/mutants/equivalent.tsv`` (what ``make mutant-proofs``
runs), and every one holds. They took 3 s to 31 minutes each, M01 (eqy)
the longest at 1,861 s. None of their files changed after that, except
``wrc_equalizer_lms.v``, which the proof of M33 reads as a black box, and
the proof of M33 was rerun on the final equalizer and holds.

M52, M72 and M74 were killed by ``bash dv/mutants/run.sh M52 M71 M72 M73
M74`` on the read-back RTL. M71 survived that run, because the unit
testbench held ``fr_data`` between words, so the testbench now drives random
data in cycles without a word. With that testbench ``bash dv/mutants/run.sh``
killed M71, and then M52, M72 and M74 again.

The noise statistics then began to watch the sector starts and to commit
their register fields two cycles after the SOS word, and the register block
to bar noise records of a SEQ started without its result. The rows on
``wrc_noise_stats.v``, ``wrc_noise_stats_update.v`` and ``wrc_regs_zones.v``
only moved, and were run on that RTL with ``bash dv/mutants/run.sh M52 M71
M72 M74 M51 M57`` and ``bash dv/mutants/run.sh M15 M16 M93 M94``. M15, M16,
M52, M57, M71, M72, M74, M93 and M94 were killed, and M51 is waived as
before. The first run of M15 did not finish its build within the 1,200 s
time-out on the loaded machine, and its rerun alone with
``MUTANT_TIMEOUT=3000`` killed it.

A row is applied only while its line still holds the old text, so the line
numbers below are those of the current RTL.

.. list-table::
   :header-rows: 1

   * - id
     - unit
     - class
     - line
     - old text
     - new text
     - test
     - outcome
   * - M01
     - sova
     - control
     - ``wrc_sova_acs.v:177``
     - ``for (s = 0; s < STATES; s = s + 1) begin``
     - ``for (s = 0; s <= STATES; s = s + 1) begin``
     - ``test-sova_engine``
     - equivalent
   * - M02
     - sova
     - control
     - ``wrc_sova_bm.v:210``
     - ``if (branch[0] & ~prior[PRIOR_W-1] & (prior != {PRIOR_W{1'b0}})) begin``
     - ``if (branch[0] & ~prior[PRIOR_W-1] & (prior == {PRIOR_W{1'b0}})) begin``
     - ``test-sova_engine``
     - killed
   * - M03
     - sova
     - data
     - ``wrc_sova_acs.v:148``
     - ``select_next[s] = {picks[3] | picks[2], picks[3] | picks[1]};``
     - ``select_next[s] = {picks[3] & picks[2], picks[3] | picks[1]};``
     - ``test-sova_engine``
     - killed
   * - M04
     - sova
     - data
     - ``wrc_sova_survivor.v:179``
     - ``halved = (magnitude + 1'b1) >> 1;``
     - ``halved = (magnitude - 1'b1) >> 1;``
     - ``test-sova_engine``
     - killed
   * - M05
     - timing
     - control
     - ``wrc_timing_zps.v:263``
     - ``if (step == 0) begin``
     - ``if (step != 0) begin``
     - ``test-unit_timing``
     - killed
   * - M06
     - timing
     - control
     - ``wrc_timing_zps.v:278``
     - ``iter_y[step+1] = start_y - (start_x >>> step);``
     - ``iter_y[step+1] = start_y + (start_x >>> step);``
     - ``test-unit_timing``
     - killed
   * - M07
     - timing
     - data
     - ``wrc_farrow_lane.v:67``
     - ``f1_term1_reg <= {TERM_W{1'b0}};``
     - ``f1_term1_reg <= {TERM_W{1'b1}};``
     - ``test-unit_timing``
     - equivalent
   * - M08
     - timing
     - data
     - ``wrc_timing_zps.v:219``
     - ``pre_valid_reg <= 1'b0;``
     - ``pre_valid_reg <= 1'b1;``
     - ``test-unit_timing``
     - waived
   * - M09
     - llr_out
     - control
     - ``wrc_llr_out.v:71``
     - ``assign room_data  = (count < DATA_FULL_LEVEL);``
     - ``assign room_data  = (count <= DATA_FULL_LEVEL);``
     - ``test-bank_llr_out``
     - killed
   * - M10
     - llr_out
     - data
     - ``wrc_llr_out.v:76``
     - ``push = 1'b0;``
     - ``push = 1'b1;``
     - ``test-bank_llr_out``
     - killed
   * - M11
     - detector
     - control
     - ``wrc_detector_bank_lane.v:181``
     - ``ready_reg[half_reg] <= 1'b0;``
     - ``ready_reg[half_reg] <= 1'b1;``
     - ``test-det_bank_stream``
     - equivalent
   * - M12
     - detector
     - control
     - ``wrc_window_loader.v:297``
     - ``if (slot_valid_next[slot] & sector_keep) begin``
     - ``if (slot_valid_next[slot] | sector_keep) begin``
     - ``test-det_bank_stream``
     - killed
   * - M13
     - detector
     - data
     - ``wrc_scheduler.v:164``
     - ``target_valid  = 1'b1;``
     - ``target_valid  = 1'b0;``
     - ``test-det_bank_stream``
     - killed
   * - M14
     - regs
     - control
     - ``wrc_regs_status.v:403``
     - ``if ((word >= WORD_COUNT_FIRST) && (word <= WORD_COUNT_LAST)) begin``
     - ``if ((word >= WORD_COUNT_FIRST) && (word < WORD_COUNT_LAST)) begin``
     - ``test-regs_unit``
     - killed
   * - M15
     - regs
     - control
     - ``wrc_regs_zones.v:455``
     - ``if (read_word == zone_field_word(field)) begin``
     - ``if (read_word != zone_field_word(field)) begin``
     - ``test-regs_unit``
     - killed
   * - M16
     - regs
     - data
     - ``wrc_regs_zones.v:358``
     - ``seq_active_reg <= {SEQS{1'b0}};``
     - ``seq_active_reg <= {SEQS{1'b1}};``
     - ``test-regs_unit``
     - killed
   * - M17
     - frontend
     - control
     - ``wrc_frontend_loop.v:396``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-unit_frontend``
     - killed
   * - M18
     - frontend
     - control
     - ``wrc_frontend.v:353``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-unit_frontend``
     - killed
   * - M19
     - frontend
     - data
     - ``wrc_frontend_loop.v:404``
     - ``agc_pre_shift_reg <= {SHIFT_W{1'b0}};``
     - ``agc_pre_shift_reg <= {SHIFT_W{1'b1}};``
     - ``test-unit_frontend``
     - equivalent
   * - M20
     - frontend
     - data
     - ``wrc_frontend_loop.v:246``
     - ``pre1_valid_reg <= 1'b0;``
     - ``pre1_valid_reg <= 1'b1;``
     - ``test-unit_frontend``
     - equivalent
   * - M21
     - aligner
     - control
     - ``wrc_aligner.v:151``
     - ``if ({1'b0, pos_reg} >= skip_wide) begin``
     - ``if ({1'b0, pos_reg} > skip_wide) begin``
     - ``test-unit_aligner``
     - equivalent
   * - M22
     - aligner
     - control
     - ``wrc_aligner.v:164``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-unit_aligner``
     - killed
   * - M23
     - aligner
     - data
     - ``wrc_aligner.v:248``
     - ``for (j = 0; j < 6; j = j + 1) begin``
     - ``for (j = 0; j <= 6; j = j + 1) begin``
     - ``test-unit_aligner``
     - equivalent
   * - M24
     - equalizer
     - control
     - ``wrc_tentative_slicer.v:72``
     - ``isi[state] = (state[1] ? g1 : -g1) + (state[0] ? g2 : -g2);``
     - ``isi[state] = (state[1] ? g1 : -g1) - (state[0] ? g2 : -g2);``
     - ``test-unit_equalizer``
     - killed
   * - M25
     - equalizer
     - control
     - ``wrc_tentative_slicer.v:120``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-unit_equalizer``
     - killed
   * - M27
     - framer
     - control
     - ``wrc_framer_search.v:157``
     - ``hit_valid_reg           <= 1'b0;``
     - ``hit_valid_reg           <= 1'b1;``
     - ``test-unit_framer``
     - killed
   * - M28
     - framer
     - control
     - ``wrc_framer_track.v:273``
     - ``tail_ready_reg <= start_next == start_reg;``
     - ``tail_ready_reg <= start_next != start_reg;``
     - ``test-unit_framer``
     - killed
   * - M29
     - framer
     - data
     - ``wrc_framer_track.v:212``
     - ``res_valid_next = 1'b1;``
     - ``res_valid_next = 1'b0;``
     - ``test-unit_framer``
     - killed
   * - M30
     - framer
     - data
     - ``wrc_framer_search.v:163``
     - ``length_reg              <= {WRC_CW_LEN_W{1'b0}};``
     - ``length_reg              <= {WRC_CW_LEN_W{1'b1}};``
     - ``test-unit_framer``
     - equivalent
   * - M51
     - noise_stats
     - control
     - ``wrc_noise_stats_update.v:138``
     - ``if (v_sum > V_MAX) v_next[pattern*V_W+:V_W] = V_MAX[V_W-1:0];``
     - ``if (v_sum >= V_MAX) v_next[pattern*V_W+:V_W] = V_MAX[V_W-1:0];``
     - ``test-noise_unit_stats``
     - waived
   * - M52
     - noise_stats
     - control
     - ``wrc_noise_stats.v:611``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-noise_unit_stats``
     - killed
   * - M54
     - noise_stats
     - data
     - ``wrc_noise_stats_bits.v:102``
     - ``block_end_reg[stage] <= 1'b0;``
     - ``block_end_reg[stage] <= 1'b1;``
     - ``test-noise_unit_stats``
     - equivalent
   * - M55
     - ta_detector
     - control
     - ``wrc_ta_detector.v:64``
     - ``count_next = {1'b0, cfg_ta_hangover} + COVER_WORDS[COUNT_W-1:0];``
     - ``count_next = {1'b0, cfg_ta_hangover} - COVER_WORDS[COUNT_W-1:0];``
     - ``test-noise_unit_ta``
     - killed
   * - M56
     - ta_detector
     - data
     - ``wrc_ta_detector.v:45``
     - ``word_sum_next = {WORD_SUM_W{1'b0}};``
     - ``word_sum_next = {WORD_SUM_W{1'b1}};``
     - ``test-noise_unit_ta``
     - killed
   * - M57
     - noise_stats
     - control
     - ``wrc_noise_stats_update.v:189``
     - ``shifted = ($signed({state[Q_W-1], state}) + 19'sd128) >>> 8;``
     - ``shifted = ($signed({state[Q_W-1], state}) - 19'sd128) >>> 8;``
     - ``test-noise_unit_stats``
     - killed
   * - M61
     - sample_buffer
     - control
     - ``wrc_sample_buffer.v:269``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-unit_sample_buffer``
     - killed
   * - M62
     - sample_buffer
     - control
     - ``wrc_sample_buffer_slots.v:126``
     - ``if (!held[candidate] & (state_reg[candidate] != STATE_FREE) &``
     - ``if (!held[candidate] & (state_reg[candidate] == STATE_FREE) &``
     - ``test-unit_sample_buffer``
     - killed
   * - M63
     - sample_buffer
     - data
     - ``wrc_sample_buffer_slots.v:215``
     - ``reserved_next[lookup_slot] = 1'b1;``
     - ``reserved_next[lookup_slot] = 1'b0;``
     - ``test-unit_sample_buffer``
     - killed
   * - M64
     - sample_buffer
     - data
     - ``wrc_sample_buffer.v:208``
     - ``write_data_reg <= {LINE_W{1'b0}};``
     - ``write_data_reg <= {LINE_W{1'b1}};``
     - ``test-unit_sample_buffer``
     - equivalent
   * - M65
     - ext_in
     - control
     - ``wrc_ext_in.v:202``
     - ``ready_next = 1'b1;``
     - ``ready_next = 1'b0;``
     - ``test-unit_ext_in``
     - killed
   * - M66
     - ext_in
     - control
     - ``wrc_ext_in.v:196``
     - ``if (!lookup_refused) begin``
     - ``if (lookup_refused) begin``
     - ``test-unit_ext_in``
     - killed
   * - M67
     - ext_in
     - data
     - ``wrc_ext_in.v:218``
     - ``length_error_next = 1'b0;``
     - ``length_error_next = 1'b1;``
     - ``test-unit_ext_in``
     - killed
   * - M68
     - ext_in
     - data
     - ``wrc_ext_in.v:214``
     - ``beat_next = {BEAT_W{1'b0}};``
     - ``beat_next = {BEAT_W{1'b1}};``
     - ``test-unit_ext_in``
     - killed
   * - M69
     - replay_windows
     - control
     - ``wrc_detector_bank_replay.v:477``
     - ``ready_first <= 1'b0;``
     - ``ready_first <= 1'b1;``
     - ``test-top_replay_basic``
     - equivalent
   * - M70
     - replay_windows
     - data
     - ``wrc_detector_bank_replay.v:223``
     - ``open_set <= {SET_W{1'b0}};``
     - ``open_set <= {SET_W{1'b1}};``
     - ``test-top_replay_basic``
     - equivalent
   * - M71
     - noise_stats
     - control
     - ``wrc_noise_stats.v:281``
     - ``if (word_head && !word_cws) begin``
     - ``if (word_head || !word_cws) begin``
     - ``test-noise_unit_stats``
     - killed
   * - M72
     - noise_stats
     - control
     - ``wrc_noise_stats.v:301``
     - ``if (word_cwe && (take || taken_reg)) begin``
     - ``if (word_cwe || (take || taken_reg)) begin``
     - ``test-noise_unit_stats``
     - killed
   * - M74
     - noise_stats
     - data
     - ``wrc_noise_stats.v:367``
     - ``stage_write_reg <= {STAGE_W{1'b0}};``
     - ``stage_write_reg <= {STAGE_W{1'b1}};``
     - ``test-noise_unit_stats``
     - killed
   * - M31
     - equalizer-lms
     - control
     - ``wrc_equalizer_lms.v:134``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-eqfr_equalizer``
     - killed
   * - M33
     - equalizer-lms
     - data
     - ``wrc_equalizer.v:279``
     - ``assign eq_desc  = {{(WRC_DESC_W - TARGET_PAIR_W) {1'b0}}, slice_side[SIDE_DESC_LSB+:TARGET_PAIR_W]};``
     - ``assign eq_desc  = {{(WRC_DESC_W + TARGET_PAIR_W) {1'b0}}, slice_side[SIDE_DESC_LSB+:TARGET_PAIR_W]};``
     - ``test-eqfr_equalizer``
     - equivalent
   * - M36
     - timing-estimator
     - data
     - ``wrc_timing_zps_fit.v:206``
     - ``product_first_reg <= delta_index_reg == 5'd1;``
     - ``product_first_reg <= delta_index_reg != 5'd1;``
     - ``test-timing_acq``
     - killed
   * - M37
     - timing-tracking
     - control
     - ``wrc_timing_dd.v:138``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-timing_slip``
     - killed
   * - M38
     - timing-tracking
     - data
     - ``wrc_timing.v:424``
     - ``out_data[WRC_TR_W*lane+:WRC_TR_W] = (lane[2:0] < tr_count_reg) ? lane_sample[WRC_TR_W*lane+:WRC_TR_W] :``
     - ``out_data[WRC_TR_W*lane+:WRC_TR_W] = (lane[2:0] <= tr_count_reg) ? lane_sample[WRC_TR_W*lane+:WRC_TR_W] :``
     - ``test-timing_slip``
     - killed
   * - M39
     - timing-estimator
     - control
     - ``wrc_timing_zps_load.v:139``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-timing_acq``
     - killed
   * - M40
     - equalizer-lms
     - control
     - ``wrc_equalizer.v:142``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-eqfr_equalizer``
     - killed
   * - M41
     - equalizer-lms
     - control
     - ``wrc_equalizer.v:195``
     - ``if (zone == zone_index[WRC_ZONE_W-1:0]) begin``
     - ``if (zone != zone_index[WRC_ZONE_W-1:0]) begin``
     - ``test-eqfr_equalizer``
     - killed
   * - M81
     - table_pool
     - control
     - ``wrc_table_pool.v:139``
     - ``ready_reg[slot] <= 1'b0;``
     - ``ready_reg[slot] <= 1'b1;``
     - ``test-det_bank_spacing``
     - equivalent
   * - M82
     - table_pool
     - control
     - ``wrc_table_pool.v:133``
     - ``if (pin_valid & (pin_set == slot[SET_W-1:0])) begin``
     - ``if (pin_valid & (pin_set != slot[SET_W-1:0])) begin``
     - ``test-top_pool_pinned_set``
     - killed
   * - M83
     - table_pool
     - data
     - ``wrc_table_pool.v:114``
     - ``used_reg <= {SETS{1'b0}};``
     - ``used_reg <= {SETS{1'b1}};``
     - ``test-det_bank_spacing``
     - killed
   * - M84
     - table_pool
     - data
     - ``wrc_table_pool.v:117``
     - ``pinned_reg <= {SETS{1'b0}};``
     - ``pinned_reg <= {SETS{1'b1}};``
     - ``test-det_bank_spacing``
     - killed
   * - M85
     - equalizer-lms
     - control
     - ``wrc_equalizer_lms.v:229``
     - ``if (tap_sum > WORK_MAX) begin``
     - ``if (tap_sum >= WORK_MAX) begin``
     - ``test-eqfr_equalizer``
     - killed
   * - M86
     - equalizer-lms
     - control
     - ``wrc_equalizer_lms.v:270``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-eqfr_equalizer``
     - killed
   * - M87
     - equalizer-lms
     - control
     - ``wrc_equalizer_lms.v:337``
     - ``end else if (rounded_g2 < TARGET_CODE_MIN) begin``
     - ``end else if (rounded_g2 <= TARGET_CODE_MIN) begin``
     - ``test-eqfr_equalizer``
     - equivalent
   * - M88
     - equalizer-lms
     - data
     - ``wrc_equalizer_lms.v:276``
     - ``seq_reg          <= {WRC_SEQ_W{1'b0}};``
     - ``seq_reg          <= {WRC_SEQ_W{1'b1}};``
     - ``test-eqfr_equalizer``
     - killed
   * - M89
     - equalizer-lms
     - data
     - ``wrc_equalizer_lms.v:274``
     - ``g1_work_reg      <= {TARGET_WORK_W{1'b0}};``
     - ``g1_work_reg      <= {TARGET_WORK_W{1'b1}};``
     - ``test-eqfr_equalizer``
     - killed
   * - M90
     - equalizer-lms
     - data
     - ``wrc_equalizer_lms.v:170``
     - ``step_valid_reg <= 1'b0;``
     - ``step_valid_reg <= 1'b1;``
     - ``test-eqfr_equalizer``
     - killed
   * - M91
     - noise_stats
     - control
     - ``wrc_noise_stats_estimate.v:61``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-noise_unit_stats``
     - killed
   * - M92
     - noise_stats
     - data
     - ``wrc_noise_stats_estimate.v:41``
     - ``report_check <= bound_holds && (bound_margin != {MARGIN_W{1'b0}});``
     - ``report_check <= bound_holds && (bound_margin == {MARGIN_W{1'b0}});``
     - ``test-noise_unit_stats``
     - killed
   * - M93
     - regs
     - control
     - ``wrc_regs_zones.v:194``
     - ``assign copy[z] = sos_pulse && (sos_zone == z) && pending_reg[z];``
     - ``assign copy[z] = sos_pulse && (sos_zone != z) && pending_reg[z];``
     - ``test-regs_unit``
     - killed
   * - M94
     - regs
     - data
     - ``wrc_regs_zones.v:456``
     - ``read_data = read_data | placed[REG_W*field+:REG_W];``
     - ``read_data = read_data & placed[REG_W*field+:REG_W];``
     - ``test-regs_unit``
     - killed
   * - M95
     - regs
     - control
     - ``wrc_regs_status.v:228``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-regs_unit``
     - killed
   * - M96
     - regs
     - data
     - ``wrc_regs_status.v:161``
     - ``assign status_ro = (word == WORD_IRQ_STATUS) || (word == WORD_LAST_RESULT) ||``
     - ``assign status_ro = (word != WORD_IRQ_STATUS) || (word == WORD_LAST_RESULT) ||``
     - ``test-regs_unit``
     - killed
   * - M97
     - timing-pullin
     - control
     - ``wrc_timing_sector.v:279``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-timing_learn``
     - killed
   * - M98
     - timing-pullin
     - data
     - ``wrc_timing_sector.v:247``
     - ``assign preset = preset_open && after_ref && fit_reg && fit_ready;``
     - ``assign preset = preset_open || after_ref && fit_reg && fit_ready;``
     - ``test-timing_pullin``
     - killed
   * - M99
     - timing-pullin
     - data
     - ``wrc_timing_sector.v:211``
     - ``loaded_reg <= loaded_now || load_next;``
     - ``loaded_reg <= loaded_now && load_next;``
     - ``test-timing_pullin``
     - killed
   * - M100
     - table_pool
     - control
     - ``wrc_table_pool.v:76``
     - ``if (!used_reg[candidate]) begin``
     - ``if (used_reg[candidate]) begin``
     - ``test-det_bank_spacing``
     - killed
   * - M101
     - table_pool
     - data
     - ``wrc_sova_tables.v:244``
     - ``assign coef1_rounded = coef1_product_reg + ROUND_COEF;``
     - ``assign coef1_rounded = coef1_product_reg - ROUND_COEF;``
     - ``test-det_bank_spacing``
     - killed

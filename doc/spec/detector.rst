Detector bank
=============

``wrc_detector_bank`` cuts each codeword of the ``fr_*`` stream into windows,
runs them on four ``wrc_sova_engine`` instances, puts the LLRs back into bit
order and sends them on ``m_axis_llr``. The line rate is four bits a cycle
and the four engines together take 6.4 data bits a cycle, so the bank never
stalls its input. Its parts are the window loader (``wrc_window_loader``),
the per-engine input store and read sequencer (``wrc_detector_bank_lane``),
the scheduler (``wrc_scheduler``), the table pool (``wrc_table_pool``, which
holds the one ``wrc_sova_tables``), the reassembler (``wrc_reassembler``) and
the line output (``wrc_llr_out``).

Bits are numbered as in the framer chapter. Bit ``b`` of a sector is the
sample in lane ``(b + 32) mod 4`` of the sector's ``fr_*`` word
``floor((b + 32) / 4)``. ``y[b]`` is that sample, ``L`` the codeword length
in ``fr_desc[31:16]`` and ``e`` the last bit sent by the framer (``L + 63``
for a complete sector, the last received bit on an abort).

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronous active-low reset
   * - ``fr_valid``, ``fr_data``, ``fr_sb``, ``fr_desc``
     - in
     - 1, 32, 22, 36
     - framer stream
   * - ``sector_take``
     - in
     - 6
     - slot (bits 1:0) and take count (bits 5:2) that the sample buffer gives
       the sector, a cycle after its SOS word on ``fr_*``
   * - ``zone_np_p1``, ``zone_np_p2``
     - in
     - 320 each
     - ``np_p1`` and ``np_p2`` of the four zones, zone ``z`` in bits
       ``80z + 79 : 80z``
   * - ``zone_np_var``
     - in
     - 224
     - ``np_var`` of the four zones, zone ``z`` in bits ``56z + 55 : 56z``
   * - ``m_axis_llr_tvalid``, ``m_axis_llr_tready`` (in), ``m_axis_llr_tdata``,
       ``m_axis_llr_tkeep``, ``m_axis_llr_tlast``, ``m_axis_llr_tuser``
     - out
     - 1, 1, 32, 4, 1, 16
     - line LLR stream
   * - ``m_axis_rllr_tvalid``, ``m_axis_rllr_tready`` (in),
       ``m_axis_rllr_tdata``, ``m_axis_rllr_tkeep``, ``m_axis_rllr_tlast``,
       ``m_axis_rllr_tuser``
     - out
     - 1, 1, 32, 4, 1, 16
     - replay LLR stream, idle until replay windows are dispatched
   * - ``ns_valid``
     - out
     - 1
     - line-rate decisions for the noise statistics, one beat of four bits
   * - ``ns_dec``, ``ns_keep``
     - out
     - 4, 4
     - decisions of the beat's bits (1 for bit 1) and the lanes that hold bits
   * - ``ns_first``, ``ns_last``, ``ns_tag``
     - out
     - 1, 1, 8
     - first and last beat of a codeword, sector tag
   * - ``snap_valid``, ``snap_ok``, ``snap_set``
     - out
     - 1, 1, 4
     - a sector's table set was taken (``snap_ok``) or none was free, for the
       sample buffer's slot
   * - ``pin_valid``, ``pin_set``, ``unpin_mask``
     - in
     - 1, 4, 16
     - table sets kept with the slots (Sample buffer, Coefficient snapshot)
   * - ``slot_length``, ``slot_set``, ``slot_start``
     - in
     - 48, 12, 12
     - ``L``, table set and start state of the three slots, slot ``s`` in the
       ``s``-th field
   * - ``sb_rd_valid``, ``sb_rd_slot``, ``sb_rd_word``, ``sb_rd_ready`` (in),
       ``sb_rd_data_valid`` (in), ``sb_rd_data`` (in)
     - out
     - 2, 4, 22, 2, 2, 256
     - reads of the two replay streams from the sample buffer
   * - ``replay_start``, ``replay_slot``, ``replay_tag``
     - in
     - 1, 2, 8
     - a replay of the slot begins (extrinsic input)
   * - ``replay_end``
     - out
     - 1
     - the last window of the replay has read its last pair
   * - ``prior_entries``, ``prior_full``, ``prior_done``,
       ``prior_length_error``
     - in
     - 11, 1, 1, 1
     - ring entries written, all ``N`` beats received, ``tlast`` accepted, and
       the packet's length error
   * - ``ring_base``, ``ring_rd_en``, ``ring_rd_entry``, ``ring_rd_data`` (in)
     - out
     - 11, 1, 6, 192
     - first ring entry still needed, and reads of the prior ring
   * - ``evt_llr_overflow``, ``evt_llr_overflow_take``
     - out
     - 1, 6
     - a codeword lost beats in the line FIFO or was dropped whole, with the
       ``sector_take`` of its sector
   * - ``evt_replay_done``
     - out
     - 1
     - the last beat of a replay packet was transferred
   * - ``evt_llr_drop``, ``evt_llr_drop_tag``
     - out
     - 1, 8
     - a codeword was dropped whole, with its tag
   * - ``evt_pool_exhausted``, ``evt_pool_tag``
     - out
     - 1, 8
     - a sector found no free table set, or came fewer than 37 cycles after
       the previous one, and was dropped, with its tag

The ``ns_*`` beats are the line beats before the line FIFO, so they are never
dropped and carry no backpressure. The replay stream leaves the reassembler's
replay context through a 16-beat replay FIFO in the line stream's format. The
bank also connects to the sample buffer (slot table, replay reads, table-set
pins) and to the prior ring of the extrinsic input.

Windows
-------

Window ``w`` of a codeword carries the data bits ``512w`` to ``D_w - 1``,
where ``D_w = min(512w + 512, L_e)`` and ``L_e`` is the number of codeword bits
received: ``L``, or ``e + 1`` when the sector aborted with ``e < L - 1``. A
codeword has ``ceil(L_e / 512)`` windows. Window 0 starts at bit 0 from the
known state, and every later window starts with a 64-bit warm-up. Each window
ends with a 64-bit tail, rounded up to an even number of bits.

.. list-table::
   :header-rows: 1

   * - item
     - window 0
     - window ``w`` >= 1
   * - first bit ``P0``
     - 0
     - ``512w - 64``
   * - end ``P1`` (first bit not sent)
     - ``D_0 + 64``, plus 1 if odd
     - ``D_w + 64``, plus 1 if odd
   * - pairs
     - ``(P1 - P0) / 2``, 288 when full
     - ``(P1 - P0) / 2``, 320 when full
   * - start state
     - known, ``fr_desc[35:32]``
     - all states equal
   * - history ``{y[P0-1], y[P0-2]}``
     - ``{y[-1], y[-2]}`` from the head
     - two erased samples

The tail of a window other than the last is the first 64 bits of the next
window's data. The last window takes its tail from the framer's tail bits, so
a codeword whose length is not a multiple of 512 ends with a short window.

Pair ``n`` of window ``w`` holds bits ``p = P0 + 2n`` and ``p + 1``, and the
engine receives

* ``in_first`` on pair 0 and ``in_last`` on the last pair,
* ``in_known`` high and ``in_state = fr_desc[35:32]`` with ``in_first`` of
  window 0, and ``in_known`` low for every other window,
* ``in_history`` as in the table, with ``in_first``,
* ``in_sample = {y'[p+1], y'[p]}``, where ``y'[b] = y[b]`` for ``b <= e`` and
  ``y'[b] = -128`` for ``b > e``,
* ``in_prior = 0``,
* ``in_emit[j] = 1`` exactly when ``512w <= p + j < D_w``,
* ``in_table``, the table set of the sector, sampled with ``in_first``.

The LLR and the decision of codeword bit ``b`` are the engine outputs for
``b`` in window ``floor(b / 512)``. Every codeword bit below ``L_e`` is
therefore emitted by exactly one window.

.. list-table:: Examples
   :header-rows: 1

   * - sector
     - window 0 (bits sent, data)
     - window 1 (bits sent, data)
   * - ``L`` = 1,000, complete
     - 0 to 575, data 0 to 511
     - 448 to 1,063, data 512 to 999
   * - ``L`` = 36,864, abort at ``e`` = 470
     - 0 to 535, data 0 to 470, bits 471 to 535 erased
     - cancelled
   * - ``L`` = 36,864, abort at ``e`` = 520
     - 0 to 575, data 0 to 511, bits 521 to 575 erased
     - 448 to 585, data 512 to 520, bits 521 to 585 erased
   * - ``L`` = 1,000, abort at ``e`` = 1,020
     - 0 to 575, data 0 to 511
     - 448 to 1,063, data 512 to 999, bits 1,021 to 1,063 erased

Aborts
~~~~~~

An abort is signalled by ABORT on the sector's last word. Every open window
then ends at ``e``: bits past ``e`` enter the engine as erased samples, which
add no metric, and at least 64 of them close the window so its soft output
drains as after a normal tail. When ``e < L - 1`` the window that holds bit
``e`` becomes the codeword's last window. A window whose first data bit
``512w`` is past ``e`` holds no data bits and is cancelled. Such a window was
opened on its first warm-up word, so cancelling it releases its input half
and its output reservation. When ``e >= L - 1`` the codeword is complete and
only the tail is cut short. In both cases the last beat of the packet carries
the abort flag.

A sector that the framer drops before bit 0 sends no ``fr_*`` words and gives
no packet.

Window loading and scheduling
-----------------------------

Each engine has an input store of two halves, each holding one window of 160
words of four samples (``wrc_ram_1r1w``, 320 x 32). The loader writes every
``fr_*`` word of a window into its half as it arrives. A window is opened on
the word that holds its bit ``P0`` (the CWS word for window 0) and is written
up to the word that holds ``P1 - 1`` or to the sector's last word. The two
windows that share the 128 overlap bits are open together, and the overlap
words are written into both engines in the same cycle. The two samples before
bit 0 are kept from the last head word as the history of window 0.

A window is committed when the word holding its first data bit has been
written. From then on it holds data and can no longer be cancelled, and its
place in the codeword order is fixed. A later window is ready to start when it
is committed, which leaves its first read 16 words behind the write. Window 0
is read from bit 0, so it is ready once the word of bit 32 has been written,
eight words ahead. Either window is also ready when the sector's last word has
been written. In every case its table set must be derived before it starts.
An engine reads two samples a cycle and its input arrives at up to four
samples a cycle, so the read never overtakes the write once it started eight
words behind.

The scheduler follows four rules.

1. A line-rate window always has an input half to go to, and it starts within
   320 cycles of taking it.
2. A replay window is dispatched only when its samples and priors are fully
   loaded, so an extrinsic stall never stops an engine.
3. Every window reserves its output space in the reassembler before it is
   opened, so output backpressure never stops an engine.
4. An engine that is free and has no line-rate window due takes the next
   replay window, in codeword order.

A line window is placed when it opens. An engine is a line candidate when it
meets all of the following:

* it does not hold the other open line window, because both would be written
  in the same cycle;
* both of its halves are free, or it runs a window and its other half is
  free;
* it holds no replay window that has not started;
* its line output buffer has room for the window's beats (Reassembly).

The window goes to the lowest-numbered candidate whose halves are both free.
If no such candidate exists, it is queued on the running candidate with the
fewest pairs left (the lowest-numbered one on a tie) and starts after that
window's last pair. The halves of an engine run in the order in which they
were placed.

A window starts in the cycle in which the scheduler grants it the table port,
and its first pair enters the engine two cycles later (Table storage). A line
window takes its half three cycles after the ``fr_*`` word of its first
sample, two cycles after its placement. An engine starts its next window in
the cycle of the previous window's last pair when that window is ready. The
engine's ``in_tag`` carries the set index, the erasure flags of the pair, a
mark on the pair that holds the window's last data bit and the context, so
nothing else has to be delayed to match the engine. The table sets are read from one port that is busy for two cycles with
each start (Table storage), so no engine starts a window in the cycle after a
start and at most one engine starts in any other cycle. A queued line window
is granted the port before every other window, and of two queued line windows
the one placed first wins. Otherwise the lowest-numbered engine wins. An
engine that loses waits until the port is free again.

Line window progress
~~~~~~~~~~~~~~~~~~~~

Rule 1 rests on the following figures.

.. list-table::
   :header-rows: 1

   * - item
     - figure
   * - spacing of codeword starts (Sector format)
     - at least 52 cycles
   * - a sector's last window to the next sector's window 0
     - at least 38 cycles
   * - spacing of the due windows of one codeword, at one word a cycle at most
     - 112 cycles from window 0 to window 1, 128 cycles otherwise
   * - pairs of any window, line or replay
     - at most 320
   * - a line window is ready after it opens
     - 16 words, and window 0 waits for its table set until 32 cycles after
       its CWS word
   * - a replay window holds its engine out of placement, from its dispatch
       to its start
     - at most 32 cycles

The framer counts the aligner's 12 flush samples and up to three padding lanes
as received bits (Framer, Positions and bits), so bit 0 of a 1-bit codeword
after an abort can lie 15 bit times after the read gate fell. The next bit 0
follows the 64-bit gate-low gap, the 96-bit preamble and the two 32-bit marks,
224 bit times after the fall. Codeword starts are therefore at least 209 bit
times apart, which is 52 cycles at +0.3 %, and the same holds from the last
word of a sector to the next CWS word when no aligner backlog delays that
word. The last window of an aborted sector opens 16 words before the sector's
last word when it holds a single data bit. At the end of a 36,864-bit codeword
at +0.3 % the aligner backlog of up to 120 entries (Aligner, Ring and timing)
delays the last word by up to 30 cycles but drains before the next sector's
words, so that window opens at least 16 + 52 - 30 = 38 cycles before the next
window 0. The last window of a complete sector opens at least 31 words before
the last word. A cancelled window opens later, but it is released at the last
word and never asks for the port.

A replay window is ready once its stream holds its first two words, a few
cycles after its dispatch (Sample buffer, Port arbitration). It then waits for
the port only while other engines start, and each of the other three starts
at most once in that time because a window reads at least 33 pairs. The bound
of 32 cycles is kept below the 38 cycles between any two due line windows,
which the Candidates step needs.

Start. A queued window was placed while the window ahead of it was running,
so that window's last pair comes at most 319 cycles after the placement. The
queued window asks for the port in that cycle, or once it is ready if that
comes later, at most 32 cycles after its opening. It waits one more cycle when
the port was granted in the cycle before, and otherwise only for an older
queued window. An older queued window was placed at least 38 cycles earlier,
so the window ahead of it ended at least 38 cycles before this window's limit,
and it is granted within two cycles of asking. Every queued line window
therefore starts within 320 cycles of its placement and so within 318 cycles
of taking its half, and a window placed on an idle engine starts a few cycles
after it is ready.

Candidates. Between two placements only a replay dispatch can take a candidate
away. A window that reads its last pair leaves its engine idle or running its
queued window with the other half free, a replay window that starts leaves its
engine running with its other half free, a loading window only ends, and
reservations only shrink. A replay window is never dispatched in the cycle in
which a line window is placed, and it is dispatched only while an engine other
than the chosen one is a candidate for a full window. The engine kept by the
last dispatch before a placement is therefore still a candidate at that
placement, so a due window finds a candidate if a replay window was
dispatched since the window due before it. Otherwise no engine holds a replay
window that has not started, because such a window starts within 32 cycles of
its dispatch and the window due before came at least 38 cycles earlier.

Halves. A queued window starts within 320 cycles, so an engine that holds a
queued window at a due time got it from a window due in the 320 cycles before.
For window ``w`` >= 3 of a codeword these are windows ``w - 1`` and
``w - 2``, and window ``w - 1`` is also the open window that excludes its
engine, so at most two engines are excluded. For window 2 the last window of
the sector before can add a third. In both cases one engine is left that is
neither excluded nor without a free half, and it is a candidate when its
buffer has room.

After another sector the count does not hold, because windows are due every
52 cycles after short reads. Let ``N`` be the last window of another sector
due before, at ``t``. If ``N`` was placed on an idle engine, it runs by the
next due time, which is more than 32 cycles later, and nothing else was placed
on its engine. If ``N`` was queued behind a window that ends before the next
due time, ``N`` runs by then in the same way. Otherwise ``N`` went behind the
running window that ends first, so every other engine that ran a window
without a queued one at ``t`` still runs it at the next due time. In each case
an engine runs a window with its other half free, or is idle, and it is a
candidate when its buffer has room. A due window after another sector
therefore finds no half only if the three engines other than the one ``N``
went to held queued windows at ``t`` that still wait, and the same holds for
window 1 with the engine of window 0 excluded. The count does not exclude that
case, which needs three queued windows that still wait at least 104, 156 and
208 cycles after their placement.

Room. A line buffer holds 256 beats, two full windows. A window reserves the
beats that its data bits take according to ``L`` when it opens, at most 128.
When the sector's last word shows an abort, each open window returns the beats
it will not write, and a cancelled window returns all of them. Each beat is
returned when the reassembler drains it. A short or aborted read then holds
only its own beats while it waits to be drained in codeword order, and the
windows of short reads behind a late window do not fill the buffers. The count
does not bound the room when full windows wait to be drained behind a late
one.

The two cases that the count leaves open rest on the placement behind the
window that ends first, and the checkers of rule 1 assert the result in every
test (Checkers).

Replay windows
--------------

A replay runs the windows of a buffered sector of ``L`` bits with the priors
of its extrinsic packet. Its windows are those of a complete sector of the
same length (Windows), and pair ``n`` of window ``w`` is sent to the engine as
for a line window, except for the following inputs:

* ``in_sample`` holds the samples of the slot, which contain every bit up to
  ``L + 63``,
* ``in_prior`` holds the priors of bits ``p`` and ``p + 1`` as the interface
  specification defines them (Extrinsic stream), zero for ``p >= L``,
* ``in_state`` and ``in_history`` of window 0 are the slot's start state and
  the samples of bits -1 and -2 from the slot's head word,
* ``in_table`` is the table set kept with the slot.

A replay with all priors zero therefore gives the line pass's a posteriori
values bit for bit, and in general the replay LLR is the engine's extrinsic
output.

Windows of a replay are dispatched one at a time, in codeword order. Window
``w`` is dispatched in the first cycle in which all of the following hold:

1. window ``w - 1`` has been dispatched,
2. its priors are loaded: the extrinsic input has written every ring entry up
   to the one holding bit ``P1 - 1``, or the packet's ``tlast`` has been
   accepted, and for the last window the ``tlast`` has been accepted,
3. fewer than two replay windows are being read,
4. an engine has both halves free, runs no window, holds no open line window
   and holds fewer than two reserved replay windows. The highest-numbered such
   engine is taken,
5. another engine than the chosen one is a line candidate with room for a
   full window (Window loading and scheduling),
6. no line window is due to be placed in that cycle.

On dispatch the window reserves its output space in the engine's replay
buffer, enters the replay order queue and opens a half of the engine. A replay
stream then reads the window's words from the sample buffer and its priors
from the ring, and the window is ready once the stream holds its first two
words. It then starts like any other window. The stream keeps two words
ahead of the engine, so a replay window never waits for data once it runs.
Line windows are never placed on an engine that holds a replay window that has
not started, and they can queue behind a running one as behind a line window.
The replay's lock on its slot is released when its last window has read its
last pair, which also ends the loading of the replay.

Prior ring
~~~~~~~~~~

``wrc_ext_in`` writes the priors of the loading replay into a
``wrc_ram_1r1w`` of 64 entries of 192 bits. Entry ``k`` holds the 6-bit
priors of bits ``32 k`` to ``32 k + 31``, bit ``32 k + i`` in bits
``6 i + 5 : 6 i``, and sits at address ``k mod 64``. Beats are gathered eight
to an entry, and an entry is written when its eighth beat, beat ``N - 1`` or
the ``tlast`` beat is accepted, with the lanes of beats not received set to
zero. ``prior_entries`` counts the entries written. The bank reads entry
``j - 1`` with sample word ``j``, and a replay stream sets a prior to zero when
its entry is not below ``prior_entries`` or its bit is not below ``L``.
``ring_base`` is the first entry of the oldest replay window that has not read
its last pair, or of the next window to dispatch, and the extrinsic input
writes entry ``k`` only while ``k < ring_base + 64``.

Replay time
~~~~~~~~~~~

In the reference format (codewords of 36,864 bits, a sector time of 9,288
cycles) the line pass keeps on average 2.48 engines busy, which leaves 1.52
engines of 320 cycles a window for a replay's 72 windows, about 15,160
cycles. Each window adds a few cycles between engines (the dispatch, two
sample words and the table port), the first window waits for 144 beats of
priors, and the last window takes the engine's 37 cycles and the output path.
The one-iteration replay time, from the acceptance of the packet's first beat
to the transfer of the replay packet's last beat with a decoder and consumers
that never stall, is therefore expected at about 15,800 cycles, against the
requirement of 16,718 (1.8 sector times). Two replay windows can run at once,
so the spare capacity is used whenever the line pass leaves two engines idle.

Table pool
----------

Every sector gets its own table set when its SOS word reaches the bank. The
zone is taken from the SOS word's ZONE field, the noise-predictor fields of
that zone are latched from ``zone_np_*`` and the target from ``fr_desc``. The
one ``wrc_sova_tables`` derives a set in 37 cycles, and the set is written
into the pool's storage in the cycle of ``done`` and the cycle after. Windows
carry the index of their set, and the set reaches the engine with the
window's first pair.

Cycles below are counted from the cycle ``s`` in which a kept sector's SOS
word is on ``fr_*`` (``fr_valid`` high with SOS set).

.. list-table::
   :header-rows: 1

   * - cycle
     - pool
   * - ``s + 1``
     - the window loader keeps the sector if ``alloc_ok`` is high
   * - ``s + 2``
     - the set is taken and its derivation starts (``take_valid``), with the
       ``zone_np_*`` fields of this cycle
   * - ``s + 38``
     - last cycle of ``busy`` (``ending``), ``alloc_ok`` can be high again
   * - ``s + 39``
     - ``done``, low half written, the next sector's set can be taken
   * - ``s + 40``
     - high half written, the set is ready

The next sector is therefore kept when its SOS word is on ``fr_*`` at least
37 cycles after the SOS word of the previous kept sector and a set is free.
A sector dropped by the pool starts no derivation, so the spacing is counted
from the last sector that was kept. The sector format keeps codeword starts
at least 52 cycles apart (Line window progress). The boundary is checked at
the top level by ``make test-top_pool_spacing_37`` (both sectors kept) and
``make test-top_pool_spacing_36`` (the second dropped).

At the shortest spacing the next set is taken in cycle ``s + 39``, while the
previous set is still being written. The set index of a take reaches the
write address one cycle after the take, so the high half in ``s + 40`` still
goes to the previous set. The derived data is not changed before the new
derivation writes its first branch, five cycles after the take.

A set is freed once its sector's last word has arrived, the last line window
that uses it has left the engine (``out_last``) and no slot pins it. The pool holds 16 sets,
enough for the following worst case.

* Up to three sets are pinned by the slots of the sample buffer, and one of
  them belongs to the newest line sector, so the slots add at most two.
* A window of ``n`` pairs receives at least ``2n - 66`` bits after its first
  sample, so it opens at least ``floor((2n - 66) / 4)`` words before its
  sector's last word. It takes its half three cycles after that word, starts
  within 320 cycles of taking it (rule 1), reads its last pair ``n`` cycles
  after its start and leaves the engine 40 cycles later, at most
  ``363 + n - floor((2n - 66) / 4)`` cycles after the last word.
* The last window of a complete sector opens at least 159 words before the last
  word when it holds 320 pairs, so its set is free at most 524 cycles after the
  last word. The last window of an aborted sector opens at least 143 words
  before when it holds 320 pairs and 16 words before when it holds 65, and
  window 0 of a short read holds at most 288 pairs. The latest case is a full
  last window of an aborted sector, free at most 540 cycles after the last
  word. A full window ahead of the last window opens at least 144 words
  before the last word and is free by then too.
* The next sector's SOS word follows the last word, and SOS words are at least
  52 cycles apart as codeword starts are. A sector takes its set two cycles
  after its SOS word, so at most 11 more sectors take a set in those 540
  cycles, 12 line sectors hold sets at once, and 14 sets are in use at most.

Sets are not shared between sectors of the same zone. Software can commit a
new zone bank at every sector start and write-back changes it after every
complete sector, so sharing would lower the typical use but not the bound.

Table storage
~~~~~~~~~~~~~

The sets are kept in a ``wrc_ram_1r1w`` of 32 words of 576 bits, which maps to
13 fakeregfile_32x46 macros. Word ``2k`` holds bits ``575 : 0`` of set ``k``
(the eight pattern fields and the levels of branches 0 to 7) and word
``2k + 1`` holds bits ``1151 : 576``. Cycles are counted from the cycle ``g``
in which the scheduler grants an engine its window start.

.. list-table::
   :header-rows: 1

   * - cycle
     - write port
     - read port
     - engine
   * - ``done`` of the derivation
     - low half of the new set
     -
     -
   * - ``done + 1``
     - high half, the set is ready from this cycle
     -
     -
   * - ``g``
     -
     - low half of the granted window's set
     -
   * - ``g + 1``
     -
     - high half, the low half is registered
     - ``in_first`` pair is read from the input store
   * - ``g + 2``
     -
     -
     - ``in_first`` with ``in_table``, the high half from the RAM and the low
       half from its register

A window is granted only when its set is ready, and a set is ready from the
cycle after ``done``. Each half is therefore read at least one cycle after it
was written, and both halves are out of the RAM in the cycle in which the
engine samples ``in_table``.
Because the high half takes the read port in cycle ``g + 1``, every set is
reported not ready in that cycle, and no window is granted in it. Both reads
happen within the two cycles that the start already takes between the grant
and the first pair, so the first pair of a window enters the engine at the
same time as with a single-word read, and the latencies below hold. A start
waits one cycle longer only when another engine was granted in the cycle
before.

A set is read in no more than two words because the start of a window is known
only in its grant cycle, which for a queued window is the cycle of the
previous window's last pair. A deeper RAM (three fakeregfile_128x64 need six or
more words a set) would have to read the set before the grant, which takes a
copy of the next set in every engine.

A sector is dropped if no set is free when its SOS word reaches the loader,
or if its SOS word is on ``fr_*`` 36 cycles or fewer after the SOS word of
the previous kept sector. It opens no windows and gives no packet, and
``evt_pool_exhausted`` pulses with the sector's tag on ``evt_pool_tag``
(POOL_EXHAUSTED in IRQ_RAW, the tag in DROP_TAGS.POOL_TAG). A stream that
keeps the sector format cannot cause this. A checker assertion flags a pool
with every set in use.

Reassembly
----------

Each engine writes its LLRs, decisions and erasure flags in beats of four bits
into its own buffer of 256 beats for each context (line and replay), which
holds two full windows. The reassembler keeps the order of committed windows
for each context in an order queue of 16 windows and drains the buffers in
that order, one beat a cycle. The line context is never stalled. The replay
context follows its stream's backpressure, which only holds replay dispatch
because every window has its buffer space reserved before it is placed. Line
space is reserved in beats (Window loading and scheduling), and replay space
in windows, two for each engine.

A line window stays in its order queue from its commit until its last beat is
drained. The window at the head took its half three cycles after its first
word, started within 320 cycles of that and read at most 320 pairs, and its
last beat leaves the reassembler about 45 cycles after its last pair, so it
leaves the queue within about 690 cycles of its first word. Every window
behind it committed later. Window 0 commits on its CWS word, which comes at
least nine cycles after the last word of the sector before, and codeword
starts are at least 52 cycles apart (Line window progress), while the windows
of one codeword commit at least 112 cycles apart. A later window at the head
commits 16 words after its first word. At most 13 more windows therefore
commit while the head waits, and at most 14 are in the queue at once.

A beat is written when both of its pairs have come out of the engine, or when
the window's last data bit is in its first pair. The window's flags (last
window of the codeword, abort) are taken when its last pair is read, which is
before its last data bit leaves the engine because the 32 tail pairs are
fewer than the engine's 37 cycles. Every bit position of a codeword is
therefore emitted exactly once and in order, and the ``ns_*`` output carries
the decisions of the same beats. Replay windows are drained in the same way
from their own buffers and order queue, and on the last beat of a replay the
length-error flag of its packet takes the place of the abort flag.

Line LLR stream
---------------

A packet carries one codeword, ``ceil(L_e / 4)`` beats when nothing was
dropped. Beat ``k`` holds bits ``4k`` to ``4k + 3``.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``tdata[8i+7:8i]``
     - LLR of bit ``4k + i``, sign-extended from 6 bits, zero in lanes that
       hold no codeword bit
   * - ``tkeep``
     - ``4'b1111``, except on the last beat, where lane ``i`` is set when
       ``4k + i < L_e``
   * - ``tlast``
     - last beat of the packet
   * - ``tuser[7:0]``
     - sector tag (``fr_sb`` TAG), on every beat
   * - ``tuser[11:8]``
     - lane ``i`` set when ``y[4k + i]`` is -128 and the lane holds a bit
   * - ``tuser[12]``
     - last beat only, the sector aborted
   * - ``tuser[13]``
     - last beat only, beats of this codeword were dropped
   * - ``tuser[15:14]``
     - zero

Line FIFO and overflow
~~~~~~~~~~~~~~~~~~~~~~

The line FIFO holds 1,024 beats in ``wrc_ram_1r1w``. Its occupancy ``N``
counts every beat written and not yet transferred on ``m_axis_llr``,
including the beat on the port. A beat is tested against ``N`` at the start
of its cycle, so a transfer in the same cycle frees its entry only for the
next one.

* The first beat of a codeword is written if ``N < 1,023``, or ``N < 1,024``
  when it is also the last beat. Otherwise the codeword is dropped whole: none
  of its beats is written, ``evt_llr_overflow`` and ``evt_llr_drop`` pulse,
  and ``evt_llr_drop_tag`` holds its tag.
* A later data beat is written if ``N < 1,023`` and no beat of the codeword
  was dropped before. Otherwise it is dropped, and the first such drop pulses
  ``evt_llr_overflow``.
* The closing beat of a codeword whose first beat was written is always
  written, because a data beat keeps one entry free. It carries ``tlast`` and,
  if any beat was dropped, the overflow flag.

The window loader keeps ``sector_take`` from the sector's SOS word and passes
it with the tag of every line window through the reassembler's order queue,
so each line beat reaches the FIFO with the take of its sector, and
``evt_llr_overflow_take`` names the sector whose codeword lost beats or was
dropped. The sample buffer marks that slot (Sample buffer, Slot table).

Every packet on ``m_axis_llr`` is therefore one codeword with one tag, and
overflow is never silent: the packet is flagged or its tag is reported.
``wrc_regs`` keeps the events as sticky status. ``m_axis_llr_tvalid`` never
falls without a transfer, and the beat is stable while it is stalled.

Latency
-------

The figures are cycles from the cycle in which the ``fr_*`` word that holds a
bit is presented to the cycle in which the beat that holds the bit is first
presented on ``m_axis_llr``, with a ready sink and an empty line FIFO.

.. list-table::
   :header-rows: 1

   * - step
     - window 0
     - later windows
   * - first pair entering the engine
     - 42 after the SOS word, set derivation included
     - 21 after the first warm-up word
   * - window fill, from the bit's word to its pair entering the engine
     - at most 162
     - at most 165
   * - wait for an engine, replay traffic only
     - at most 320
     - at most 320
   * - engine, ``in_*`` to ``out_*``
     - 37
     - 37
   * - reassembly and line FIFO
     - 7
     - 7
   * - total, line traffic alone
     - at most 206
     - at most 209
   * - total, with replay traffic
     - at most 526
     - at most 529

Count the words of a later window from its first warm-up word, so that word
``m`` holds window bits ``4m`` to ``4m + 3`` and the data are in words 16 to
143. When no word of the window was late, the beat of word ``m`` is presented
``66 + 2m`` cycles after the first warm-up word, which is ``66 + m`` cycles
after word ``m`` itself, at most 209. In window 0 the beat of bits ``4m`` to
``4m + 3`` comes ``79 + m`` cycles after the word of bit ``4m + 3``, at most
206. A window whose start waits for the table port (Table storage) adds that
wait.

The units ahead of the bank state their own latencies in their chapters. The
ADC-to-LLR latency stays within the 700 cycles of the requirements, also with
replay traffic, as long as they add less than 171 cycles together.

Events
------

.. list-table::
   :header-rows: 1

   * - event
     - pulses
   * - ``evt_llr_overflow``
     - once for each codeword that loses beats in the line FIFO
   * - ``evt_llr_drop``
     - once for each codeword dropped whole, with ``evt_llr_drop_tag``
   * - ``evt_pool_exhausted``
     - once for each sector dropped for want of a table set, with
       ``evt_pool_tag``

Reset
-----

``rst_n`` clears every window, the order queues, the buffers, the table pool,
the replay streams and both FIFOs. A replay that was loading is lost, and no
replay window starts after the release until a new packet is taken. A sector in progress at the reset is not completed: beats
already transferred stay without ``tlast`` and the rest is discarded. While
``rst_n`` is low ``m_axis_llr_tvalid`` and ``m_axis_rllr_tvalid`` are low.
The first ``fr_*`` word after the reset is taken as a sector start only if it
carries SOS, and the first beat can be transferred in the first cycle after
the release.

Configuration fields
--------------------

The bank has no configuration fields of its own. It reads ``np_p1``,
``np_p2`` and ``np_var`` of the zone banks, which the NP-SOVA engine chapter
lists.

Checkers
--------

Bound checkers assert the AXI4-Stream rules on ``m_axis_llr`` and
``m_axis_rllr`` (``tvalid``
holds until the transfer and the beat is stable while stalled), that no FIFO,
buffer or order queue is written when full, that the closing beat of an
admitted codeword is always written, that every line and replay packet counts its
bits from 0 upwards without a gap or repeat and ends at ``L_e`` or ``L``, that
every window has reserved its output space before it opens, that no replay
window is dispatched before its priors are loaded or out of codeword order, that
a replay stream holds every pair its engine reads, that an engine
never reads a word that has not been written, that every engine receives a
pair on every cycle of an open window, that every line window finds a half and
starts within 320 cycles of taking it, that at most one window starts
in a cycle, that no line buffer has more than its 256 beats reserved and no
replay buffer more than two windows, that a line window is queued only when no
engine is free and then behind the running window that ends first, that a
queued line window asking for the table port is granted before any other
window, that a replay window is dispatched only while another engine stays a
line candidate and starts within 32 cycles of its dispatch, and that the
table pool never has every set in use. For the table storage they assert that
a window is granted only on a set in use whose derivation has finished, that
the high half is read in the cycle after the grant, from the granted set and
with no grant in that cycle, that no half is read in the cycle in which it is
written, and that the high half is written from the same finished derivation
as the low half.

Verification
------------

The bank tests drive the ``fr_*`` stream and the zone fields from a C
testbench (``dv/sova/bank_tb.c``) and compare every LLR beat and every
decision beat with the detector model (``dv/model/detector_model.c``), which
runs each window on a fresh engine model with the table set derived from the
zone's fields at the sector's SOS word.

.. list-table::
   :header-rows: 1

   * - make target
     - what it checks
   * - ``test-det_bank_stream``
     - The chapter's example lengths and aborts, then random lengths and
       aborts, with a ready sink (latency against the figure above), a sink
       ready 85 % of the time, and zone fields that change every 131 cycles.
   * - ``test-det_bank_corners``
     - 40 sectors whose zone fields are each at a limit of the register or
       drawn over its whole range (``p1`` and ``p2`` from -512 to 511, ``v``
       from 0 to 127, ``g1`` and ``g2`` from -128 to 127), changed every 131
       cycles, with a sink ready 90 % of the time.
   * - ``test-det_bank_spacing``
     - 120 short aborted sectors at the shortest spacing of codeword starts.
   * - ``test-det_bank_overflow``
     - A sink stalled for 9,000 cycles and a sink ready 35 % of the time:
       flagged and dropped codewords and their events.

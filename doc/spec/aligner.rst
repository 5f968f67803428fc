Aligner
=======

``wrc_aligner`` packs the 3, 4 or 5 equalized samples of each ``eq_*`` word,
with their tentative decisions, into 4-sample ``al_*`` words for the framer.
It keeps the samples of a sector from the end of the skip to the end of the
flush in an elastic ring and emits a word whenever the ring holds a complete
one. A 3-sample group leaves a bubble downstream, and a 5-sample group grows
the backlog, which drains while input is discarded between sectors. No loop
takes its error behind the aligner, so the backlog only delays the framer and
the detectors. An ``eq_*`` word is called a group below.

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
     - 1, 1
     - clock and synchronous active-low reset
   * - ``eq_valid``
     - in
     - 1
     - a group is present
   * - ``eq_count``
     - in
     - 3
     - samples in the group, 3, 4 or 5, in lanes 0 up
   * - ``eq_data``
     - in
     - 40
     - lane ``i`` in bits ``8i+7:8i``, lane 0 the earliest, -128 for an
       erased sample
   * - ``eq_dec``
     - in
     - 5
     - tentative decision of each lane
   * - ``eq_sb``
     - in
     - 22
     - sideband word of the group
   * - ``eq_desc``
     - in
     - 36
     - sector descriptor of the group
   * - ``al_valid``, ``al_data``, ``al_dec``, ``al_sb``, ``al_desc``
     - out
     - 1, 32, 4, 22, 36
     - packed word, lane ``i`` in ``al_data[8i+7:8i]`` with its decision in
       ``al_dec[i]``
   * - ``cfg_al_skip``
     - in
     - 8
     - skip length in samples, see `Configuration fields`_
   * - ``evt_overflow``
     - out
     - 1
     - one-cycle event, see `Status events`_

Sector samples
--------------

The aligner acts only on groups with ``eq_valid`` high, and only the first
``eq_count`` lanes of a group hold samples. The samples of a sector are
numbered from 0 at lane 0 of its SOS group and on through every later group.
The aligner is in one of three states for each group.

.. list-table::
   :header-rows: 1

   * - state
     - entered
     - samples taken
   * - idle
     - reset, end of a flush, a sector without accepted samples
     - none
   * - active
     - SOS group
     - those numbered ``K`` and above
   * - flush
     - EOS group of a sector that has accepted samples
     - the first 12 from lane 0 of the EOS group on

``K`` is ``max(cfg_al_skip, 5)``. It is never below 5, so the SOS group is
always discarded and a group never holds samples of two sectors. Preamble
acquisition in the timing unit runs on while the aligner skips.

Each group is handled by the first rule that applies.

#. SOS group: if the aligner is in flush (or, outside the stream contract, in
   active), the old sector is closed with padding alone. The new sector starts
   in active, with its SEQ, ZONE and TAG taken from the group's sideband.
#. EOS group in active: let ``n`` be the number of sector samples before this
   group. If ``n <= K``, no sample has been accepted, and the sector is
   closed with one word of four erased lanes that carries both SOS and EOS.
   The state becomes idle. Otherwise the state becomes flush, and the
   group's samples are the first of the 12-sample flush.
#. Group in flush: the first ``min(eq_count, r)`` samples are accepted, where
   ``r`` is the number of flush samples still due. When the flush is
   complete, the sector is closed and the state becomes idle.
#. Group in active: its samples numbered ``K`` and above are accepted.
#. Any other group is discarded.

The accepted samples of a group are always consecutive lanes. They are
written to the ring in order, each with its decision.

The flush of 12 samples covers the eight samples of the equalizer's
look-ahead, which leave in and after the EOS group, plus four. The tentative
detector makes every decision in the cycle of its sample, so it adds no
depth.

Closing a sector
----------------

A sector is closed by a write that holds its last accepted samples, if any,
followed by ``p`` padding entries (data -128, decision 0). With ``w`` the number
of entries of the sector in the ring after the accepted samples, ``p`` is
``(4 - w mod 4) mod 4``. When that is 0 and the closing write holds no
samples (a sector without accepted samples, or a flush ended by the next SOS
on a word boundary), ``p`` is 4 instead, so that a word is left to carry EOS.
Every sector therefore fills whole words and starts at a word boundary of the
ring, and at least one word leaves for every sector.

The word that holds the first entry of a sector carries SOS, and the word
that holds its last entry carries EOS. All words carry the SEQ, ZONE and TAG of
their sector. The other sideband bits are zero. ``al_desc`` carries, on every
word of a sector, bits 15:0 of the ``eq_desc`` of the sector's SOS group (the
other bits are zero), and it is zero on
words of a sector whose SOS group was not seen after reset.

When a sector is closed at a flush end, the sector has received
``n - K + 12`` samples (``n`` counted as above) unless samples were dropped.
The last word holds the remainder and erased padding, so the framer and
every later stage drain without waiting for the next sector. If the next SOS
group arrives before the flush is complete, which takes a read gate low for
fewer than three cycles, the flush ends early and the sector is closed in the
SOS group's cycle.

Ring and timing
---------------

The ring holds ``CAP`` entries (256, a parameter that must be a power of two
of at least 128). Let ``O(t)`` be the entries written before cycle ``t`` minus
four times the words read before cycle ``t``. For a group on the ``eq_*``
inputs in cycle ``t``:

* its write happens in cycle ``t + 2``,
* in every cycle ``t'`` with ``O(t') >= 4`` the oldest word is read, and it is
  on the ``al_*`` outputs in cycle ``t' + 1``.

The shortest delay from a group to the word that completes with it is
therefore four cycles. Words leave in the order they were written, at most one
a cycle, and ``al_valid`` is low in every other cycle.

In the reference format at +0.3% frequency offset the backlog peaks near 120
entries at the end of a 36,864-bit codeword, well inside the ring.

Overflow
--------

A write that does not close a sector (``n`` accepted samples, ``n`` from 1 to
5) happens in cycle ``t`` only when ``O(t) + n <= CAP - 8``. Otherwise all
``n`` samples of that group are dropped, the sector continues with the next
group, and ``evt_overflow`` pulses in cycle ``t + 1``. Eight entries stay free
for the closing writes, which are never dropped, so the markers of a sector
and of the next sector are never lost. When the first writes of a sector are
dropped, its SOS moves to the word of its first written entry, which can be
the closing write. Dropped samples are not replaced, so the sector becomes
shorter.

Configuration fields
--------------------

.. list-table::
   :header-rows: 1

   * - field
     - width
     - signed
     - scope
     - reset
     - written back
     - meaning
   * - ``al_skip``
     - 8
     - no
     - global
     - 64
     - no
     - sector samples discarded from the SOS group (values below 5 act as 5)

The skip is read in the cycle after a group is on the ``eq_*`` inputs and
should only be changed while the read gate is low. The flush length of 12
samples and the ring size are fixed.

Status events
-------------

.. list-table::
   :header-rows: 1

   * - event
     - pulse
   * - ``evt_overflow``
     - for one cycle after each dropped group

Reset
-----

Reset empties the ring, sets the state to idle and clears ``al_valid``,
``al_sb`` and ``evt_overflow``. A sector in progress is lost without an EOS, and the first
group accepted after the release is the one on the inputs in the first cycle
with ``rst_n`` high. Outside reset nothing freezes the aligner.

Checks
------

The bound checker asserts that ``eq_count`` is 3, 4 or 5 on every valid
group, that on both streams every SOS is followed by exactly one EOS before the
next SOS, that ``O`` never exceeds ``CAP``, and that a group is dropped only
when the ring is within 13 entries of full. It also runs an ideal queue that
takes the offered entries and drains four a cycle. The ring may trail that
queue by at most seven entries, and a drop is allowed only when the queue holds
at least ``CAP - 20`` entries, so a format whose backlog stays below that
bound (the reference format at plus or minus 0.3%) never overflows.

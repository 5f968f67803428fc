Framer
======

``wrc_framer`` finds the sync mark of each sector in the tentative decisions of
the ``al_*`` stream, realigns the equalized samples so that codeword bit 0 sits
in lane 0, and sends each found sector on ``fr_*`` as head, codeword and tail
words. It reports the outcome of every sector on ``res_*``. It never stalls
its input, and the ``fr_*`` stream has no backpressure.

Positions and bits
------------------

Positions are numbered inside a sector on the aligner's output: lane ``i``
of the ``w``-th ``al_*`` word of the sector (``w`` = 0 for the SOS word) is
position ``p = 4w + i``, and ``d[p]`` is its decision (``al_dec``). The EOS word
is the last word of a sector, so lane 3 of the EOS word is the last received
position ``P``. Words that arrive after EOS and before the next SOS are
ignored.

Once the codeword start ``c0`` is known, bit ``b`` of the sector is the sample
at position ``c0 + b``. Bits -32 to -1 are the head (the samples of the
alternate mark), bits 0 to ``L - 1`` are the codeword and bits ``L`` to
``L + 63`` are the tail (the postamble). ``L`` is the codeword length in use:
``cfg_codeword_length`` limited to the range 512 to 36,864, so a smaller
programmed value runs as 512 and a larger one as 36,864.

Sync search
-----------

A mark is a 32-bit register. Bit 31 is the first bit on the medium and bit 0
the last. The mark ending at position ``p`` is compared with the decisions
``d[p-31]`` to ``d[p]``, mark bit ``j`` with ``d[p-j]``, and its distance
``D(p)`` is the number of positions that differ. The primary mark hits at
``p`` when ``D_primary(p) <= cfg_primary_threshold`` and the alternate mark
when ``D_alternate(p) <= cfg_alternate_threshold``. A distance exactly at the
threshold is a hit.

Every setting of the framer is sampled in the cycle the sector's SOS word
arrives on ``al_*`` and holds for the whole sector, so the settings can be
changed between sectors without a gap in the stream.

The search window covers the end positions ``p`` from 31 to ``W - 1``, where
``W`` is ``cfg_search_window`` (a value below 32 runs as 32). An erased
sample decides 0 and takes part in the comparison like any other decision. Four end positions are tested per
word, in position order:

1. The first end position ``p`` at which either mark hits is taken.
2. If both hit at that position, the primary wins.
3. A primary hit gives ``c0 = p + 33`` (the codeword starts after the
   alternate mark). An alternate hit gives ``c0 = p + 1``.
4. A hit in the word that holds position ``W - 1`` counts when its ``p`` is
   at most ``W - 1``. Later positions of that word are outside the window.
5. If no position up to ``W - 1`` hits, the sector is a sync miss. This is
   also the outcome when the word that holds ``W - 1`` is the EOS word.
6. If EOS arrives before the window closes and before a hit, or after a hit
   but before position ``c0``, the read gate fell before bit 0.

Once a hit is taken the search stops for the rest of the sector. A primary
hit at ``p`` and an alternate hit 32 positions later are therefore never both
used, and an alternate match earlier than the first primary hit wins.

Outcome
-------

.. list-table::
   :header-rows: 1

   * - case
     - ``res_code``
     - event
     - ``fr_*`` words
   * - hit, and position ``c0 + L + 63`` received
     - 0
     - none
     - head, codeword and tail
   * - no hit in the window
     - 1
     - ``evt_sync_miss``
     - none
   * - hit, ``c0 <= P < c0 + L + 63``
     - 2
     - ``evt_abort``
     - head and every received bit up to ``P``
   * - EOS before a hit, or hit with ``P < c0``
     - 3
     - ``evt_abort_early``
     - none

``evt_alternate`` pulses when an alternate hit is taken, whatever the later
outcome, three cycles after the ``al_*`` word that holds the hit position.

Output words
------------

The ``k``-th ``fr_*`` word of a sector (``k`` = 0 first) holds bits
``4k - 32`` to ``4k - 29``, bit ``4k - 32 + i`` in lane ``i``. The last bit
sent is ``e = L + 63``, or ``e = P - c0`` when the sector aborted. A bit up to
``e`` carries its ``al_data`` value unchanged (-128 for an erased sample).
Lanes past ``e`` in the last word carry -128. The sector therefore has
``9 + floor(e / 4)`` words, and its sideband is set as follows.

.. list-table::
   :header-rows: 1

   * - field
     - set on
   * - SOS
     - word 0
   * - HEAD
     - words 0 to 7
   * - CWS
     - word 8
   * - CWE
     - the word holding bit ``L - 1``, or the last word when the sector
       aborted with ``e < L - 1``
   * - LAST
     - with CWE, the lane of bit ``L - 1``, or of bit ``e`` on an abort with
       ``e < L - 1``; zero on other words
   * - TAIL
     - every word whose lane 0 holds a bit of ``L`` or above
   * - ABORT
     - the last word, when the sector aborted
   * - EOS
     - the last word
   * - SEQ, ZONE, TAG
     - every word, copied from the sector's ``al_sb``

If the codeword was complete when the gate fell (``e >= L - 1``), CWE stays
on the word of bit ``L - 1`` with its normal LAST, and ABORT goes with EOS on
the last word. That word can be the CWE word itself.

``fr_desc`` carries the same value on every word of the sector.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - ``g1``, from ``al_desc`` of the sector's SOS word
   * - 15:8
     - ``g2``, from the same word
   * - 31:16
     - ``L``, the codeword length in use
   * - 35:32
     - start state, ``cfg_alternate_mark[3:0]`` (bit 32 is the last mark bit)

Results
-------

Every sector that reaches the framer gives exactly one result, with
``res_valid`` high for one cycle, ``res_seq`` the sector's SEQ and
``res_code`` as in the outcome table. The result and its event leave three
cycles after the ``al_*`` word that decides it: the word holding ``c0 + L +
63`` for code 0, the word holding ``W - 1`` for code 1, and the EOS word for
codes 2 and 3. Results therefore leave in sector order.

Latency and ordering
--------------------

An ``fr_*`` word is complete once the ``al_*`` word holding its highest bit
up to ``e`` has arrived. The eight head words also wait for the word holding
bit 0, because a sector is sent only when bit 0 was received. A word
that became complete with the ``al_*`` word of cycle ``t`` leaves in cycle
``t + 4``, or in the cycle after the previous ``fr_*`` word if that is later.
All words of one sector leave before any word of the next. The framer keeps
the last nine ``al_*`` words. The first word of a sector is read eight words
behind the input, and the output never falls further behind, because the
previous sector has sent its last word by the time the next sector's bit 0
arrives.

Reset
-----

``rst_n`` clears the search, the sector records and the output. A sector in
progress at the reset gives no result and no further words. The first ``al_*``
word after the reset is taken as a sector start only if it carries SOS.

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
   * - ``al_valid``, ``al_data``, ``al_dec``, ``al_sb``, ``al_desc``
     - in
     - 1, 32, 4, 22, 36
     - aligner stream, equalized samples and tentative decisions
   * - ``fr_valid``
     - out
     - 1
     - output word valid
   * - ``fr_data``
     - out
     - 32
     - four realigned samples, lane ``i`` in bits ``8i+7:8i``
   * - ``fr_sb``
     - out
     - 22
     - sideband word
   * - ``fr_desc``
     - out
     - 36
     - sector descriptor
   * - ``res_valid``
     - out
     - 1
     - sector result valid, one cycle
   * - ``res_seq``
     - out
     - 3
     - SEQ of the sector
   * - ``res_code``
     - out
     - 2
     - outcome code
   * - ``evt_sync_miss``, ``evt_abort``, ``evt_abort_early``,
       ``evt_alternate``
     - out
     - 1 each
     - one-cycle status events

Configuration fields
--------------------

.. list-table::
   :header-rows: 1

   * - name
     - width
     - signedness
     - scope
     - reset value
     - written back
   * - ``primary_mark``
     - 32
     - unsigned
     - global
     - ``32'hA3C5_9E0F``
     - no
   * - ``alternate_mark``
     - 32
     - unsigned
     - global
     - ``32'h4D2B_F1C6``
     - no
   * - ``primary_threshold``
     - 6
     - unsigned
     - global
     - 3
     - no
   * - ``alternate_threshold``
     - 6
     - unsigned
     - global
     - 3
     - no
   * - ``search_window``
     - 12
     - unsigned
     - global
     - 160
     - no
   * - ``codeword_length``
     - 16
     - unsigned
     - global
     - 36,864
     - no

The reset marks differ from every 32-bit stretch of the 2T preamble in at
least 15 positions. A threshold of 32 or more makes every position a hit.
With the reference format and the aligner's default skip of 64 preamble bits,
the primary mark ends near position 71 and the alternate near 103, so the
reset window leaves room for both.

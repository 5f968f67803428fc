Sample buffer
=============

``wrc_sample_buffer`` keeps the equalized samples of the last three sectors so
that the detector bank can replay them with priors from the decoder. It taps
the ``fr_*`` stream, gathers its words into 256-bit words and writes them into
one ``wrc_ram_sp`` of 3,584 words of 256 bits, which maps onto 14
``fakeram7_256x256`` macros. The same port serves the replay windows and the
read-back of the noise statistics. A slot table holds what the replay needs
to know about each buffered sector.

Slot layout
-----------

A slot holds 1,155 words of 32 samples, and slot ``s`` starts at address
``1155 s``. Word 0 is the head, the eight ``fr_*`` words before codeword
bit 0, whose last two samples are the history of the first window. Word
``j >= 1`` holds bits ``32 (j - 1)`` to ``32 j - 1``. In both cases the
sample of bit ``b`` sits in bits ``8 i + 7 : 8 i`` of word
``floor((b + 32) / 32)``, with ``i = (b + 32) mod 32``, and ``fr_*`` word
``m`` of the sector goes into word ``floor(m / 8)``, lanes ``4 (m mod 8)`` to
``4 (m mod 8) + 3``. A complete sector of ``L`` bits fills words 0 to
``ceil((L + 64) / 32)``. The last word is padded with -128 past the sector's
last ``fr_*`` word.

Writes
------

The buffer collects eight ``fr_*`` words in a gather register. The word that
completes a RAM word (the eighth, or the EOS word) moves the gathered word into
the write register, and the RAM word is written in the next cycle. Writes have
priority over every read, so a word is written exactly one cycle after the
``fr_*`` word that completes it, and the write register is free again long
before the next word can complete, because ``fr_*`` words arrive at most once
a cycle. A sector that aborts writes the words it has.

Port arbitration
----------------

In a cycle without a write the port serves one read. Two replay streams (one
for each replay window that is running) come first, in turn, and the
read-back of the noise statistics comes last. A read returns its word two
cycles after it was granted. A replay stream needs one word every 16 cycles
and keeps two words ahead of its engine. Writes take at most one cycle in
eight and the other stream one cycle in two, so a stream is never short of
data. A checker asserts that no engine reads a replay pair that its stream
does not hold.

The read-back never delays a write or a replay read, so the replays are the
same with or without it, cycle for cycle. While both streams keep running it
waits at most 8 cycles for its grant: in any 12 consecutive cycles the writes
take at most two, and each stream is granted at most three reads, two to
refill its two words and one after the word its engine takes in that time.
A stream that starts asks for two words at once, which can add two cycles.
The noise statistics need a grant within 11 cycles, which their checker
asserts. Their chapter describes the order of the requests and what happens
when a slot is taken before its words have been read.

.. list-table:: Read-back port
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``rb_valid``
     - in
     - 1
     - read request, held until ``rb_ready``
   * - ``rb_ready``
     - out
     - 1
     - the request is granted in this cycle
   * - ``rb_slot``, ``rb_word``
     - in
     - 2, 11
     - slot and word of the request
   * - ``rb_data_valid``, ``rb_data``
     - out
     - 1, 256
     - the word, two cycles after the grant
   * - ``wr_slot``
     - out
     - 2
     - slot of the sector being written, valid from its SOS word
   * - ``wr_take``
     - out
     - 6
     - ``wr_slot`` in bits 1:0 and the slot's take count in bits 5:2

Slot table
----------

Each slot keeps, in flops:

.. list-table::
   :header-rows: 1

   * - field
     - width
     - content
   * - ``state``
     - 2
     - free (0), writing (1), ready (2), not replayable (3)
   * - ``locked``, ``reserved``
     - 1, 1
     - held by a loading replay, named by a waiting packet
   * - ``age``
     - 2
     - 0 for the slot taken last, 2 for the oldest
   * - ``tag``
     - 8
     - from the SOS word
   * - ``length``
     - 16
     - ``L`` from ``fr_desc``
   * - ``start``
     - 4
     - start state of window 0, ``fr_desc[35:32]``
   * - ``set``, ``has_set``
     - 4, 1
     - the sector's table set in the detector bank
   * - ``take``
     - 4
     - count of the take, from a counter that steps at every SOS word

The rules of the interface specification (Sample buffer slots) decide the
state. The SOS word of a sector takes a slot in the cycle after it is on
``fr_*``, because the buffer registers that stream, and sets it to writing. The EOS word sets the slot to ready, or to not
replayable when it carries ABORT or the sector had no table set. A lookup of
a tag compares the three tags in parallel, and only a slot in state writing
or ready can match, so at most one does.

A line overflow or drop makes the slot of the sector whose packet lost beats
or was dropped whole not replayable. The detector bank carries the sector's
``wr_take`` with its line packet and returns it with ``evt_llr_overflow``
(Detector bank, Line FIFO and overflow). The event changes the slot it names
only while the slot's take count is still the one in the event and no new
sector takes the slot in the same cycle, so a later sector in the slot, a
retry of the same tag included, is never hit. The last beat of a line packet
reaches the line FIFO at most 529 cycles after the ``fr_*`` word of the
codeword's last bit, plus any wait for the table port (Detector bank,
Latency), and codeword starts are at least 52 cycles apart, so about 11 more
sectors can take a slot before the event, well within the 16 that the 4-bit
count tells apart.

A sector start resolves before every other request of its cycle. The tag of
an SOS word is compared with the three slot tags in the cycle before it
reaches the slot table, while the word is on ``fr_*``, and the registered
result marks the replayable slots of that tag that the new sector makes not
replayable (``slot_superseded``). The extrinsic input drops a waiting packet
whose slot is marked in the cycle in which it would lock the slot, and a
lookup in that cycle is refused and repeated when the new sector takes the
named slot or carries the looked-up tag. A line overflow event in that cycle
never marks the slot being taken.

Coefficient snapshot
--------------------

The detector bank derives a table set for every sector when its SOS word
arrives (Detector bank, Table pool). The set is pinned in the pool when it is
taken, and the slot keeps its index, so a replay uses exactly the tables of
the line pass, whatever has been written to the zone banks since. The pin is
released when the slot is taken by a new sector or becomes not replayable, and
a set that is pinned is never freed. Three slots add at most two pinned sets
to the 12 line sectors that can hold sets at once, within the pool's 16. A
sector dropped for want of a set gets a slot without a set, which ends not
replayable.

Reset
-----

``rst_n`` frees every slot, clears the gather and staging registers and drops
every pending read. The RAM contents are not cleared, and no slot can be read
before a sector has written it again.

Checkers
--------

Bound checkers assert that the state of every slot is legal (a locked or
reserved slot is writing, ready or not replayable, and a free slot holds no
flag), that at most one slot is locked, at most one reserved and at most two
held, that a new sector always finds a slot, that at most one replayable
slot holds a tag, and that no read is granted
in a write cycle. For the sector start they assert that the tag compare made
a cycle ahead equals the compare against the slot tags at the take, that a
superseded slot is not replayable in the next cycle and is never locked. An
overflow event makes the slot of its take not replayable and leaves the state
of every other slot, a later take of the named slot included, unchanged.

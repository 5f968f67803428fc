Interface specification
=======================

Watershed-RDC has one clock and one reset. Every port is synchronous to the
rising edge of ``clk`` (575 MHz). ``rst_n`` is active low and synchronous.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock, 575 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``adc_valid``
     - in
     - 1
     - four ADC samples are present on ``adc_data``; no backpressure
   * - ``adc_data``
     - in
     - 24
     - four 6-bit two's complement samples, lane ``i`` in bits ``6i+5:6i``,
       lane 0 the earliest
   * - ``read_gate``
     - in
     - 1
     - high while a sector is read; sampled every cycle
   * - ``sector_tag``
     - in
     - 8
     - sector tag, sampled in the cycle ``read_gate`` is first seen high
   * - ``sector_zone``
     - in
     - 2
     - zone of the sector, sampled with ``sector_tag``
   * - ``afe_vga_code``
     - out
     - 7
     - AFE VGA gain code, unsigned
   * - ``afe_offset_code``
     - out
     - 7
     - AFE offset code, two's complement
   * - ``m_axis_llr_*``
     - out
     - 32/4/16
     - line-rate LLR stream: ``tvalid``, ``tready`` (in), ``tdata``,
       ``tkeep``, ``tlast``, ``tuser``
   * - ``m_axis_rllr_*``
     - out
     - 32/4/16
     - replay LLR stream, same format
   * - ``s_axis_ext_*``
     - in
     - 32/4/16
     - extrinsic prior stream from the LDPC decoder, same format:
       ``tvalid``, ``tready`` (out), ``tdata``, ``tkeep``, ``tlast``,
       ``tuser``
   * - ``s_apb_*``
     - in/out
     - 12/32
     - APB4 slave: ``paddr`` (12), ``psel``, ``penable``, ``pwrite``,
       ``pwdata`` (32), ``pstrb`` (4), ``pprot`` (3), ``pready`` (out),
       ``prdata`` (32, out), ``pslverr`` (out)
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any unmasked status bit is set

Read gate and sector format
---------------------------

A sector is read while ``read_gate`` is high. In the reference format the
gate rises, and the medium then carries a 96-bit 2T preamble, the 32-bit
primary mark, the 32-bit alternate mark, the codeword and a 64-bit postamble,
after which the gate falls. The gate must stay low for at least 64 bit times
(16 cycles) before it rises for the next sector.

A shorter gate-low gap is outside the format. With the gate low for 60 bits
(15 cycles) after a 36,864-bit sector read at +0.3 % frequency offset, that
sector and the next are both complete and bit-exact with the transaction
model (``make test-top_gate_fast``). A sector whose gate falls early in its
codeword, followed by a gap below 64 bits, can bring two codeword starts to
the detector bank closer than its table pool takes them, which is 37 cycles
between their SOS words on the framer's output (Detector bank, Table pool).
The later sector is then dropped without a packet, POOL_EXHAUSTED is raised
and its tag is kept in DROP_TAGS.POOL_TAG (``make test-top_pool_spacing_36``).
The outcome of any other gap below 64 bits is not specified.

AFE codes
---------

The AFE applies a code driven in cycle ``t`` to the samples that it delivers
on ``adc_data`` from cycle ``t + 8`` on. The VGA gain of code ``g`` is
``2^((g - 64) / 32)``. The offset code ``o`` shifts the ADC input by ``-o/4``
ADC LSB before quantization.

LLR streams
-----------

A packet carries one codeword. Beat ``k`` carries codeword bits ``4k`` to
``4k+3``, bit ``4k+i`` in byte lane ``i`` (``tdata[8i+7:8i]``). Each byte is
the bit's 6-bit LLR sign-extended to 8 bits. A positive LLR favours bit 0,
one LSB is half a nat, and the LLR saturates to plus or minus 31, so the value
-32 is never sent. On the line stream the LLR is the detector's a posteriori
value, because the line pass has no prior. Priors on ``s_axis_ext`` use the
same format and scale.
``tkeep`` is all ones except on the last beat, where it marks the lanes that
hold codeword bits. ``tlast`` marks the last beat.
``tdata``, ``tkeep``, ``tlast`` and ``tuser`` of both LLR streams are
defined only in cycles with ``tvalid`` high, as in AXI4-Stream. While
``tvalid`` is low they can hold any value, unknown after reset included.

.. list-table:: tuser fields
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 7:0
     - tag
     - sector tag of the codeword, on every beat
   * - 11:8
     - erase
     - lane ``i`` set when the sample of that bit was erased
   * - 12
     - abort
     - last beat only: the read gate fell before the codeword and its tail
       were read; the packet ends on the beat holding the last received bit
   * - 13
     - overflow
     - last beat only: beats of this codeword were dropped because the line
       FIFO was full
   * - 14
     - length error
     - replay stream last beat only: the extrinsic packet was short or long
   * - 15
     - reserved
     - zero

Replay LLR stream
-----------------

``m_axis_rllr`` carries one packet for each replay, in the order in which the
replays were started, and uses the format of the line stream above. Beat
``k`` holds bits ``4k`` to ``4k + 3``, the packet has ``ceil(L / 4)`` beats
for a codeword of ``L`` bits, and ``tkeep`` marks the lanes of the last beat
that hold codeword bits. The LLR of bit ``b`` is the detector's extrinsic
value, the a posteriori value minus the prior of ``b``, rounded and saturated
to plus or minus 31 as the NP-SOVA engine chapter states. ``tuser`` carries
the tag and the erasure flags of the buffered samples, the abort and overflow
flags are zero, and bit 14 is set on the last beat when the extrinsic packet
of the replay was short or long.

The replay stream has no drop and no overflow. Its backpressure only holds the
dispatch of later replay windows, and the line stream and the line-rate
detection never wait for it. ``m_axis_rllr_tvalid`` never falls without a
transfer, and the beat is stable while it is stalled.

Extrinsic stream
----------------

An extrinsic packet carries the priors of one buffered codeword. Beat ``k``
holds the priors of bits ``4k`` to ``4k + 3``, bit ``4k + i`` in byte lane
``i``, in the LLR format above (half a nat per LSB, positive favours 0). A
byte is read as an 8-bit two's complement value and saturated to plus or
minus 31. ``tkeep`` and every ``tuser`` bit other than the tag are ignored.
The sector is named by ``tuser[7:0]`` of the first beat, and the tag of later
beats is ignored.

A codeword of ``L`` bits expects ``N = ceil(L / 4)`` beats. The prior of bit
``b`` is taken from beat ``floor(b / 4)`` when that beat was received and
``b < L``, and is zero otherwise. The tail bits (``L`` to ``L + 63``) and the
head word have zero priors.

.. list-table:: Packet outcomes
   :header-rows: 1

   * - packet
     - outcome
   * - ``N`` beats, ``tlast`` on the last
     - replay with every prior
   * - short, ``tlast`` on beat ``k < N - 1``
     - replay, priors of bits from ``4k + 4`` are zero, length error
   * - long, no ``tlast`` on beat ``N - 1``
     - replay with the first ``N`` beats, the rest is accepted and dropped up
       to ``tlast``, length error
   * - tag of no slot in state writing or ready
     - every beat is accepted and dropped up to ``tlast``, drop error
   * - slot of the tag not replayable when the packet starts
     - every beat is accepted and dropped up to ``tlast``, drop error

A length error raises EXT_LENGTH, records the tag and sets bit 14 of the
last beat of the replay packet. Only a packet that replays can have a length
error, so a dropped packet never raises EXT_LENGTH, whatever its length. A
drop raises EXT_DROP and records the tag. Both are counted, and the register
map gives the cycle in which each is set (Registers).

Acceptance
~~~~~~~~~~

Packets are taken one at a time, in their order on the stream. The first beat
of a packet is examined while ``tvalid`` is high and before it is accepted,
so a packet that must wait holds its first beat on the port with
``s_axis_ext_tready`` low. ``tready`` comes from a register. It is low from
the first clock edge at which ``rst_n`` is low until the release, in the first
cycle after the release, between packets, and while the
first beat of a packet is being looked up, which takes two cycles from the
cycle in which that beat is first presented. The lookup names its slot in the
second of these cycles, and the slot is reserved from the next cycle.

* A packet that is dropped is accepted at one beat a cycle from the cycle
  after its last lookup, whether or not a replay is loading.
* A packet for a slot in state writing or ready reserves that slot during the
  lookup. It waits until no other replay is loading and its slot has left the
  writing state. The slot is then locked and the packet is accepted if the
  slot is ready, or dropped if it has become not replayable.
* The priors of a replay go into a ring of 64 entries of 32 priors (256
  beats). A beat is accepted only while its entry is free, and from the
  third cycle after the entry is freed at the latest. An entry is freed when
  every replay window that uses it has read its last pair, so the ring runs
  at most 2,048 bits ahead of the oldest window still being read.
* Beats past ``N`` are accepted at one beat a cycle and dropped.

A replay loads from the acceptance of its first beat until its last window has
read its last pair. Only one replay loads at a time, so the first beat of the
next replay packet waits on ``tready`` until then. A dropped packet does not
load and never waits for a replay.

Stream dependency rule
~~~~~~~~~~~~~~~~~~~~~~

The consumer of ``m_axis_rllr`` must not make its ``tready`` wait for the end
of an ``s_axis_ext`` packet, or for any beat of ``s_axis_ext`` not yet sent.
Acceptance of priors waits for ring entries, which are freed only as replay
windows run. A window is dispatched only when its output space in the
reassembler is reserved, and that space is freed only by transfers on
``m_axis_rllr``. A consumer that breaks the rule sees ``s_axis_ext_tready``
stay low once the ring is full and ``m_axis_rllr_tvalid`` stay high without
progress. No beat is lost or duplicated, the line stream and the line-rate
detection go on, and the two replay streams stay stalled until the consumer
accepts a replay beat or the block is reset. The producer of ``s_axis_ext``
may in turn make its ``tvalid`` wait for ``m_axis_rllr`` beats.

Sample buffer slots
-------------------

The sample buffer keeps the last sectors read in three slots, so that each can
be replayed with priors from the decoder. Every sector that reaches the
detector bank (every sector whose codeword bit 0 was found) takes a slot. A
slot has a state and two flags.

.. list-table:: Slot states
   :header-rows: 1

   * - state
     - meaning
   * - free
     - holds no sector (after reset)
   * - writing
     - the sector's samples are being written
   * - ready
     - a complete sector that can be replayed
   * - not replayable
     - holds a sector that cannot be replayed
   * - locked (flag)
     - a replay of the slot is loading
   * - reserved (flag)
     - a packet waiting on ``tready`` names the slot

A new sector takes the oldest slot that is neither locked nor reserved, where
a free slot counts as older than any other and free slots are taken in the
order 0, 1, 2. Age is the order in which slots were last taken. At most one
slot is locked and at most one is reserved, so one slot is always available.
The sector's tag, length, start state and detector table set are kept with the
slot. At the end of the sector the slot becomes ready, or not replayable when
one of the following holds:

* the read gate fell before the codeword and its tail were read (abort),
* the detector bank had no table set for the sector (POOL_EXHAUSTED),
* its line packet lost beats or was dropped whole (LLR_OVERFLOW), which can
  also happen after the slot became ready.

When a new sector takes a slot, every other slot in state writing or ready
with the same tag becomes not replayable, so at most one replayable slot holds
a tag. A replay that is loading is not disturbed by a state change of its slot.
It completes with the samples already in the slot. RP_SLOTS shows the new
state at once, and NOT_REPLAYABLE is raised and counted in that cycle. A
replay leaves its slot ready, so a sector can be replayed any number of times
until its slot is taken.

Requests that meet
------------------

A register write that meets a zone-bank copy or a write-back record, an
update request in a sector-start cycle and a read of a live bank as it
changes resolve as the collision table of the register chapter states
(Register banks and write-back, Collisions). The replay path resolves as
follows.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a new sector takes a slot in the cycle in which a waiting packet's
       lookup names the same slot or looks up the new sector's tag
     - the sector takes the slot. The lookup is repeated in the next cycle
       against the new contents, so the packet reserves the new sector's slot
       if it has the same tag and is dropped otherwise
   * - a packet names the slot that is being written
     - the packet reserves the slot and waits for the end of the sector, then
       replays it or is dropped as the sector ends ready or not replayable
   * - a packet names a ready slot that a new sector of the same tag makes not
       replayable while the packet waits, up to the cycle in which it starts
     - the packet is dropped when it starts
   * - a packet names the slot of the replay that is loading
     - the slot is both locked and reserved, and the packet replays it after
       the loading replay
   * - a line packet overflows while its slot is locked
     - the replay completes, and the slot is not replayable from the overflow
       on
   * - two packets back to back
     - the first is taken as above. The second is looked up once the first's
       ``tlast`` is accepted, and waits if the first is still loading
   * - replay and line windows need an engine in the same cycle
     - the line window takes it (Detector bank, Replay windows)

The noise statistics resolve two more cases.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a new sector takes the slot of a sector whose decisions are still
       arriving
     - once the new sector has completed the slot word that a later beat of
       the earlier sector needs, or has ended, before that beat, the earlier
       sector's statistics are discarded with NS_DISCARD, also when its
       result is 0, and it gives no NS_DONE and no noise record (Noise
       statistics, Sample read-back)
   * - a sector start takes the SEQ of a sector whose noise record has not
       been applied
     - the record is never applied to the new sector. It is discarded with
       WB_OVERRUN when the earlier sector had its result, and no noise record
       of the SEQ is applied until its next start when the start raised
       SEQ_OVERRUN (Register banks and write-back, Write-back)

Reset
-----

The block has one clock domain, and ``rst_n`` resets all of it. While
``rst_n`` is low, ``m_axis_llr_tvalid`` and ``m_axis_rllr_tvalid`` are low.
``s_apb_pready``, ``s_axis_ext_tready`` and ``irq`` are register outputs, so
they are low from the first clock edge at which ``rst_n`` is low until the
release, and the AFE codes take their reset values at that edge. An
APB access phase in the first cycle of a reset completes at that edge with the
data of its setup cycle, and the reset then overwrites its write, as the
register chapter states (APB access). A reset in the
middle of a sector ends it without a packet, empties every FIFO and leaves the
registers at their reset values.

A reset also frees every slot and empties the prior ring. A replay in
progress ends: replay beats already transferred stay without ``tlast`` and
the rest is discarded. An extrinsic packet in progress is abandoned, and the
first beat presented after the release is taken as the first beat of a new
packet. With no slot buffered it is dropped. ``s_axis_ext_tready`` keeps its
value through the first cycle of a reset, so a beat presented in that cycle
is accepted when ``tready`` is high. Such a beat belongs to the abandoned
packet. It raises no event and leaves no prior, and a beat presented in a
later cycle of the reset is not accepted.

The first APB access and the first line-stream transfer are accepted in the
first cycle after the release. ``s_axis_ext_tready`` is still low in that
cycle, and a packet presented in it is looked up and accepted from the third
cycle after the release at the earliest.

Registers
---------

.. include:: registers.rst

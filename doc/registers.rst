The registers are reached through the APB4 slave ``s_apb_*``. Addresses are
byte addresses on the 12-bit ``paddr``, every register is one aligned 32-bit
word, and the block answers with zero wait states. The address space is split
into four regions.

.. list-table::
   :header-rows: 1

   * - range
     - content
     - access
   * - ``0x000`` to ``0x0FF``
     - global control and settings
     - per register
   * - ``0x100`` to ``0x1FF``
     - status, interrupts and counters
     - per register
   * - ``0x400 + 0x100 * z``
     - staging bank of zone ``z`` (``z`` = 0 to 3)
     - read/write
   * - ``0x800 + 0x100 * z``
     - live bank of zone ``z``
     - read-only

The C header ``sw/wrc_regs.h`` carries every address, reset value, field shift
and field mask of this section under the same names, prefixed with ``WRC_``
(``WRC_ZONE_`` for the offsets inside a zone bank).

APB access
~~~~~~~~~~

A transfer takes a setup phase and an access phase, and ``s_apb_pready`` is
high in the access phase. The register is read at the end of the setup phase,
so the data returned is the value the register held in the setup cycle. A
write takes effect at the end of the access phase, and the new value can be
read by the next transfer. ``s_apb_pstrb`` selects the bytes that a write
changes, and ``s_apb_pprot`` is ignored.

``s_apb_pslverr`` is raised with ``s_apb_pready`` for an address that is not
listed in the tables below, for an address whose two low bits are not zero,
and for a write to a read-only register. Such an access changes nothing, and
a refused read returns zero. Bits that hold no field read as zero and ignore
writes.

``s_apb_pready`` and ``s_apb_pslverr`` are driven from registers that are
loaded at the end of the setup phase. Every register returns to its reset
value at the first clock edge at which ``rst_n`` is low, and ``s_apb_pready``
is low from that edge until the release. An access phase that falls in the
first cycle of a reset still completes at that edge, because its setup was
taken before the reset. Its read data is the value from the setup cycle, and
its write is overwritten by the reset values. A transfer whose setup phase
falls in the first cycle after the release completes without a wait state. A
transfer that is held in its access phase through the release completes one
cycle late, because its setup was not seen, and a write then takes effect.

.. list-table:: access types
   :header-rows: 1

   * - type
     - read
     - write
   * - RW
     - value
     - sets the selected bytes
   * - RO
     - value
     - refused with ``s_apb_pslverr``
   * - W1C
     - value
     - a 1 clears the bit, a 0 leaves it
   * - W1S
     - value
     - a 1 sets the bit, a 0 leaves it
   * - WO
     - zero
     - a 1 starts an action, a 0 does nothing

Global registers
~~~~~~~~~~~~~~~~

The fields drive the ``cfg_<field>`` inputs of the units, whose chapters of the
specification give their meaning (Front end, Timing recovery, Aligner, Framer
and Noise statistics, each under Configuration fields). A field name in
parentheses is the ``cfg_`` port it drives.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - ``0x000``
     - ID
     - RO
     - ``0x57524303``
     - ``31:8`` DEVICE, ``7:0`` VERSION
   * - ``0x004``
     - SCRATCH
     - RW
     - ``0x00000000``
     - ``31:0`` VALUE
   * - ``0x008``
     - CTRL
     - RW
     - ``0x00000000``
     - ``0`` WB_FE, ``1`` WB_TR, ``2`` WB_EQ, ``3`` WB_NS
   * - ``0x00C``
     - ZONE_UPDATE
     - W1S
     - ``0x00000000``
     - ``3:0`` PENDING
   * - ``0x010``
     - ZONE_GEN
     - RO
     - ``0x00000000``
     - ``7:0`` GEN0, ``15:8`` GEN1, ``23:16`` GEN2, ``31:24`` GEN3
   * - ``0x020``
     - FE_CTRL
     - RW
     - ``0x00000014``
     - ``7:0`` PRE_WORDS (``pre_words``), ``8`` DC_FREEZE (``dc_freeze``),
       ``9`` AGC_FREEZE (``agc_freeze``)
   * - ``0x024``
     - AL_SKIP
     - RW
     - ``0x00000040``
     - ``7:0`` SKIP (``al_skip``)
   * - ``0x030``
     - TR_CTRL
     - RW
     - ``0x00000051``
     - ``1:0`` ZPS_SKIP (``zps_skip``), ``4`` FIT_EN (``fit_en``), ``6`` TRK_EN
       (``trk_en``)
   * - ``0x034``
     - TR_ACQ
     - RW
     - ``0x0000045E``
     - ``7:0`` BITS (``acq_bits``), ``12:8`` GEAR (``acq_gear``),
       ``18:16`` COMP (``acq_comp``)
   * - ``0x038``
     - TR_TRK_GEAR
     - RW
     - ``0x00000200``
     - ``11:0`` GEAR (``trk_gear``)
   * - ``0x040``
     - FR_PRIMARY_MARK
     - RW
     - ``0xA3C59E0F``
     - ``31:0`` MARK (``primary_mark``)
   * - ``0x044``
     - FR_ALTERNATE_MARK
     - RW
     - ``0x4D2BF1C6``
     - ``31:0`` MARK (``alternate_mark``)
   * - ``0x048``
     - FR_THRESHOLD
     - RW
     - ``0x00000303``
     - ``5:0`` PRIMARY (``primary_threshold``), ``13:8`` ALTERNATE
       (``alternate_threshold``)
   * - ``0x04C``
     - FR_SEARCH_WINDOW
     - RW
     - ``0x000000A0``
     - ``11:0`` WINDOW (``search_window``)
   * - ``0x050``
     - FR_CODEWORD_LENGTH
     - RW
     - ``0x00009000``
     - ``15:0`` LENGTH (``codeword_length``)
   * - ``0x060``
     - TR_FREQ_CLAMP
     - RW
     - ``0x00000C4A``
     - ``15:0`` CLAMP (``freq_clamp``)
   * - ``0x070``
     - EQ_CTRL
     - RW
     - ``0x00000000``
     - ``0`` ADAPT_TAPS (``eq_adapt_taps``), ``1`` ADAPT_TARGET
       (``eq_adapt_target``), ``2`` FREEZE (``eq_freeze``)
   * - ``0x080``
     - NS_CTRL
     - RW
     - ``0x04080000``
     - ``0`` FREEZE (``ns_freeze``), ``19:16`` VAR_SHIFT (``ns_var_shift``),
       ``27:24`` SNR_MARGIN (``ns_snr_margin``)
   * - ``0x084``
     - TA_CTRL
     - RW
     - ``0x00401C00``
     - ``0`` EN (``ta_en``), ``12:4`` THRESHOLD (``ta_threshold``),
       ``25:16`` HANGOVER (``ta_hangover``)

ID holds the device code ``0x575243`` and the register map version, 3.
The predictor steps of the noise statistics are zone fields (NS_GEAR) from
version 3 on, so bits ``10:8`` of NS_CTRL hold no field. CTRL
enables the write-back of each adapting unit: the front end (WB_FE), timing
recovery (WB_TR), the equalizer (WB_EQ) and the noise statistics (WB_NS). A
record of a unit whose bit is 0 is discarded. Writing 1 to bit ``z`` of
ZONE_UPDATE requests the copy of staging bank ``z`` into live bank ``z`` at
the next sector of zone ``z``. The bit reads as 1 until that copy is made, and
writing 0 does not withdraw a request. GEN\ ``z`` counts the copies into live
bank ``z`` modulo 256.

Status registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - ``0x100``
     - IRQ_RAW
     - W1C
     - ``0x00000000``
     - ``26:0`` one bit per source
   * - ``0x104``
     - IRQ_MASK
     - RW
     - ``0x00000000``
     - ``26:0`` one bit per source
   * - ``0x108``
     - IRQ_STATUS
     - RO
     - ``0x00000000``
     - ``26:0`` IRQ_RAW and IRQ_MASK
   * - ``0x10C``
     - LAST_RESULT
     - RO
     - ``0x00000000``
     - ``2:0`` SEQ, ``5:4`` CODE, ``8`` VALID
   * - ``0x110``
     - DROP_TAGS
     - RO
     - ``0x00000000``
     - ``7:0`` LLR_TAG, ``15:8`` POOL_TAG
   * - ``0x114``
     - COUNT_CLEAR
     - WO
     - ``0x00000000``
     - ``0`` SECTOR, ``1`` SYNC_MISS, ``2`` ABORT, ``3`` LLR_OVERFLOW,
       ``4`` AL_OVERFLOW, ``5`` NS_WITHHELD
   * - ``0x120``
     - SECTOR_COUNT
     - RO
     - ``0x00000000``
     - ``31:0`` COUNT
   * - ``0x124``
     - SYNC_MISS_COUNT
     - RO
     - ``0x00000000``
     - ``31:0`` COUNT
   * - ``0x128``
     - ABORT_COUNT
     - RO
     - ``0x00000000``
     - ``31:0`` COUNT
   * - ``0x12C``
     - LLR_OVERFLOW_COUNT
     - RO
     - ``0x00000000``
     - ``31:0`` COUNT
   * - ``0x130``
     - AL_OVERFLOW_COUNT
     - RO
     - ``0x00000000``
     - ``31:0`` COUNT
   * - ``0x140``
     - RP_SLOTS
     - RO
     - ``0x00000000``
     - ``8 * s + 1 : 8 * s`` STATE, ``8 * s + 2`` LOCKED, ``8 * s + 3``
       RESERVED, ``8 * s + 5 : 8 * s + 4`` AGE, for slot ``s`` = 0 to 2
   * - ``0x144``
     - RP_SLOT_TAGS
     - RO
     - ``0x00000000``
     - ``8 * s + 7 : 8 * s`` TAG of slot ``s`` = 0 to 2
   * - ``0x148``
     - RP_EXT_TAGS
     - RO
     - ``0x00000000``
     - ``7:0`` DROP_TAG, ``15:8`` LENGTH_TAG, ``23:16`` REPLAY_TAG
   * - ``0x14C``
     - RP_COUNT_CLEAR
     - WO
     - ``0x00000000``
     - ``0`` REPLAY, ``1`` EXT_DROP, ``2`` EXT_LENGTH, ``3`` NOT_REPLAYABLE
   * - ``0x150``
     - RP_REPLAY_COUNT
     - RO
     - ``0x00000000``
     - ``31:0`` COUNT
   * - ``0x154``
     - RP_EXT_DROP_COUNT
     - RO
     - ``0x00000000``
     - ``31:0`` COUNT
   * - ``0x158``
     - RP_EXT_LENGTH_COUNT
     - RO
     - ``0x00000000``
     - ``31:0`` COUNT
   * - ``0x15C``
     - RP_NOT_REPLAYABLE_COUNT
     - RO
     - ``0x00000000``
     - ``31:0`` COUNT
   * - ``0x160``
     - NS_SNR
     - RO
     - ``0x00000000``
     - ``15:0`` SNR, ``18:16`` SEQ, ``21:20`` ZONE, ``24`` VALID, ``25``
       WITHHELD
   * - ``0x164``
     - NS_BITS
     - RO
     - ``0x00000000``
     - ``16:0`` BITS
   * - ``0x168``
     - TA_COUNT
     - RO
     - ``0x00000000``
     - ``31:0`` COUNT
   * - ``0x16C``
     - NS_WITHHELD
     - W1C
     - ``0x00000000``
     - ``3:0`` ZONE
   * - ``0x170``
     - NS_WITHHELD_COUNT0
     - RO
     - ``0x00000000``
     - ``31:0`` COUNT
   * - ``0x174``
     - NS_WITHHELD_COUNT1
     - RO
     - ``0x00000000``
     - ``31:0`` COUNT
   * - ``0x178``
     - NS_WITHHELD_COUNT2
     - RO
     - ``0x00000000``
     - ``31:0`` COUNT
   * - ``0x17C``
     - NS_WITHHELD_COUNT3
     - RO
     - ``0x00000000``
     - ``31:0`` COUNT
   * - ``0x180``
     - NS_MSE0
     - RO
     - ``0x00000000``
     - ``23:0`` MSE
   * - ``0x184``
     - NS_MSE1
     - RO
     - ``0x00000000``
     - ``23:0`` MSE
   * - ``0x188``
     - NS_MSE2
     - RO
     - ``0x00000000``
     - ``23:0`` MSE
   * - ``0x18C``
     - NS_MSE3
     - RO
     - ``0x00000000``
     - ``23:0`` MSE
   * - ``0x190``
     - NS_MSE4
     - RO
     - ``0x00000000``
     - ``23:0`` MSE
   * - ``0x194``
     - NS_MSE5
     - RO
     - ``0x00000000``
     - ``23:0`` MSE
   * - ``0x198``
     - NS_MSE6
     - RO
     - ``0x00000000``
     - ``23:0`` MSE
   * - ``0x19C``
     - NS_MSE7
     - RO
     - ``0x00000000``
     - ``23:0`` MSE
   * - ``0x1C0``
     - TR_LAST_FIT
     - RO
     - ``0x00000000``
     - ``15:0`` FREQ, ``31`` VALID
   * - ``0x1C4``
     - NS_RECORDS
     - RO
     - ``0x00000000``
     - ``7:0`` ZONE0, ``15:8`` ZONE1, ``23:16`` ZONE2, ``31:24`` ZONE3

A source sets its IRQ_RAW bit at the end of the cycle in which its event
occurs, and the bit stays set until software writes 1 to it. An event in the
same cycle as the clearing write leaves the bit set. WB_OVERRUN and
SEQ_OVERRUN are set at the end of the cycle after their event, and EXT_DROP
and EXT_LENGTH, with their tags and counts, at the end of the cycle after the
packet's first beat or its ``tlast`` beat is accepted. A clearing write in that
later cycle leaves the bit set. ``irq`` is a register output. It is high while any
bit of IRQ_STATUS is set, from the cycle after the bit was set or unmasked,
and it is low from the first clock edge of a reset until the release.

.. list-table:: interrupt sources
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - SECTOR
     - the framer reports the result of a sector, whatever its code
   * - 1
     - SYNC_MISS
     - a result with code 1 (no mark in the search window)
   * - 2
     - ABORT
     - a result with code 2 (the read gate fell after codeword bit 0)
   * - 3
     - ABORT_EARLY
     - a result with code 3 (the read gate fell before codeword bit 0)
   * - 4
     - ALTERNATE
     - the framer took an alternate-mark hit
   * - 5
     - AL_OVERFLOW
     - the aligner dropped a group of samples
   * - 6
     - LLR_OVERFLOW
     - a codeword lost beats in the line FIFO, or was dropped whole
   * - 7
     - LLR_DROP
     - a codeword was dropped whole; its tag is in DROP_TAGS.LLR_TAG
   * - 8
     - POOL_EXHAUSTED
     - the detector bank dropped a sector because it found no free table set
       or its codeword start came fewer than 37 cycles after the previous
       one (detector chapter, Table pool); its tag is in DROP_TAGS.POOL_TAG
   * - 9
     - ADC_GAP
     - ``adc_valid`` was low while ``read_gate`` was high
   * - 10
     - EQ_SATURATION
     - an equalizer output sample saturated
   * - 11
     - EXT_DROP
     - an extrinsic packet named a sector that cannot be replayed and was
       dropped
   * - 12
     - EXT_LENGTH
     - an extrinsic packet was short or long
   * - 13
     - WB_OVERRUN
     - a write-back record was discarded before it was decided, because the
       unit's next record arrived or a later sector start took its SEQ; for
       the noise statistics this includes a record dropped before it left
       the unit (register chapter, Write-back)
   * - 14
     - SEQ_OVERRUN
     - a sector started with the SEQ of a sector that had no result yet; no
       noise record of that SEQ is applied until its next start
   * - 15
     - FREQ_SAT
     - the timing loop integrator saturated
   * - 16
     - PHASE_SAT
     - the timing loop phase saturated
   * - 17
     - REPLAY_DONE
     - the last beat of a replay packet was transferred on ``m_axis_rllr``
   * - 18
     - SLOT_LOST
     - a new sector took a slot that was ready, so its sector can no longer
       be replayed
   * - 19
     - NOT_REPLAYABLE
     - a slot became not replayable (abort, no table set, line overflow or a
       newer sector with the same tag)
   * - 20
     - TA
     - the front end detected a thermal asperity
   * - 21
     - NS_DONE
     - the noise statistics reported a sector in NS_SNR, NS_BITS and NS_MSE
   * - 22
     - NS_DISCARD
     - the noise statistics discarded the statistics of an aborted sector,
       or of a sector whose slot a later sector took before its decisions
       arrived, which can be a sector with result 0 (Noise statistics, Sample
       read-back)
   * - 23
     - TR_FIT_CLAMP
     - a first-read frequency fit was clamped to FREQ_PROG plus or minus
       TR_FREQ_CLAMP
   * - 24
     - TR_WB_CLAMP
     - a learned-frequency write-back record was clamped the same way
   * - 25
     - EQ_ADAPT_LIMIT
     - an equalizer LMS update was clamped at the range of a tap or target
       code
   * - 26
     - NS_WITHHELD
     - the noise statistics withheld the record of a sector

LAST_RESULT holds the SEQ and code of the latest sector result, and VALID is
set by the first result after reset. TR_LAST_FIT holds the frequency word of
the latest first-read fit of the timing unit, after the clamp, and VALID is set
by the first fit after reset. DROP_TAGS keeps the tag of the latest
codeword dropped whole and of the latest sector dropped by the detector bank.

RP_SLOTS shows the slot table of the sample buffer (interface
specification, Sample buffer slots). STATE is 0 for free, 1 for writing, 2
for ready and 3 for not replayable, LOCKED and RESERVED are the two flags, and
AGE is the number of slots taken after this slot was taken, so it is 0 for
the slot taken last and 2 for the oldest of three, and it is 0 for a free
slot. RP_SLOT_TAGS holds the tag of each slot, zero for a slot that was never
taken. A take shows in both to a read set up in the cycle after it. RP_EXT_TAGS keeps the
tag of the latest dropped extrinsic packet, of the latest packet with a length
error and of the latest replay started. REPLAY_TAG is stored at the end of
the first cycle in which ``s_axis_ext_tready`` is high for the replay's
packet.

NS_SNR, NS_BITS and NS_MSE0 to NS_MSE7 hold the status of the latest sector
reported by the noise statistics, all taken from one report and stored at the
end of the cycle in which it is presented. SNR is the estimate in 1/16 dB as
a 16-bit two's complement value, SEQ and ZONE the sector's SEQ and zone,
WITHHELD is 1 when the sector's record was withheld, and VALID is set by
the first report after reset. BITS counts the bits that entered the
statistics, and MSE of NS_MSE\ ``c`` is the adapted mean square whitened error of
pattern ``c`` in units of 2^-8 squared sample. The chapter Noise statistics defines
each value exactly. TA_COUNT counts the thermal asperities detected by the
front end and wraps. It is cleared only by reset.

A withheld record sets the zone's bit of NS_WITHHELD, which stays set until
software writes 1 to it (an event in the clearing cycle leaves it set),
steps the zone's NS_WITHHELD_COUNT and sets IRQ_RAW.NS_WITHHELD, all at the
end of the cycle in which the status is presented. ZONE\ ``z`` of NS_RECORDS
is the number of noise-statistics records applied to zone ``z`` since its
last restart, held at 255. A restart is made by reset and by a copy of a
staging bank into which software has written an NP_PRED or NP_VAR register
since the previous copy, and it also starts a new SNR estimate for the zone
(chapter Register banks and write-back, Noise gear and epoch).

The counters are 32 bits wide and wrap. SECTOR_COUNT counts sector starts,
SYNC_MISS_COUNT results with code 1, ABORT_COUNT results with code 2 or 3,
LLR_OVERFLOW_COUNT codewords that lost beats or were dropped whole, and
AL_OVERFLOW_COUNT aligner drops. RP_REPLAY_COUNT counts replay packets
completed (REPLAY_DONE), RP_EXT_DROP_COUNT and RP_EXT_LENGTH_COUNT the EXT_DROP
and EXT_LENGTH events, and RP_NOT_REPLAYABLE_COUNT the slots that became not replayable, two
when two slots change in the same cycle. NS_WITHHELD_COUNT\ ``z`` counts the
withheld records of zone ``z``, and COUNT_CLEAR.NS_WITHHELD clears all four.
Writing 1 to a bit of COUNT_CLEAR or RP_COUNT_CLEAR sets that counter to zero, and an event in the same cycle as the clear is counted, so
the counter reads 1.

Zone banks
~~~~~~~~~~

Each zone has a staging bank that software writes and a live bank that the
units read. The two banks of a zone have the same layout, given below as
offsets from the bank's base. A staging write never changes a live bank. The
fields reach the units on the ``zone_<field>`` inputs named in parentheses,
which hold the live fields of the four zones side by side, zone 0 in the low
bits. Their meaning is in the unit chapters of the specification (Front end,
Timing recovery, Equalizer, NP-SOVA engine and Noise statistics, each under
Configuration fields). The last column names the unit whose write-back record can change the
field in the live bank.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - reset
     - fields
     - written back
   * - ``0x00``
     - VGA_INIT
     - ``0x00000040``
     - ``6:0`` VGA (``vga_init``)
     - front end
   * - ``0x04``
     - OFFSET_INIT
     - ``0x00000000``
     - ``6:0`` OFFSET (``offset_init``)
     - front end
   * - ``0x08``
     - DC_FINE
     - ``0x00000000``
     - ``15:0`` DC (``dc_fine``)
     - front end
   * - ``0x0C``
     - ASYM
     - ``0x00000000``
     - ``7:0`` ASYM (``asym``)
     - no
   * - ``0x10``
     - AGC_REF
     - ``0x00004000``
     - ``15:0`` REF (``agc_ref``)
     - no
   * - ``0x14``
     - LOOP_SHIFT
     - ``0x0A0E0906``
     - ``4:0`` DC_PRE (``dc_pre_shift``), ``12:8`` DC_DD (``dc_dd_shift``),
       ``20:16`` AGC_PRE (``agc_pre_shift``), ``28:24`` AGC_DD
       (``agc_dd_shift``)
     - no
   * - ``0x20``
     - FREQ_INIT
     - ``0x00000000``
     - ``15:0`` FREQ (``freq_init``), ``16`` LEARNED (``freq_learned``)
     - timing recovery
   * - ``0x24``
     - ACQ_SHIFT
     - ``0x00000706``
     - ``4:0`` KP1 (``acq_kp1``), ``12:8`` KP2 (``acq_kp2``), ``20:16`` KI1
       (``acq_ki1``), ``28:24`` KI2 (``acq_ki2``)
     - no
   * - ``0x28``
     - TRK_KP
     - ``0x014D01ED``
     - ``8:0`` KP1 (``trk_kp1``), ``24:16`` KP2 (``trk_kp2``)
     - no
   * - ``0x2C``
     - TRK_KI
     - ``0x01540152``
     - ``8:0`` KI1 (``trk_ki1``), ``24:16`` KI2 (``trk_ki2``)
     - no
   * - ``0x30``
     - FREQ_PROG
     - ``0x00000000``
     - ``15:0`` PROG (``freq_prog``)
     - no
   * - ``0x40 + 4 * j``
     - TAP\ ``j``, ``j`` = 0 to 15
     - ``0x00000400`` for ``j`` = 8, else ``0x00000000``
     - ``11:0`` TAP (``taps``, tap ``j``)
     - equalizer
   * - ``0x80``
     - TARGET
     - ``0x00000040``
     - ``7:0`` G1 (``g1``), ``15:8`` G2 (``g2``)
     - equalizer
   * - ``0x84``
     - EQ_STEP
     - ``0x00000D0E``
     - ``4:0`` TAP (``eq_tap_shift``), ``12:8`` TARGET (``eq_target_shift``)
     - no
   * - ``0xA0 + 4 * c``
     - NP_PRED\ ``c``, ``c`` = 0 to 7
     - ``0x00000000``
     - ``9:0`` P1 (``np_p1``, pattern ``c``), ``25:16`` P2 (``np_p2``,
       pattern ``c``)
     - noise statistics
   * - ``0xC0 + 4 * k``
     - NP_VAR\ ``k``, ``k`` = 0 to 1
     - ``0x38383838``
     - ``8 * i + 6 : 8 * i`` VAR (``np_var``, pattern ``4k + i``),
       ``i`` = 0 to 3
     - noise statistics
   * - ``0xC8``
     - NS_GEAR
     - ``0x000B0402``
     - ``2:0`` FINE (``ns_fine_step``), ``10:8`` COARSE
       (``ns_coarse_step``), ``23:16`` RECORDS (``ns_coarse_records``)
     - no

The register block sets FREQ_INIT.LEARNED to 1 in a live bank whenever it
applies a timing-recovery record to that zone, in the same cycle as FREQ. A
copy of the staging bank copies the staging bit, so software writes 0 for a
zone whose frequency is not known and 1 to declare FREQ learned.

Signed fields are stored as two's complement in their own width. A field
written with a wider value keeps its low bits, and it reads back without sign
extension.

The copy of a staging bank into its live bank and the write-back records, with
the outcome of every access that meets them, are specified in the chapter
Register banks and write-back. Software should write a staging bank only while
its ZONE_UPDATE bit reads 0, because a copy can fall between two writes of a
pending update.

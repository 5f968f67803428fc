Register banks and write-back
=============================

``wrc_regs`` holds the global settings, four zone banks, the status and the
counters, and it serves them on the APB4 slave. Each zone bank changes while
sectors are read, by the copy of its staging bank into its live bank at a
sector start and by the write-back records of the adapting units. The
register map and the APB rules are in the interface specification, section
Registers. The RAM wrappers that every unit uses are described at the end.

The block is split into ``wrc_regs`` (global registers and the connections),
``wrc_regs_apb`` (APB phases, address decode and read data),
``wrc_regs_status`` (interrupts, status registers and counters) and
``wrc_regs_zones`` (banks, update bits, sector table, records, noise gear and
epoch). The field tables are constants in ``wrc_regs_global_fields.vh`` and
``wrc_regs_zone_fields.vh``.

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
   * - ``s_apb_*``
     - in/out
     - 12/32
     - APB4 slave, as on ``wrc_top``
   * - ``irq``
     - out
     - 1
     - level interrupt
   * - ``sos_pulse``, ``sos_zone``, ``sos_seq``
     - in
     - 1, 2, 3
     - sector start from the front end, one cycle, with the sector's zone and
       SEQ
   * - ``res_valid``, ``res_seq``, ``res_code``
     - in
     - 1, 3, 2
     - sector result from the framer
   * - ``cfg_<field>``
     - out
     - per field
     - global fields, see the interface specification, Global registers
   * - ``zone_<field>``
     - out
     - 4 x field
     - live fields of the four zones, zone 0 in the low bits
   * - ``wb_fe_valid``, ``wb_fe_seq``, ``wb_fe_vga``, ``wb_fe_offset``,
       ``wb_fe_dc_fine``
     - in
     - 1, 3, 7, 7, 16
     - front-end record (``wb_valid``, ``wb_seq``, ``wb_vga``, ``wb_offset``,
       ``wb_dc_fine`` of the unit)
   * - ``wb_tr_valid``, ``wb_tr_seq``, ``wb_tr_freq``
     - in
     - 1, 3, 16
     - timing-recovery record
   * - ``wb_eq_valid``, ``wb_eq_seq``, ``wb_eq_taps``, ``wb_eq_g1``,
       ``wb_eq_g2``
     - in
     - 1, 3, 192, 8, 8
     - equalizer record, tap ``j`` in ``wb_eq_taps[12j+11:12j]``
   * - ``wb_ns_valid``, ``wb_ns_seq``, ``wb_ns_p1``, ``wb_ns_p2``,
       ``wb_ns_var``
     - in
     - 1, 3, 80, 80, 56
     - noise-statistics record, pattern ``c`` in bits ``10c+9:10c`` of
       ``wb_ns_p1`` and ``wb_ns_p2`` and ``7c+6:7c`` of ``wb_ns_var``
   * - ``wb_ns_reused``
     - in
     - 1
     - the noise statistics dropped a record because a later sector start
       took its SEQ (``evt_reused`` of the unit)
   * - ``ns_stat_valid``, ``ns_stat_seq``, ``ns_stat_zone``,
       ``ns_stat_snr``, ``ns_stat_bits``, ``ns_stat_mse``
     - in
     - 1, 3, 2, 16, 17, 192
     - noise-statistics report (``stat_*`` of the unit), stored in NS_SNR,
       NS_BITS and NS_MSE at the end of the cycle
   * - ``zone_ns_coarse``, ``zone_ns_epoch``
     - out
     - 4, 12
     - noise gear and epoch of the four zones, see Noise gear and epoch
   * - ``evt_<name>``
     - in
     - 1
     - one-cycle status events, listed under Status events
   * - ``evt_llr_drop_tag``, ``evt_pool_tag``
     - in
     - 8, 8
     - tags that go with ``evt_llr_drop`` and ``evt_pool_exhausted``

Sector table
------------

The front end raises ``sos_pulse`` once for every sector, in the cycle its
SOS word is in its first stage, with the sector's zone and SEQ. For each SEQ
value, ``wrc_regs`` keeps the zone and the generation of that zone's live bank
at the sector start (after a copy made in the same cycle), and the sector's
result once the framer has reported it. A sector start clears the result of
its SEQ. A noise record comes much later than the other records of its
sector, up to 17 sectors can be taken by the noise statistics and not yet reported, and short
read-gate pulses that fall before codeword bit 0 take SEQ values too. A SEQ
can therefore be taken again before the noise record of its previous sector
has arrived, and the rules of Write-back keep such a record from the later
sector.

Bank copy
---------

Software writes the new settings of zone ``z`` into staging bank ``z`` and then
writes 1 to bit ``z`` of ZONE_UPDATE. The bit is pending until the next
``sos_pulse`` with ``sos_zone`` equal to ``z``. In that cycle (``t``) every
field of staging bank ``z`` is copied into live bank ``z``, the generation of
zone ``z`` is incremented and the update bit is cleared. The ``zone_<field>``
outputs carry the new values from cycle ``t + 1`` on.

Every unit takes its fields of the sector's zone when the sector's SOS word
reaches it, all in one cycle. The front end takes its fields with the SOS word
in its second stage, which is cycle ``t + 1``, and every other unit later, so
every unit of the sector sees the complete new set. A sector of another zone
leaves the update pending. The whole bank is copied, including fields that
software did not write, so a copy replaces the values that write-back has put
into the live bank since the last copy.

Write-back
----------

At the end of a sector each adapting unit presents a record: ``wb_*_valid``
for one cycle with the sector's SEQ and the unit's working values. The record
is held until the framer's result for that SEQ is known. It is then applied
to the live bank of the sector's zone if all of the following hold, and
discarded otherwise.

* The unit's bit in CTRL is 1 when the record is decided.
* The result code of the SEQ is 0 (sync hit, completed without abort).
* The generation of the zone is the one recorded at the sector start, so no
  copy has been made since, and no copy of that zone is made in the deciding
  cycle. A staging update therefore has priority over write-back.

A record only changes the unit's own fields, so the records of different
units never meet on a field.

A record that arrives in cycle ``r`` and a result that arrives in cycle ``q``
are both stored at the end of their cycle. The record is decided in cycle
``d = max(r, q) + 1``, and if it is applied the ``zone_<field>`` outputs carry
the new values from cycle ``d + 1 = max(r, q) + 2`` on. A unit that commits in
cycle ``max(r, q) + 1`` or earlier sees the old value. The bit-exact model
follows this timing. The front-end and timing records always wait for their
result, because the framer decides a sector later in the pipeline. The next
sector of the same zone therefore starts from a record only if that sector's
SOS word reaches the unit in cycle ``max(r, q) + 2`` or later.

Each unit has one record holder. A record that arrives while the unit's
previous record is still waiting for its result replaces it, and the older
record is discarded with the WB_OVERRUN status. A sector start with the SEQ of
a waiting record also discards it with WB_OVERRUN, because the SEQ now names
a new sector, and a record that arrives in the cycle of a sector start with
its own SEQ is discarded the same way. A sector start whose SEQ has a sector
without a result raises SEQ_OVERRUN. Read-gate aborts followed by the next
sector at the minimum gap can cause WB_OVERRUN.

A noise record is exposed for longer, from its sector's codeword start to its
arrival, and three rules cover that time.

* A sector start that takes the SEQ after the noise statistics have taken
  the sector and before they present its record makes them drop the record.
  They raise ``evt_reused`` instead (``wb_ns_reused``), which raises
  WB_OVERRUN like a discarded record (Noise statistics, Reuse of SEQ).
* A start in the cycle of the record, or while the record waits, discards
  it by the rules above.
* A start that finds its SEQ without a result raises SEQ_OVERRUN, and no
  noise record of that SEQ is applied until the SEQ's next start. The row
  then holds the later sector, while the result and a noise record can still
  belong to the earlier one.

A noise record is therefore never applied to a sector other than its own.
Seven short pulses between two sectors bring a SEQ round again, so the first
two rules can fire in normal reading, and the record of the earlier sector is
then lost.

A copy reaches every unit whose SOS word of the sector arrives after the copy
cycle. The units of one sector therefore take the same set as long as the
sector's SOS word reaches the last committing units (the detector bank and
the noise statistics, which both commit two cycles after their SOS word) before
the next sector start of the same zone. Every
sector with a codeword satisfies this in the reference format. A sector that
aborts just after codeword bit 0 and is followed at the minimum gap by a
sector of the same zone with a copy pending can give the detector bank the new
set while the earlier units used the old one. Each unit still takes a
complete set.

Noise gear and epoch
--------------------

For each zone ``z`` the block keeps a flag ``NS_WRITTEN(z)``, a record count
``RECORDS(z)`` (8 bits, read in NS_RECORDS) and an epoch ``EPOCH(z)`` (3
bits). All three are 0 after reset.

* ``NS_WRITTEN(z)`` is set at the end of the access phase of every accepted
  write to NP_PRED0 to NP_PRED7 or NP_VAR0 to NP_VAR1 of staging bank ``z``,
  whatever its strobes. It is cleared at the end of a copy cycle of zone
  ``z``, unless a write that sets it has its access phase in that cycle.
* A copy of zone ``z`` in cycle ``t`` with ``NS_WRITTEN(z)`` set in cycle
  ``t`` is a restart: at the end of cycle ``t`` ``RECORDS(z)`` becomes 0
  and ``EPOCH(z)`` steps by one, modulo 8. A copy without the flag changes
  neither. A write whose access phase is the copy cycle is not part of the
  copy, as for every staging write, so it leads to a restart at the next copy.
* ``RECORDS(z)`` steps by one at the end of every deciding cycle in which a
  noise-statistics record is applied to zone ``z``, and stays at 255. No
  record is applied in a copy cycle of its zone, so a restart and a step never
  meet.

``zone_ns_coarse[z]`` is high while ``RECORDS(z)`` is below NS_GEAR.RECORDS
of live bank ``z``, and ``zone_ns_epoch[3z+2:3z]`` is ``EPOCH(z)``. Both are
combinational from registers that change at the end of a copy or deciding
cycle, so like the ``zone_<field>`` outputs they carry the new values from
cycle ``t + 1`` after a copy in cycle ``t`` and from ``d + 1`` after a record
decided in ``d``. The noise statistics take both with their other fields at a
sector's commit (Noise statistics, Gear shifting).

A software write to a noise register of staging bank ``z`` that meets a
noise-statistics record of zone ``z`` touches different state: the write
changes the staging bank and sets ``NS_WRITTEN(z)``, and the record changes
the live bank and steps ``RECORDS(z)``, both at the end of the same cycle.
The live values and the count that the record produced hold until the next
copy of zone ``z``, which restarts the zone with the written values.

Collisions
----------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - ZONE_UPDATE write whose access phase is the ``sos_pulse`` cycle of
       that zone
     - The copy in that cycle depends only on the bit pending before the
       write. The written bit stays pending and is copied at the next sector
       of the zone.
   * - staging write whose access phase is the copy cycle
     - The copy takes the value before the write. The written value stays in
       the staging bank and reaches the live bank at the next copy.
   * - staging write while an update is pending
     - The write is part of the copy if its access phase ends before the
       copy cycle.
   * - record decided in the cycle its zone is copied
     - The copy wins and the record is discarded.
   * - record whose zone was copied after its sector started
     - The record is discarded.
   * - software write that meets a write-back
     - Software writes only staging banks and records change only live
       banks, so both take effect. The next copy overwrites the record's
       values.
   * - APB read of a live bank with its setup phase in the cycle the bank
       changes (copy cycle or deciding cycle)
     - The old value is returned. A read with its setup phase one cycle
       later returns the new one.
   * - record and result in the same cycle
     - The record is decided in the next cycle, as above.
   * - IRQ_RAW clear in the cycle of an event of the same bit
     - The bit stays set.
   * - COUNT_CLEAR in the cycle of a counted event
     - The counter reads 1.
   * - NS_WITHHELD clear in the cycle of a withheld record of the same zone
     - The bit stays set.
   * - noise-register write to staging bank ``z`` in the deciding cycle of
       a noise record of zone ``z``
     - Both take effect, see Noise gear and epoch.
   * - noise-register write to staging bank ``z`` in the copy cycle of
       zone ``z``
     - The copy is a restart only if ``NS_WRITTEN(z)`` was already set. The
       write sets the flag again for the next copy.

Status events
-------------

.. list-table::
   :header-rows: 1

   * - port
     - source
     - IRQ_RAW bit
   * - ``res_valid`` with ``res_code``
     - framer
     - SECTOR, and SYNC_MISS, ABORT or ABORT_EARLY for codes 1, 2 and 3
   * - ``evt_alternate``
     - framer
     - ALTERNATE
   * - ``evt_al_overflow``
     - aligner ``evt_overflow``
     - AL_OVERFLOW
   * - ``evt_llr_overflow``
     - detector bank
     - LLR_OVERFLOW
   * - ``evt_llr_drop``, ``evt_llr_drop_tag``
     - detector bank
     - LLR_DROP, tag in DROP_TAGS
   * - ``evt_pool_exhausted``, ``evt_pool_tag``
     - detector bank
     - POOL_EXHAUSTED, tag in DROP_TAGS
   * - ``evt_adc_gap``
     - front end
     - ADC_GAP
   * - ``evt_eq_saturation``
     - equalizer ``evt_saturation``
     - EQ_SATURATION
   * - ``evt_ext_drop``, ``evt_ext_drop_tag``, ``evt_ext_length``,
       ``evt_ext_length_tag``
     - extrinsic input
     - EXT_DROP, EXT_LENGTH, tags in RP_EXT_TAGS
   * - ``evt_replay_start``, ``evt_replay_tag``
     - extrinsic input
     - tag in RP_EXT_TAGS
   * - ``evt_replay_done``
     - replay LLR output
     - REPLAY_DONE
   * - ``evt_slot_lost``, ``evt_not_replayable`` (two bits, a count)
     - sample buffer
     - SLOT_LOST, NOT_REPLAYABLE
   * - ``rp_slots``, ``rp_slot_tags``
     - sample buffer
     - RP_SLOTS and RP_SLOT_TAGS, read as they are
   * - ``evt_freq_sat``, ``evt_phase_sat``
     - timing recovery
     - FREQ_SAT, PHASE_SAT
   * - ``evt_ta``
     - front end
     - TA, and TA_COUNT counts it
   * - ``evt_ns_done``, ``evt_ns_discard``
     - noise statistics ``evt_done``, ``evt_discard``
     - NS_DONE, NS_DISCARD
   * - ``evt_ns_withheld`` with ``ns_stat_zone``
     - noise statistics ``evt_withheld``
     - NS_WITHHELD, the zone's bit of NS_WITHHELD and its
       NS_WITHHELD_COUNT

The framer's ``evt_sync_miss``, ``evt_abort`` and ``evt_abort_early`` are the
same events as its results and are not connected.

Reset
-----

Reset returns every register, both banks of every zone, the update bits, the
generations, the sector table, the record holders, the noise flags, record
counts and epochs to their reset values. A
record or result that was waiting is lost. The first sector after the release
starts with the reset banks unless software has requested a copy.

RAM wrappers
------------

Every RAM of the design is a ``wrc_ram_sp`` (one port) or a ``wrc_ram_1r1w``
(one write port and one read port). Both take the parameters ``DEPTH`` and
``WIDTH`` and have no reset of their contents.

.. list-table::
   :header-rows: 1

   * - port
     - ``wrc_ram_sp``
     - ``wrc_ram_1r1w``
   * - ``clk``, ``rst_n``
     - in
     - in
   * - ``rd_en``, ``wr_en``
     - in, at most one of them high
     - in, independent
   * - ``addr``
     - in, ``$clog2(DEPTH)`` bits
     -
   * - ``wr_addr``, ``rd_addr``
     -
     - in, ``$clog2(DEPTH)`` bits each
   * - ``wr_data``
     - in, ``WIDTH`` bits
     - in, ``WIDTH`` bits
   * - ``rd_data``
     - out, ``WIDTH`` bits
     - out, ``WIDTH`` bits

A read in cycle ``t`` gives its word on ``rd_data`` in cycle ``t + 1``.
``rd_data`` is defined only in that cycle, so a unit that needs the word later
registers it. A write in cycle ``t`` is seen by reads from cycle ``t + 1`` on.
A read of ``wrc_ram_1r1w`` in the cycle that writes the same address returns
the old word. ``wrc_ram_sp`` takes one access a cycle, so it has no such case.
While ``rst_n`` is low every access is ignored and the contents are kept.

An array of at most 4,096 bits is built of flip-flops. A larger one is tiled
from ASAP7 fake macros: ``wrc_ram_sp`` from fakeram7_256x256,
fakeram7_64x256, fakeram7_2048x39, fakeram7_256x32 or fakeram7_128x64, and
``wrc_ram_1r1w`` from fakeregfile_128x64, fakeregfile_64x64 or
fakeregfile_32x46. The wrapper takes the macro with the smallest total area
for the array, counting 100 um2 of placement halo per instance, and tiles it
in depth (rows selected by the high address bits) and in width (the last
column padded). The read row is registered with the read, and the macro
outputs of that row go through a multiplexer to ``rd_data``, about 0.22 ns
after the clock edge plus the multiplexer. A 3,584 by 256 array takes 14
fakeram7_256x256, and a 1,024 by 53 array 8 fakeregfile_128x64. The
simulation models of the macros are in ``rtl/macros`` and listed in
``rtl/macros.f``. Synthesis reads them as black boxes and the flow takes the
macros' LEF and liberty files.

Checks
------

The bound checker of ``wrc_regs`` asserts that ``s_apb_pready`` is high only
in an access phase and low from the second cycle of a reset on, that
``s_apb_pslverr`` comes only with ``s_apb_pready``, that the master holds
address, direction, data and strobes through the access phase, and that
``irq`` equals the OR of IRQ_RAW and IRQ_MASK and is low from the second cycle
of a reset on. For the banks it asserts that only a ``sos_pulse`` copies a
bank, at most one a cycle, that a live bank changes only by a copy or an
applied record and a staging bank only by a write, that no record is applied
in the cycle of a copy of its zone, that no noise record is applied for a SEQ
whose last start found it without a result, that a generation steps by one with each
copy, that an update request is never lost, and that a noise record count
and epoch change only by a restart or an applied noise record. The checker of
the RAM
wrappers asserts one access a cycle on ``wrc_ram_sp``, known enables, and
known addresses below ``DEPTH`` on every access.

Verification
------------

``make test-regs_unit`` runs the unit testbench of ``wrc_regs``. It takes the
register list, reset values and field masks from ``sw/wrc_regs.h`` and the
access types from this specification, and checks every register's reset value
and access type, every undefined and unaligned address, partial strobes, the
copy at a sector start and not before, every collision of the table above,
the cycle in which an applied record becomes visible, records discarded after
a copy, after a failed sector and with write-back off, noise records of a
SEQ started twice without a result and a record dropped by the noise
statistics, the noise record count,
gear and epoch through restarts with writes in and around the copy cycle and
in the deciding cycle of a noise record, eight sectors in flight
over alternating zones, both overruns, every interrupt source with mask and
clear, the counters, and a reset in the middle of an access followed by an
access in the first cycle after it. ``make test-regs_ram`` runs both wrappers
at several sizes against a behavioural array with random traffic, including
reads of the word written in the same cycle and accesses during reset.
``make test-regs_map`` checks that the tables of the interface specification
and the C header agree on every address, reset value, field position and
interrupt bit.

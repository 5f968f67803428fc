Data path overview
==================

Watershed-RDC runs on one clock (``clk``, 575 MHz, 1,739 ps) with one synchronous
active-low reset (``rst_n``). Samples travel from unit to unit as stream words
that carry their data, a per-lane erasure flag and a sideband word. The sample
path has no backpressure: a word is presented for exactly one cycle with its
``*_valid`` high, and every unit accepts it.

Internal streams
----------------

.. list-table::
   :header-rows: 1

   * - stream
     - producer to consumer
     - lanes x width
     - fields
   * - ``fe_*``
     - wrc_frontend to wrc_timing
     - 4 x 8 (ADC code times 4, two fraction bits)
     - ``fe_valid``, ``fe_data``, ``fe_erase``, ``fe_sb``, ``fe_afe_step``
   * - ``tr_*``
     - wrc_timing to wrc_equalizer
     - 5 x 8, ``tr_count`` of 3, 4 or 5 valid lanes
     - ``tr_valid``, ``tr_count``, ``tr_data``, ``tr_erase``, ``tr_track``,
       ``tr_sb``
   * - ``eq_*``
     - wrc_equalizer to wrc_aligner
     - 5 x 8 equalized, 5 tentative decisions, ``eq_count`` of 3, 4 or 5
       valid lanes
     - ``eq_valid``, ``eq_count``, ``eq_data``, ``eq_dec``, ``eq_sb``,
       ``eq_desc``
   * - ``al_*``
     - wrc_aligner to wrc_framer
     - 4 x 8 equalized, 4 tentative decisions
     - ``al_valid``, ``al_data``, ``al_dec``, ``al_sb``, ``al_desc``
   * - ``fr_*``
     - wrc_framer to wrc_detector_bank
     - 4 x 8 equalized, realigned
     - ``fr_valid``, ``fr_data``, ``fr_sb``, ``fr_desc``

Lane 0 holds the earliest sample of a word and sits in the least significant
bits. Samples are two's complement. After the equalizer an erased sample is
carried as the code -128 (``8'h80``), and valid samples saturate to plus or
minus 127, so no separate erasure flag is needed downstream.

Sideband word
-------------

Every stream word carries ``*_sb`` of ``WRC_SB_W`` bits (``rtl/wrc_defs.vh``).

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - SOS
     - 0
     - first word of a sector (read gate seen high)
   * - EOS
     - 1
     - before the framer, first word after the read gate fell; at the framer
       output, the last word of the sector's stream
   * - HEAD
     - 2
     - framer output word holding samples before codeword bit 0
   * - CWS
     - 3
     - framer output word whose lane 0 holds codeword bit 0
   * - CWE
     - 4
     - framer output word holding the last codeword bit (or, on an abort,
       the last received bit)
   * - TAIL
     - 5
     - framer output word holding only bits past the codeword
   * - ABORT
     - 6
     - with CWE or EOS at the framer output, the read gate fell early
   * - LAST
     - 8:7
     - with CWE, the lane of the last codeword (or last received) bit
   * - SEQ
     - 11:9
     - sector sequence number, counts read-gate rises modulo 8
   * - ZONE
     - 13:12
     - zone sampled at the read-gate rise
   * - TAG
     - 21:14
     - sector tag sampled at the read-gate rise

SEQ, ZONE and TAG are valid on every word of a sector. A unit acts on a sector
boundary when the marker reaches it and never by counting cycles against
another unit.

Every sector produces at least one word on every stream up to the framer
input, with SOS on its first word and EOS on its last, however early its read
gate falls. A sector whose gate falls before the aligner starts accepting
samples leaves the aligner as one word that carries both SOS and EOS with every
lane erased. Between sectors the front end and the timing unit keep streaming,
because the aligner takes a flush of samples after each gate fall. The framer
reports one result for every SEQ it sees (hit without abort, sync miss, or
abort), so that ``wrc_regs`` can settle every write-back record.

Sector numbering and coefficient commits
----------------------------------------

``wrc_regs`` holds, for each of the four zones, a staging bank written by
software and a live bank read by the units. Each adapting unit commits its
fields of the live bank of the sector's zone when that sector's SOS word
reaches it, and at the sector's end it hands its working values to
``wrc_regs`` as a write-back record tagged with the sector's SEQ. The exact
rules are in the register chapter.

Sector descriptor
-----------------

The ``eq_desc``, ``al_desc`` and ``fr_desc`` buses (``WRC_DESC_W`` bits) are
valid on the SOS word of their stream. They carry the GPR target the equalizer committed
for the sector (g1 in bits 7:0 and g2 in bits 15:8, two's complement, six
fraction bits), so that the detector always uses the target that shaped the
sector's samples. The equalizer's target adaptation changes only its working
target within the sector. The framer adds the codeword length in bits (31:16) and the
detector start state (35:32), the last four bits of the alternate mark, with
the most recent bit in bit 32.

Equalized sample scale
----------------------

The equalizer targets the ideal sample ``32 * (a[k] + g1 * a[k-1] + g2 * a[k-2])``,
where ``a[k]`` is +1 for bit 1 and -1 for bit 0. Every unit that forms an
ideal level (the tentative detector, the timing and DC loops, the detector and
the noise statistics) uses this scale.

Loop errors from the equalizer
------------------------------

The equalizer sits ahead of the aligner, so every loop that takes its error
from the equalized samples sees a constant delay, whatever the aligner
backlog. The equalizer forms these errors itself from its samples and the
delay-matched tentative decisions, and hands each consumer one record for
every ``eq_*`` word.

.. list-table::
   :header-rows: 1

   * - record
     - to
     - fields
   * - ``te_*``
     - wrc_timing, tracking detector
     - ``te_valid``, ``te_seq``, ``te_error``, ``te_count``
   * - ``dd_*``
     - wrc_frontend, decision-directed DC and AGC loops
     - ``dd_valid``, ``dd_seq``, ``dd_dc_error``, ``dd_agc_error``

Only samples after the end of acquisition (``tr_track``) whose filter span
holds no erased sample enter these errors and the LMS, so an asperity, which
the front end marks as erasures, freezes every loop downstream of the front
end for the samples it touches. The framer searches the mark in the tentative
decisions that the aligner carries with the samples (``al_dec[i]`` is 1 for
bit 1, whose ideal NRZ level is +1).

Configuration and status ports
------------------------------

A unit takes its global settings on inputs named ``cfg_<field>`` and its
zone-banked settings on inputs named ``zone_<field>``, which hold all four
zones side by side with zone 0 in the least significant bits. The unit latches
the zone it needs when the sector's SOS word reaches it. A unit that writes
back drives ``wb_valid`` for one cycle with ``wb_seq`` (the sector's SEQ) and
its working values on ``wb_<field>``. Status events are one-cycle pulses named
``evt_<name>``, which ``wrc_regs`` turns into sticky status bits, counters and
interrupts. The framer reports each sector's outcome on ``res_valid``,
``res_seq`` and ``res_code`` (0 for a sync hit completed without abort, 1 for a
sync miss, 2 for an abort after codeword bit 0, 3 for an abort before it).

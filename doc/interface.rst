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

Extrinsic stream
----------------

An extrinsic packet names its sector in ``tuser[7:0]`` of its first beat. No
sector is held for replay in this release, so every packet names a sector
that is not buffered. Every beat is accepted and dropped, and the first beat
of each packet raises the EXT_DROP status bit. No replay packet is ever sent
on ``m_axis_rllr``.

The consumer of ``m_axis_rllr`` must not make its ``tready`` wait for the end
of an ``s_axis_ext`` packet. Acceptance of priors waits on replay dispatch,
which waits on space for the replay output, so such a consumer can deadlock
the two streams once replays are sent.

Requests that meet
------------------

A register write that meets a zone-bank copy or a write-back record, an
update request in a sector-start cycle and a read of a live bank as it
changes resolve as the collision table of the register chapter states
(Register banks and write-back, Collisions). Two extrinsic packets that name
one tag are both dropped today, in their order of arrival. A replay cannot
meet a new sector's slot allocation, because no slot is allocated in this
release.

Reset
-----

The block has one clock domain, and ``rst_n`` resets all of it. While
``rst_n`` is low, ``s_axis_ext_tready``, ``m_axis_llr_tvalid`` and
``m_axis_rllr_tvalid`` are low. ``s_apb_pready`` and ``irq`` are register
outputs, so they are low from the first clock edge at which ``rst_n`` is low
until the release, and the AFE codes take their reset values at that edge. An
APB access phase in the first cycle of a reset completes at that edge with the
data of its setup cycle, and the reset then overwrites its write, as the
register chapter states (APB access). A reset in the
middle of a sector ends it without a packet, empties every FIFO and leaves the
registers at their reset values. The first APB access and the first stream
transfer are accepted in the first cycle after the release.

Registers
---------

.. include:: registers.rst

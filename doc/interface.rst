Interface
=========

Hoheria-OFDMRX is delivered as two tops built from one core. Both run on one
clock, ``clk``, at 337.92 MHz (11 cycles per 30.72 Msps sample), with one
active-low reset, ``rst_n``. Everything seen at the ports and in the registers
is specified here. Numbers that apply to one variant only are marked.

.. list-table:: Variants
   :header-rows: 1
   :widths: 20 12 12 20 12

   * - Top
     - Streams
     - Carriers
     - Entries per carrier
     - Equalizer
   * - ``hoh_scanner_top``
     - 4
     - 2
     - 8
     - no
   * - ``hoh_receiver_top``
     - 2
     - 1
     - 4 (entry 0 serving)
     - yes

Stream *s* carries antenna *s* mod 2 of carrier floor(*s*/2). A cell number
``cell = 8 * carrier + entry`` (0 to 15) names an entry wherever the registers
or the record need one. The receiver uses cells 0 to 3 only.

Ports
-----

Common ports
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock, 337.92 MHz.
   * - ``rst_n``
     - in
     - 1
     - Reset, asserted low asynchronously, released through a two-flop
       synchronizer inside the top.
   * - ``pps_i``
     - in
     - 1
     - 1PPS strobe, asynchronous to ``clk``. The rising edge is the event.
       High and low times must each be at least 2 cycles.
   * - ``irq_o``
     - out
     - 1
     - Interrupt, active-high level (see Interrupts).

Sample ports
~~~~~~~~~~~~

One AXI4-Stream slave per stream, ``s_axis_rx<s>_*`` with *s* = 0 to 3 on the
scanner and 0 to 1 on the receiver.

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``s_axis_rx<s>_tvalid``
     - in
     - 1
     - Beat valid.
   * - ``s_axis_rx<s>_tready``
     - out
     - 1
     - High exactly when the stream's carrier is out of reset, out of soft
       reset and enabled (``CTRL.ENABLE``), following a ``CTRL`` write within
       2 cycles.
   * - ``s_axis_rx<s>_tdata``
     - in
     - 32
     - [15:0] I, [31:16] Q, both signed 16-bit.
   * - ``s_axis_rx<s>_tuser``
     - in
     - 1
     - [0] converter overflow for this beat.

AXI4-Lite slave
~~~~~~~~~~~~~~~

Full AXI4-Lite channel set, 20-bit address, 32-bit data, prefix ``s_axil_``.

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1, 1
     - Write address handshake.
   * - ``s_axil_awaddr``
     - in
     - 20
     - Byte address. Bits [1:0] are ignored.
   * - ``s_axil_awprot``
     - in
     - 3
     - Accepted and ignored.
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1, 1
     - Write data handshake.
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data.
   * - ``s_axil_wstrb``
     - in
     - 4
     - Must be ``4'b1111``. Any other value gives SLVERR and no effect.
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1, 1
     - Write response handshake.
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY (``2'b00``) or SLVERR (``2'b10``).
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1, 1
     - Read address handshake.
   * - ``s_axil_araddr``
     - in
     - 20
     - Byte address. Bits [1:0] are ignored.
   * - ``s_axil_arprot``
     - in
     - 3
     - Accepted and ignored.
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1, 1
     - Read data handshake.
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data. Zero with SLVERR.
   * - ``s_axil_rresp``
     - out
     - 2
     - OKAY or SLVERR.

The slave holds one write and one read in progress. AW and W are accepted in
either order. It performs at most one register access per cycle, and when a
read and a write are ready in the same cycle the write is performed first, so
a read of the same address returns the written value. A read responds within
16 cycles of its AR handshake. A write responds within 16 cycles of its later
handshake, except a write to ``CELL_CMD``, whose B response follows the
command's application (within 24 cycles), so that ``CELL_CMD_STATUS`` read
after the response shows its result.

AXI4 master
~~~~~~~~~~~

Write channels only, prefix ``m_axi_``. There are no read channels (no AR and
no R signals) on either top.

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Value or function
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - Write address handshake.
   * - ``m_axi_awid``
     - out
     - 4
     - Always 0.
   * - ``m_axi_awaddr``
     - out
     - 40
     - Burst address, always a multiple of 64.
   * - ``m_axi_awlen``
     - out
     - 8
     - Always 7 (8 beats).
   * - ``m_axi_awsize``
     - out
     - 3
     - Always 3 (8 bytes).
   * - ``m_axi_awburst``
     - out
     - 2
     - Always INCR (``2'b01``).
   * - ``m_axi_awlock``
     - out
     - 1
     - Always 0.
   * - ``m_axi_awcache``
     - out
     - 4
     - Always ``4'b0011``.
   * - ``m_axi_awprot``
     - out
     - 3
     - Always ``3'b000``.
   * - ``m_axi_awqos``
     - out
     - 4
     - Always 0.
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1, 1
     - Write data handshake.
   * - ``m_axi_wdata``
     - out
     - 64
     - Little endian. The byte at the burst address is bits [7:0] of beat 0.
   * - ``m_axi_wstrb``
     - out
     - 8
     - Always ``8'hff``.
   * - ``m_axi_wlast``
     - out
     - 1
     - High on beat 7.
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1, 1
     - Write response handshake. ``bready`` is low in reset and in the first
       cycle after it, and high from then on.
   * - ``m_axi_bid``
     - in
     - 4
     - Ignored.
   * - ``m_axi_bresp``
     - in
     - 2
     - OKAY advances the pointer. Any other response is an error.

A burst never crosses a 4 KB boundary, because it is 64 bytes long and 64-byte
aligned. The master has at most one burst outstanding. It drives the W beats
of a burst only after that burst's AW handshake, and it raises ``awvalid`` of
the next burst no earlier than 4 cycles after the B handshake of the previous
burst. ``awvalid`` and ``wvalid`` stay
high with stable payload until accepted.

Equalized element stream (receiver)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``hoh_receiver_top`` adds one AXI4-Stream master, prefix ``m_axis_eq_``.

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``m_axis_eq_tvalid``, ``m_axis_eq_tready``
     - out, in
     - 1, 1
     - Element handshake.
   * - ``m_axis_eq_tdata``
     - out
     - 128
     - One equalized resource element, fields below.
   * - ``m_axis_eq_tuser``
     - out
     - 2
     - [0] drop (a beat that ends a symbol cut short by a soft reset), [1] invalid.
   * - ``m_axis_eq_tlast``
     - out
     - 1
     - High on the last beat of each symbol.

.. list-table:: ``m_axis_eq_tdata`` fields
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - ``L0_I``
     - Layer 0 estimate, in-phase, signed, 8,192 = 1.0.
   * - [31:16]
     - ``L0_Q``
     - Layer 0 estimate, quadrature, same scale.
   * - [47:32]
     - ``L1_I``
     - Layer 1 estimate, in-phase. Zero in MRC mode.
   * - [63:48]
     - ``L1_Q``
     - Layer 1 estimate, quadrature. Zero in MRC mode.
   * - [79:64]
     - ``L0_SINR``
     - Post-equalizer SINR of layer 0, signed, 1/256 dB.
   * - [95:80]
     - ``L1_SINR``
     - Post-equalizer SINR of layer 1, signed, 1/256 dB. Zero in MRC mode.
   * - [107:96]
     - ``SUBCARRIER``
     - Logical subcarrier k, signed (k = 0 is DC).
   * - [111:108]
     - ``SYMBOL``
     - Symbol within the slot, 0 to 6 (normal prefix) or 0 to 5 (extended).
   * - [116:112]
     - ``SLOT``
     - Slot within the radio frame, 0 to 19.
   * - [117]
     - ``MRC``
     - Equalizer mode of this element, 0 MMSE, 1 MRC.
   * - [127:118]
     - reserved
     - Zero.

Estimates are scaled so that a symbol sent at the energy per element of the
cell's reference signal has unit mean power. While cell 0 is in TRACK, the
stream carries every symbol of its downlink subframes, in time order, and
within a symbol the 12 N\ :sub:`RB` occupied subcarriers in ascending k (k = -6 N\ :sub:`RB` to
-1, then 1 to 6 N\ :sub:`RB`), one element per beat. Elements at reference
signal, PSS and SSS positions are equalized like data elements, and their
positions follow from the cell identity. ``tuser[1]`` is set on every element
of a symbol whose own window read an invalid sample.

When cell 0 goes from TRACK to LOST the stream stops, and only the reference
symbols of the cell are transformed, as for any other tracked cell, so the
cell is still measured and reported and can lock again. No data window of the
cell is queued while it is in LOST, and one queued before the loss is
transformed and discarded. When the cell is back in TRACK its data windows are
queued again from the next window, and the stream restarts with the first
valid reference symbol as after table-ready (see Held symbols).

Equalization
^^^^^^^^^^^^

For each element the channel H is a 2 x 2 matrix (receive antenna a, port p).
At a reference symbol whose window is valid, H of each antenna and port is the
least-squares estimate at that port's pilots, interpolated linearly in the
resource-element index between the two neighbouring pilots of the port, and
held flat beyond the outer pilots. The resource-element index is the one of
the channel estimator, with DC half way between k = -1 and k = 1. A data
symbol l between the reference symbols r0 and r1 uses

    H = H(r0) + w(l) (H(r1) - H(r0))

with w(l) from the nominal symbol start times.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Prefix
     - w(l)
   * - Normal, symbols 1 to 3
     - (2,208 + 2,192 (l - 1)) / 8,784, so 0.2514, 0.5009 and 0.7505
   * - Normal, symbols 5 and 6
     - 1/3 and 2/3
   * - Extended, symbols 1, 2 and 4, 5
     - 1/3 and 2/3

A reference symbol uses its own estimate. The noise variance is

    sigma^2 = P 10^(-SINR/10)

where P is the mean |H|^2 over the pilots of both antennas and ports of the
reference symbol r1 (the symbol's own estimate for a reference symbol, the one
used otherwise). SINR is the ``sinr`` of the last record of cell 0 without
``NO_MEAS`` that was released by the end of the window of that same reference
symbol. A record counts when its ``last_index`` plus L\ :sub:`bw` is at most
the last sample index of that window, where L\ :sub:`bw` is D\ :sub:`bw` in
samples rounded down. The indices are compared whole, modulo 2^48, so a record
counts however long ago it was released. A record released after the window
never applies to the elements that take P from it, however late they are
equalized, so the element SINR depends only on the input samples. Before the first such record, and after
the entry's generation changes or its carrier is soft reset, 30 dB is used.

.. list-table:: Record lag in samples
   :header-rows: 1
   :widths: 30 30

   * - Bandwidth
     - L\ :sub:`bw`
   * - 1.4 MHz
     - 308
   * - 3 MHz
     - 628
   * - 5 MHz
     - 1,314
   * - 10 MHz
     - 2,862
   * - 15 MHz
     - 5,061
   * - 20 MHz
     - 7,493

With ``EQ_CTRL.MODE`` = 0 (MMSE, two layers on ports 0 and 1) and
G = H\ :sup:`H` H + sigma^2 I, layer l is

    x(l) = [G\ :sup:`-1` H\ :sup:`H` y](l) / b(l), with b(l) = 1 - sigma^2 [G\ :sup:`-1`](l, l)

and its SINR is b(l) / (1 - b(l)). With ``MODE`` = 1 (MRC, one layer on port 0)
and h the port-0 column of H, the layer is h\ :sup:`H` y / |h|^2 and its SINR is
|h|^2 / sigma^2. SINR is coded as round(2,560 log10 SINR), the code of the
record's SINR field, saturated to -32,767 to +32,767. Against these formulas,
evaluated on the equalizer's own H and sigma^2, every element's SINR code lies
within 16/256 dB for MMSE element SINRs from -2.4 to 28.3 dB (``make
test-eq_backpressure``, ``make test-eq_bandwidth`` and the other ``eq_*``
tests). Lower element SINRs, as in a deep fade, are not held to a limit.
Estimates saturate at the 16-bit range.
``EQ_CTRL`` is shadowed, so a mode change applies from the first symbol of
the next radio frame, and every element carries the mode it was equalized
with.

Held symbols
^^^^^^^^^^^^

A data symbol is held until the reference symbol after it has been received
on both antennas, and the held symbols (at most three) are then sent before
that reference symbol. When the following reference symbol lies in a subframe
outside the cell's mask, a data symbol is equalized at once. When the
following reference symbol is invalid, or one of its windows is dropped, the
held symbols are equalized with the last valid estimate and no time
interpolation, and an invalid reference symbol is sent the same way with
``tuser[1]`` set. When the reference symbol before held symbols was invalid or
dropped and the following one is valid, the held symbols use the following
estimate alone.

The following symbols are not sent: a symbol either of whose windows was
dropped, a symbol whose antenna-0 window was not transformed for the stream
(cell 0 entered TRACK between its two windows), a symbol before the first
valid reference symbol after cell 0 entered TRACK, and held symbols when cell
0 leaves TRACK, changes generation or its carrier is soft reset. A reference
symbol left out for its antenna-0 window counts as a dropped one for the held
symbols around it. The equalizer keeps six symbol buffers, enough
for the held symbols, the reference symbol and those that arrive while they
are sent. A symbol that finds no free buffer is discarded (see Backpressure).

When cell 0 leaves TRACK or changes generation, its held and queued symbols
are discarded, and a symbol whose equalization has begun is sent whole. Every
symbol is equalized with the prefix, subframe mask, pilots and SINR of the
generation whose windows it was captured from, never with those of a cell
seeded into the entry later.

Backpressure
^^^^^^^^^^^^

Backpressure is absorbed by a FIFO of 1,200 beats, one symbol at 20 MHz, and
the equalizer never stalls the rest of the chain. A symbol enters the FIFO
whole or not at all: when its first element finds fewer free places than
12 N\ :sub:`RB`, the whole symbol is discarded, ``EQ_DROPS`` counts it and
``IRQ.EQ_DROP`` is raised. A symbol that finds no free symbol buffer is
discarded and counted the same way. Every symbol on the stream is therefore
complete and ends with exactly one ``tlast`` beat, except after a soft reset
(see Reset).

Sample ports
------------

Tick and index
~~~~~~~~~~~~~~

Each carrier has its own tick at its sample rate fs, with P cycles per tick
period (table below). Both antennas of a carrier share its tick and its 48-bit
sample index. At 15 MHz the period lengths repeat 15, 15, 14, starting with
the period of the first index.

.. list-table:: Bandwidth codes
   :header-rows: 1
   :widths: 10 12 10 8 14 10 14

   * - Code
     - Bandwidth
     - fs (Msps)
     - N
     - P (cycles)
     - h
     - Frame (samples)
   * - 0
     - 1.4 MHz
     - 1.92
     - 128
     - 176
     - 88
     - 19,200
   * - 1
     - 3 MHz
     - 3.84
     - 256
     - 88
     - 44
     - 38,400
   * - 2
     - 5 MHz
     - 7.68
     - 512
     - 44
     - 22
     - 76,800
   * - 3
     - 10 MHz
     - 15.36
     - 1024
     - 22
     - 11
     - 153,600
   * - 4
     - 15 MHz
     - 23.04
     - 1536
     - 15, 15, 14
     - 7
     - 230,400
   * - 5
     - 20 MHz
     - 30.72
     - 2048
     - 11
     - 5
     - 307,200

When a carrier starts (``ENABLE`` set while out of soft reset), its index is
loaded from ``CAR_PRELOAD``. The first beat accepted on antenna 0 after the
start, in cycle t0, receives index ``CAR_PRELOAD`` and fixes the tick phase.
The period of that index is taken to have begun at cycle t0 - h, so later
beats are expected mid-period. Periods then follow back to back. A beat
receives the index of the tick period in which it is accepted, where period n
is the cycles c with tick(n) <= c < tick(n + 1). The period is the rule, so a
beat keeps its index from h cycles before to P - 1 - h cycles after its
nominal mid-period cycle. The jitter tolerance guaranteed at every bandwidth
is floor(P/2) - 1 cycles either side (87, 43, 21, 10, 6 and 4 cycles), which
leaves one spare cycle at the early end of every period and at both ends of
the odd periods (11 and 15 cycles). Beats accepted on antenna 1 before the
first beat of antenna 0 are discarded and counted in ``STREAM_DISCARDS``. An
antenna 1 beat accepted in cycle t0 itself is kept and receives index
``CAR_PRELOAD``.

Indices count modulo 2^48. Every phase the hardware applies follows the
index counted on from ``CAR_PRELOAD`` without the wrap, so the wrap leaves no
trace in the measurements or the element stream. The 10 ms frame counter of
the carrier starts at the period of index ``CAR_PRELOAD`` and wraps after
every frame of samples (table above), so the first wrap is at the tick of
``CAR_PRELOAD`` + frame. Shadowed registers apply at this wrap.

Written values
~~~~~~~~~~~~~~

Every index of a running carrier is written exactly once to each of its
streams, when its period closes. The capture word is 16-bit I, 16-bit Q and an
invalid flag.

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Case
     - Written
     - Counter
   * - One beat, ``tuser[0]`` = 0
     - Its I and Q, valid.
     - none
   * - One beat, ``tuser[0]`` = 1
     - Its I and Q, invalid.
     - ``STREAM_OVERFLOWS``
   * - No beat in the period (gap)
     - Zero, invalid.
     - ``STREAM_GAPS``
   * - Further beats in a period already holding one (overrun)
     - First beat's I and Q, invalid. Each further beat is discarded.
     - ``STREAM_OVERRUNS``, once per discarded beat

An overrun beat counts as an overrun only, whatever its ``tuser[0]``. An index
is never skipped or repeated, so a gap or overflow never shifts time. Any window
that reads an invalid sample is marked invalid.

A window that starts before the carrier's first sample since it was last
enabled or left soft reset reads invalid zero samples there, as in a gap, so a
cell seeded with such a window coasts that slot.

1PPS
~~~~

``pps_i`` passes through a two-flop synchronizer, a fixed delay of
``PPS_SYNC_DELAY`` = 2 cycles. Let cycle k be the cycle in which ``pps_i``
rises, so that the first synchronizer flop samples it high at the end of
cycle k. Each running carrier captures the index n of the tick period that
contains cycle k and the phase k - tick(n) in cycles (0 to P - 1). The
synchronizer delay is removed by the design, also where that moves the edge
into the previous period. The
capture also takes the carrier's PPS count, which is advanced by one at each
captured edge. The latest capture and the one before it are readable
(``PPS0_*`` and ``PPS1_*``), at most 8 cycles after k, and ``IRQ.PPS<c>`` is
raised. Edges before the carrier's first beat are ignored.

A start clears the count and voids the earlier captures. No record uses them,
and ``PPS0_COUNT`` and ``PPS1_COUNT`` read zero until the first and the second
new capture. The first capture after a start therefore has count 1, and from
the second on ``PPS1_COUNT`` is ``PPS0_COUNT`` - 1. The index and phase words
are not cleared by a start and hold earlier values until the new captures
replace them.

The time of sample n is taken as tick(n). The PPS-relative time of a frame
start in the record is then
(``pps_offset`` + ``frame_frac``/256)/fs - ``pps_phase``/337.92 MHz.

Register map
------------

Conventions
~~~~~~~~~~~

The 20-bit byte address space is divided into regions. An address outside
every region, a carrier, cell or table absent from the variant, a word beyond
a table's length, or a reserved offset inside a region gives SLVERR, with read
data zero and no effect.

.. list-table:: Regions
   :header-rows: 1
   :widths: 26 30 44

   * - Base
     - Size
     - Contents
   * - ``0x00000``
     - 4 KB
     - Global control, status, interrupts, FFT occupancy, ring, snapshot
   * - ``0x01000 + 0x1000*c``
     - 4 KB per carrier
     - Carrier c configuration, status, PPS captures, counters
   * - ``0x04000 + 0x40*cell``
     - 64 B per cell, 16 cells
     - Cell table status, seed values and command
   * - ``0x08000``
     - 336 x 8 B
     - SSS candidate table
   * - ``0x09000``
     - 3 x 8 B
     - Root sign table
   * - ``0x10000 + 0x1000*cell``
     - 4 KB per cell, 16 cells
     - Pilot table, 1,000 words used

Access types:

- RW: read and write.
- RO: read only. A write gives SLVERR.
- WO: write only. A read returns zero with OKAY.
- W1C: writing 1 clears a bit, writing 0 leaves it.
- RW/S: RW and shadowed. The written value is read back at once and applies
  at the owning carrier's next frame counter wrap (see Shadows).
- RW/E: RW, read by the carrier only when it starts.

Unused bits read zero and ignore writes. A write of a field value outside the
range given for it gives SLVERR and leaves the whole register unchanged.
Counters are 32-bit, RO, saturate at ``0xFFFF_FFFF`` and are cleared by reset
and by their carrier's soft reset.

Multi-word values are read as a group: reading the first word of a group
copies the other words of the group into a holding register, and later reads
of those words return the held copy. Groups are marked in the tables.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 18 7 14 52

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x000
     - ``VERSION``
     - RO
     - 0x0000_0100
     - [15:8] major 1, [7:0] minor 0.
   * - 0x004
     - ``BUILD``
     - RO
     - scanner 0x0000_0824, receiver 0x0003_0412
     - [2:0] streams, [5:4] carriers, [11:8] entries per carrier,
       [16] equalizer present, [17] receiver variant.
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [0] ``REPLICA_READY``: PSS replicas written. Search is held off until
       set. [5:4] ``RUNNING``: per carrier, started and first beat seen.
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - [1:0] ``ENABLE`` per carrier, [9:8] ``SOFT_RESET`` per carrier. The
       receiver has bits 0 and 8 only.
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Reads as ``IRQ_RAW`` AND ``IRQ_ENABLE``. Writing 1 clears the bit
       in ``IRQ_RAW`` whatever the enable.
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [11:0] one enable per interrupt bit.
   * - 0x028
     - ``IRQ_RAW``
     - RO
     - 0
     - Sticky event bits, set whatever the enables.
   * - 0x030
     - ``CELL_PENDING_MAP``
     - RO
     - 0
     - [15:0] one bit per cell in PENDING.
   * - 0x034
     - ``CELL_LOST_MAP``
     - RO
     - 0
     - [15:0] one bit per cell in LOST.
   * - 0x040
     - ``FFT_WINDOW``
     - RW
     - 3,379,200
     - Occupancy window in cycles (10 ms), 1,024 to 2^32 - 1.
   * - 0x044
     - ``FFT_BUSY``
     - RO
     - 0
     - FFT input cycles in the last completed window.
   * - 0x048
     - ``FFT_BUSY_PEAK``
     - RO
     - 0
     - Largest ``FFT_BUSY`` since reset.
   * - 0x04C
     - ``FFT_WINDOWS``
     - RO
     - 0
     - Completed windows since reset.
   * - 0x050
     - ``SEQ_NEXT``
     - RO
     - 0
     - [15:0] sequence number of the next record.
   * - 0x060
     - ``CP_CFG``
     - RW
     - 0x27B3_4000
     - [15:0] ``RHO``, U1.15, 1 to 32,768. [31:16] ``PREFIX_BIAS``, U0.16.
       Settings of the CP correlator (reset: rho 0.5, for 0 dB).
   * - 0x100
     - ``RING_BASE_LO``
     - RW
     - 0
     - [31:6] ring base address bits [31:6]. Bits [5:0] read zero.
   * - 0x104
     - ``RING_BASE_HI``
     - RW
     - 0
     - [7:0] ring base address bits [39:32].
   * - 0x108
     - ``RING_SIZE``
     - RW
     - 16
     - [15:0] records in the ring, 2 to 65,535.
   * - 0x10C
     - ``RING_WR``
     - RO
     - 0
     - [15:0] write pointer.
   * - 0x110
     - ``RING_RD``
     - RW
     - 0
     - [15:0] read pointer, 0 to ``RING_SIZE`` - 1.
   * - 0x114
     - ``RING_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``.
   * - 0x118
     - ``RING_STATUS``
     - RO
     - 0
     - [0] ``STOPPED`` on an error response, [2:1] ``BRESP`` of the last
       error response, kept after ``RING_CLEAR``, [3] ``BUSY`` (a burst
       outstanding), [4] ``FULL``.
   * - 0x11C
     - ``RING_CLEAR``
     - WO
     - 0
     - [0] write 1 to clear ``STOPPED`` and resume.
   * - 0x120
     - ``RING_FULL_DROPS``
     - RO
     - 0
     - Records dropped because the ring was full.
   * - 0x124
     - ``RING_STOP_DROPS``
     - RO
     - 0
     - Records dropped while the ring was disabled or stopped, including
       the record whose burst got the error.
   * - 0x128
     - ``RING_QUEUE_DROPS``
     - RO
     - 0
     - Records dropped because the record queue was full.
   * - 0x140
     - ``SNAP_ADDR_LO``
     - RW
     - 0
     - [31:6] snapshot address bits [31:6].
   * - 0x144
     - ``SNAP_ADDR_HI``
     - RW
     - 0
     - [7:0] snapshot address bits [39:32].
   * - 0x148
     - ``SNAP_CTRL``
     - RW
     - 0
     - [3:0] cell to snapshot. A cell absent from the variant gives SLVERR.
   * - 0x14C
     - ``SNAP_REQ``
     - WO
     - 0
     - [0] write 1 to request a snapshot.
   * - 0x150
     - ``SNAP_STATUS``
     - RO
     - 0
     - [0] ``BUSY``, [1] ``DONE``, [2] ``CANCELLED`` (of the last request).

The global counters ``RING_*_DROPS`` and the FFT registers are cleared by
reset only. ``RING_BASE_*`` and ``RING_SIZE`` give SLVERR when written while
``RING_CTRL.ENABLE`` is 1. ``RING_CTRL.ENABLE`` written from 0 to 1 sets
``RING_WR`` and ``RING_RD`` to 0, and gives SLVERR while ``RING_STATUS.BUSY``
is 1. ``SNAP_ADDR_*``, ``SNAP_CTRL`` and ``SNAP_REQ`` give SLVERR while
``SNAP_STATUS.BUSY`` is 1. ``FFT_BUSY`` counts the cycles in which the FFT
takes an input beat (``fft_busy_o`` of the FFT manual), which is the occupancy
that the FFT budget charges to a job: N/2 cycles for a job of N points, and
the pipeline latency is not counted. Windows run back to back from the end of
reset, and a write to ``FFT_WINDOW`` ends the current window without updating
``FFT_BUSY`` and starts a new one.

``CP_CFG`` holds the correlator's rho = SNR / (SNR + 1) and the prefix bias b
that goes with it, both defined in the CP correlator manual. The correlator
reads them at the first pair of every ``JOB_CP`` job, so a write applies from
the next job and never splits one job. The reset value is matched to 0 dB,
the acquisition SNR of the specification, and firmware can write the pair for
another SNR.

Carrier registers
~~~~~~~~~~~~~~~~~

Offsets from ``0x01000 + 0x1000*c``. Carrier 1 exists on the scanner only.

.. list-table::
   :header-rows: 1
   :widths: 9 20 7 12 52

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x000
     - ``CAR_BW``
     - RW/E
     - 0
     - [2:0] bandwidth code, 0 to 5.
   * - 0x004
     - ``CAR_PRELOAD_LO``
     - RW/E
     - 0
     - Index preload [31:0].
   * - 0x008
     - ``CAR_PRELOAD_HI``
     - RW/E
     - 0
     - [15:0] index preload [47:32].
   * - 0x00C
     - ``CAR_STATUS``
     - RO
     - 0
     - [0] ``ACTIVE`` (enabled, not in soft reset), [1] ``TICK`` (first beat
       seen), [2] ``SEARCHING``, [7:4] half-frames done in the current
       search cycle, [11:8] entries in CONFIRM.
   * - 0x010
     - ``CAR_INDEX_LO``
     - RO
     - 0
     - Group. Index of the open tick period [31:0].
   * - 0x014
     - ``CAR_INDEX_HI``
     - RO
     - 0
     - [15:0] index [47:32].
   * - 0x018
     - ``CAR_FRAMES``
     - RO
     - 0
     - Frame counter wraps since the carrier started.
   * - 0x020
     - ``SEARCH_CFG``
     - RW/S
     - 0x0000_0021
     - [0] ``SEARCH_EN``, [7:4] ``HALF_FRAMES``, 2 to 8.
   * - 0x024
     - ``DETECT_THRESHOLD``
     - RW/S
     - 0x0000_1D80
     - [23:0] minimum accumulated PSS metric for the peak list, unsigned,
       2^-16 units. The reset value holds the noise-only sums of the reset
       ``HALF_FRAMES`` below it. Firmware that changes ``HALF_FRAMES`` sets it
       from the table of the search manual (Detection threshold).
   * - 0x028
     - ``CONFIRM_CFG``
     - RW/S
     - 0x1400_0082
     - [1:0] ``CONFIRM_MAX``, 1 to 2, confirmations that start and place
       their windows on one PSS occurrence. [7:4] ``CP_SYMBOLS``, 1 to 14.
       [17:16] ``DUPLEX_HINT`` (0 both, 1 FDD, 2 TDD). [21:20]
       ``PREFIX_HINT`` (0 both, 1 normal, 2 extended). [31:24]
       ``PENDING_TIMEOUT`` in frames, 1 to 255.
   * - 0x02C
     - ``SSS_THRESHOLD``
     - RW/S
     - 0x0000_0200
     - [15:0] minimum SSS confidence, 1/256 dB (reset 2 dB).
   * - 0x030
     - ``BACKOFF``
     - RW/S
     - 0
     - [7:0] window backoff into the prefix, samples.
   * - 0x034
     - ``DL_MASK``
     - RW/S
     - 0x0000_0021
     - [9:0] downlink subframe mask given to TDD cells found by search,
       bit i for subframe i.
   * - 0x038
     - ``SSS_CFG``
     - RW/S
     - 0x0000_0001
     - [0] ``SMOOTH``, 1 for the PSS channel estimate of SSS detection
       taken jointly for the three roots over groups of adjacent
       subcarriers, 0 for the estimate element by element (SSS detector
       manual).
   * - 0x040
     - ``DLL_ACQ``
     - RW/S
     - 0x0800_4000
     - [15:0] ``KP``, [31:16] ``KI``, U0.16, delay loop, acquisition.
   * - 0x044
     - ``DLL_TRK``
     - RW/S
     - 0x0080_1000
     - Same fields, delay loop, tracking.
   * - 0x048
     - ``FLL_ACQ``
     - RW/S
     - 0x0800_4000
     - Same fields, frequency loop, acquisition.
   * - 0x04C
     - ``FLL_TRK``
     - RW/S
     - 0x0100_1000
     - Same fields, frequency loop, tracking.
   * - 0x050
     - ``LOCK_WINDOWS``
     - RW/S
     - 0x0000_2814
     - [7:0] ``LOCK_SLOTS``, [15:8] ``UNLOCK_SLOTS``, each 1 to 255.
   * - 0x054
     - ``LOCK_ERRORS``
     - RW/S
     - 0x0083_0010
     - [15:0] ``TIMING``, 1/256 sample. [31:16] ``FREQ``, 1/65,536
       subcarrier. Limits on the settled errors (below).
   * - 0x058
     - ``LOCK_SINR``
     - RW/S
     - 0
     - [15:0] minimum SINR, signed, 1/256 dB.
   * - 0x060
     - ``FIRSTPATH_CFG``
     - RW/S
     - 0x0000_4020
     - [7:0] ``PEAK_FRACTION``, 1/256 of the peak tap power. [15:8]
       ``NOISE_MULTIPLE``, 1/16 of the expected noise of a search-window
       tap.
   * - 0x064
     - ``NOISE_CFG``
     - RW/S
     - 0x0000_0020
     - [7:0] ``SPREAD_MULTIPLE``, 1/16 of the expected noise of a
       search-window tap.
   * - 0x080
     - ``PPS0_COUNT``
     - RO
     - 0
     - Group of 0x080 to 0x09C. Latest capture, PPS count.
   * - 0x084
     - ``PPS0_INDEX_LO``
     - RO
     - 0
     - Index [31:0].
   * - 0x088
     - ``PPS0_INDEX_HI``
     - RO
     - 0
     - [15:0] index [47:32].
   * - 0x08C
     - ``PPS0_PHASE``
     - RO
     - 0
     - [7:0] cycle phase.
   * - 0x090 to 0x09C
     - ``PPS1_*``
     - RO
     - 0
     - The capture before the latest, same layout.
   * - 0x0C0
     - ``EQ_CTRL``
     - RW/S
     - 0
     - Receiver, carrier 0 only. [0] ``MODE``, 0 MMSE (two layers),
       1 MRC (one layer, port 0).
   * - 0x0C4
     - ``EQ_DROPS``
     - RO
     - 0
     - Receiver only. Symbols discarded whole by the equalizer (no room in the
       FIFO or no free symbol buffer).
   * - 0x100 + 0x10*a
     - ``STREAM_GAPS``
     - RO
     - 0
     - Antenna a. Indices with no beat.
   * - 0x104 + 0x10*a
     - ``STREAM_OVERRUNS``
     - RO
     - 0
     - Antenna a. Beats discarded as overruns.
   * - 0x108 + 0x10*a
     - ``STREAM_OVERFLOWS``
     - RO
     - 0
     - Antenna a. Beats with ``tuser[0]`` set.
   * - 0x10C + 0x10*a
     - ``STREAM_DISCARDS``
     - RO
     - 0
     - Antenna a. Beats discarded before the carrier's first beat.
   * - 0x140
     - ``DEADLINE_DROPS``
     - RO
     - 0
     - Jobs of this carrier dropped at their deadline.
   * - 0x144
     - ``CONFIRM_STARTS``
     - RO
     - 0
     - Entries taken into CONFIRM.
   * - 0x148
     - ``CONFIRM_REJECTS``
     - RO
     - 0
     - Confirmations ended in FREE (low confidence, identity in use or
       expiry).
   * - 0x14C
     - ``PENDING_TIMEOUTS``
     - RO
     - 0
     - PENDING entries freed by timeout.
   * - 0x150
     - ``COMMAND_REJECTS``
     - RO
     - 0
     - Cell commands rejected.

On the scanner ``EQ_CTRL`` and ``EQ_DROPS`` give SLVERR. The effective backoff is the smaller of ``BACKOFF`` and 4, 9, 18, 36, 54 or 72
samples at 1.4 to 20 MHz (half the shortest normal prefix). A TDD cell found
by search takes the active copy of ``DL_MASK`` at the end of its confirmation
and keeps that mask (``CELL_STATUS.DL_MASK``) until it is freed, whatever later
writes do. FDD cells found by search use mask ``0x3FF``. ``SSS_CFG.SMOOTH`` is
read when a detection starts. The confirmation and search fields are defined in
the architecture manual together with the metric and confidence formats.

The carrier counters (``STREAM_*``, ``DEADLINE_DROPS`` to ``COMMAND_REJECTS``,
``EQ_DROPS`` and ``CAR_FRAMES``) saturate at ``0xFFFF_FFFF``. They are cleared
by soft reset and held at zero while ``SOFT_RESET`` is 1, so a command rejected
then (carrier stopped) is not counted. A command rejected while the carrier is
only disabled is counted.

Cell registers
~~~~~~~~~~~~~~

Offsets from ``0x04000 + 0x40*cell``.

.. list-table::
   :header-rows: 1
   :widths: 9 20 7 8 56

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x00
     - ``CELL_STATUS``
     - RO
     - 0
     - Group of 0x00 to 0x0C. [2:0] ``STATE``, [7:4] ``GEN``, [16:8]
       ``CELL_ID``, [17] ``EXTENDED_CP``, [18] ``TDD``, [19] ``SERVING``,
       [21:20] ``LOCK``, [31:22] ``DL_MASK``.
   * - 0x04
     - ``CELL_TIMING_LO``
     - RO
     - 0
     - Frame start index [31:0].
   * - 0x08
     - ``CELL_TIMING_HI``
     - RO
     - 0
     - [15:0] frame start index [47:32], [23:16] fraction.
   * - 0x0C
     - ``CELL_FREQ``
     - RO
     - 0
     - Frequency offset, signed, 1/65,536 subcarrier.
   * - 0x10
     - ``SEED_TIMING_LO``
     - RW
     - 0
     - Frame start index [31:0].
   * - 0x14
     - ``SEED_TIMING_HI``
     - RW
     - 0
     - [15:0] frame start index [47:32], [23:16] fraction.
   * - 0x18
     - ``SEED_FREQ``
     - RW
     - 0
     - Frequency offset, signed, 1/65,536 subcarrier, -32 to +31
       subcarriers.
   * - 0x1C
     - ``SEED_CFG``
     - RW
     - 0
     - [8:0] ``CELL_ID``, 0 to 503. [9] ``EXTENDED_CP``. [10] ``TDD``.
       [25:16] ``DL_MASK``, bit i for subframe i.
   * - 0x20
     - ``CELL_CMD``
     - WO
     - 0
     - [1:0] ``OP`` (1 seed, 2 table-ready, 3 drop, 0 gives SLVERR),
       [7:4] ``GEN`` expected.
   * - 0x24
     - ``CELL_CMD_STATUS``
     - RO
     - 0
     - [1:0] ``RESULT`` (0 none, 1 accepted, 2 rejected), [3:2] ``OP``,
       [6:4] ``REASON`` (0 none, 1 generation, 2 state, 3 identity in use,
       4 carrier stopped). When several rules fail, ``REASON`` gives the
       first of carrier stopped, generation, state and identity in use.

A carrier is active while its ``ENABLE`` is 1 and its ``SOFT_RESET`` is 0.
``STATE`` uses the cell state codes FREE 0, CONFIRM 1, PENDING 2, TRACK 3 and
LOST 4. ``LOCK`` uses the record's lock codes. ``CELL_TIMING`` is the frame
start of the radio frame containing the cell's latest slot, and ``CELL_FREQ``
the total offset (integer and fractional parts together), both as last updated
by confirmation, seed or the loops. ``SERVING`` is set for cell 0 of the
receiver only, whose ``CELL_STATUS`` therefore resets to ``0x0008_0000``. Seed registers of a cell keep their values across commands and
soft reset. ``SEED_TIMING`` may name the start of any radio frame of the cell
within 2^46 samples of the current index. Table-ready takes the frame phase
from it and compares the frame it names with the index (see Cell table
commands).

SSS candidate and root sign tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The candidate table holds the 336 SSS sequences for N2 = 0, candidate
``2*N1 + h`` at ``0x08000 + 8*(2*N1 + h)``, where h = 0 is the sequence sent in
subframe 0 and h = 1 the one in subframe 5 (3GPP TS 36.211, section 6.11.2).
The root sign table holds, for N2 = 0, 1 and 2 (roots 25, 29 and 34), the 62
signs that turn an N2 = 0 sequence into that root's sequence, entry N2 at
``0x09000 + 8*N2``. The N2 = 0 entry must be all +1.

Both tables use the same two-word layout, element n of the sequence d(n),
n = 0 to 61:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Word
     - Bits
   * - +0
     - [31:0] elements 0 to 31, element n in bit n.
   * - +4
     - [29:0] elements 32 to 61, element n in bit n - 32. [31:30] reserved,
       ignored on write and read as zero.

A bit of 0 is +1 and a bit of 1 is -1. Element n sits on logical subcarrier
n - 31 for n < 31 and n - 30 for n >= 31. The tables are RAM and are not
initialized by reset. They can be read and written only while no carrier is
active (every carrier has ``ENABLE`` = 0 or ``SOFT_RESET`` = 1). Any access
while a carrier is active gives SLVERR.

A table access (SSS, sign or pilot table) is passed to the unit that holds the
table. If that unit has not answered 12 cycles after the access is performed,
the access ends with SLVERR, read data zero, and a write may or may not have
taken effect. This does not happen in normal operation, and the response still
comes within the 16 cycles of the AXI4-Lite slave.

Pilot tables
~~~~~~~~~~~~

Each cell has a pilot table of 1,000 words at ``0x10000 + 0x1000*cell`` holding
the cell-specific reference signal of antenna ports 0 and 1 over one radio
frame (3GPP TS 36.211, section 6.10.1). The table is one string of 32,000
bits, in which bit q is bit q mod 32 of word floor(q/32). Pilot m of antenna
port p in reference symbol r of slot s takes bits q and q + 1 with

    q = 400 * (4 s + 2 r + p) + 2 m

where:

- s is the slot in the radio frame, 0 to 19.
- r is 0 for the slot's first reference symbol (symbol 0) and 1 for the second
  (symbol 4 with normal prefix, symbol 3 with extended prefix).
- p is the antenna port, 0 or 1.
- m is the pilot, 0 to 2 N\ :sub:`RB` - 1 in ascending subcarrier order.

Each (s, r, p) block has room for 200 pilots, and bits beyond pilot
2 N\ :sub:`RB` - 1 of a block are ignored. Bit q is b0 and bit q + 1 is b1 of
the 2-bit QPSK code, and the pilot value is ((1 - 2 b0) + j (1 - 2 b1)) /
sqrt(2). In the standard's notation b0 = c(2m') and b1 = c(2m' + 1) with
m' = m + 110 - N\ :sub:`RB`.

A cell's pilot table can be read and written only while the cell is FREE or
PENDING. Any other access gives SLVERR, as does a word offset of 1,000 or more.
The hardware reads the table only in TRACK and LOST, so a firmware access
never meets a hardware read. Pilot tables are RAM and are not initialized by
reset.

Shadows
~~~~~~~

Every RW/S field has a written copy, which reads back, and an active copy,
which the hardware uses. Until the carrier's frame counter runs (while the
carrier is disabled, in soft reset or waiting for its first beat) the active
copy follows the written copy in every cycle. Once the counter runs, the active
copy is loaded from the written copy in the cycle of
the carrier's frame counter wrap, and at no other time. A write performed in
the cycle of the wrap is not taken by that wrap and applies at the next one.
Writes to RW/S fields of a running carrier therefore take effect at the first
wrap after the write's B response.

Cell table commands
-------------------

Firmware commands (``CELL_CMD``) and hardware transitions share one command
pipeline, which applies one operation per cycle. A command carries the
generation it expects and is rejected, with no effect, when the generation
differs from the entry's current one.

.. list-table:: Commands
   :header-rows: 1
   :widths: 14 30 56

   * - Command
     - Accepted when
     - Effect
   * - Seed
     - Entry FREE, carrier active, ``SEED_CFG.CELL_ID`` not held by another
       entry of the carrier that is not FREE, generation matches.
     - Entry goes to PENDING with the seed identity, timing, prefix, duplex,
       mask and frequency. The frequency is split into an integer and a
       fractional part. No interrupt.
   * - Table-ready
     - Entry PENDING, generation matches.
     - Entry goes to TRACK, lock ACQUIRING. Tracking starts as given
       below the table.
   * - Drop
     - Entry not FREE, generation matches.
     - Entry goes to FREE, generation advances, its queued jobs, reservations
       and unreleased records are discarded.

.. list-table:: Hardware transitions
   :header-rows: 1
   :widths: 22 48 30

   * - Transition
     - Cause
     - Generation
   * - FREE to CONFIRM
     - A search peak matches no entry in use (never entry 0 of the receiver).
     - unchanged
   * - CONFIRM to PENDING
     - Confirmation passes. ``IRQ.CELL_PENDING``.
     - unchanged
   * - CONFIRM to FREE
     - Confirmation fails, the identity is in use, or the confirmation has
       not ended at the fourth frame wrap of the carrier after the entry
       entered CONFIRM. ``CONFIRM_REJECTS``.
     - advances
   * - PENDING to FREE
     - ``PENDING_TIMEOUT`` frame wraps pass in PENDING.
       ``IRQ.PENDING_TIMEOUT``.
     - advances
   * - TRACK to LOST
     - Lock lost. ``IRQ.CELL_LOST``.
     - unchanged
   * - LOST to TRACK
     - Lock declared again.
     - unchanged

At table-ready the loops take one frame of the entry's timing. With m the
carrier index plus one slot, this is the first frame start after m when the
entry's frame start lies after m or when m lies past the end of the last
downlink slot of the entry's ``DL_MASK`` in the frame around it, and otherwise
the last frame start at or before m. The last downlink slot is the second slot
of the highest subframe set in the mask, slot 19 for mask ``0x3FF`` or an empty
mask. The entry's frame start is compared with m as written, by the sign of
the 48-bit difference, so a seed that names a later frame starts the loops at
the first frame start after m. The first slot measured is the first downlink
slot of that frame whose
last reference window (symbol 4, or 3 with extended prefix) is not yet complete
when the scheduler takes the timing, or the last downlink slot of that frame at
the latest. Records start with the first slot whose ``last_index`` is at or
after the carrier index in the cycle the entry enters TRACK, and no later slot
is skipped, so the records before the first measured slot carry ``NO_MEAS``.

The pending timeout counts the frame wraps of the entry's carrier after the
cycle in which the entry entered PENDING, using the active copy of
``PENDING_TIMEOUT`` at each wrap, and the entry is freed at the wrap that
reaches it. A wrap compares the count with the active copy from before its own
load, so a new ``PENDING_TIMEOUT`` is first used at the wrap after the one
that loads it. The time before the first counted wrap is a partial frame, so an
entry stays in PENDING for more than ``PENDING_TIMEOUT`` - 1 and at most
``PENDING_TIMEOUT`` frames, plus the 2 cycles of the command pipeline.

When a hardware transition and a firmware command reach the same entry in the
same cycle, the hardware transition is applied first and the command one cycle
later against the new state. The outcomes follow from that rule:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - Drop meets confirmation success
     - Entry ends FREE with the generation advanced. ``IRQ.CELL_PENDING`` is
       set.
   * - Drop meets confirmation failure or PENDING timeout
     - Entry ends FREE. The drop is rejected (generation).
   * - Drop meets TRACK to LOST
     - Entry ends FREE. ``IRQ.CELL_LOST`` is set.
   * - Seed meets FREE to CONFIRM of the same entry
     - Entry is in CONFIRM. The seed is rejected (state).
   * - Seed of an entry not FREE
     - Rejected (state), no change.
   * - Seed meets a confirmation of the same identity on another entry
     - Whichever reaches the pipeline first holds the identity. A later seed
       is rejected (identity in use), a later confirmation ends in FREE.
   * - Table-ready outside PENDING
     - Rejected (state), no change.
   * - Table-ready meets PENDING timeout
     - Entry ends FREE. Table-ready is rejected (generation).
   * - Any command to an entry of a carrier that is not active
     - Rejected (carrier stopped).
   * - Hardware transitions of different entries in one cycle
     - Applied in successive cycles. The order is free.

A record of the entry whose release cycle is at or before the cycle in which a
drop is applied is released. No later record of that generation is released,
and the release cycles of the other records of its group are given under
Record latency.
The command result is in ``CELL_CMD_STATUS`` when the B response of the
``CELL_CMD`` write arrives, and every rejection counts in ``COMMAND_REJECTS``.

Records
-------

Each entry in TRACK or LOST produces one 64-byte record per slot, including
slots with no measurement, which carry ``NO_MEAS``. The record is eight 64-bit
words, word 0 at the lowest address, each little endian (``hoh_record_t``).

.. list-table:: Record layout
   :header-rows: 1
   :widths: 8 10 22 60

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [15:0]
     - ``seq_number``
     - Sequence number.
   * - 0
     - [24:16]
     - ``cell_id``
     - Physical cell identity 3 N1 + N2.
   * - 0
     - [25]
     - ``carrier``
     - Carrier.
   * - 0
     - [28:26]
     - ``entry``
     - Entry within the carrier.
   * - 0
     - [36:32]
     - ``slot``
     - Slot in the radio frame, 0 to 19.
   * - 0
     - [41:40]
     - ``lock``
     - Lock state.
   * - 0
     - [42]
     - ``extended_cp``
     - 1 for extended prefix.
   * - 0
     - [43]
     - ``tdd``
     - 1 for TDD.
   * - 0
     - [55:48]
     - ``flags``
     - Flag bits below.
   * - 0
     - [58:56]
     - ``bw``
     - Bandwidth code of the carrier.
   * - 1
     - [47:0]
     - ``frame_start``
     - Sample index of the first sample of the radio frame containing the
       slot.
   * - 1
     - [55:48]
     - ``frame_frac``
     - Fraction of frame start, 1/256 of the carrier's own sample (1/256 of
       a 30.72 Msps sample at 20 MHz). The frame starts at ``frame_start`` +
       ``frame_frac``/256 samples, after the index.
   * - 2
     - [31:0]
     - ``pps_count``
     - PPS count of the capture used.
   * - 2
     - [39:32]
     - ``pps_phase``
     - Cycle phase of that capture.
   * - 3
     - [47:0]
     - ``pps_offset``
     - ``frame_start`` minus the capture's index, signed, samples.
   * - 4
     - [31:0]
     - ``freq_offset``
     - Cell frequency offset, signed, 1/65,536 subcarrier.
   * - 4
     - [63:32]
     - ``freq_word``
     - Rotator frequency word, 2^-32 turn per sample.
   * - 5
     - [15:0]
     - ``rs_power``
     - Reference signal power per element, noise removed, signed, 1/256 dB.
   * - 5
     - [31:16]
     - ``noise``
     - Noise power per element, signed, 1/256 dB.
   * - 5
     - [47:32]
     - ``sinr``
     - Signal to noise ratio per element, signed, 1/256 dB, saturated
       (below).
   * - 5
     - [63:48]
     - ``delay_spread``
     - RMS delay spread of the band-limited CIR, not corrected for its own
       width, unsigned, 1/256 sample (channel-estimator manual, First path
       and delay spread).
   * - 6
     - [15:0]
     - ``timing_error``
     - First path minus the cell's timing before the update, signed, 1/256
       sample, saturated. For a slot with ``EARLIER_SET`` the first path is
       measured on the earlier set and referred to the latest one.
   * - 6
     - [31:16]
     - ``freq_error``
     - Frequency loop error this slot, signed, 1/65,536 subcarrier,
       saturated.
   * - 7
     - [47:0]
     - ``last_index``
     - Last sample index used for this slot.

All other bits are reserved and zero. ``frame_start``, ``frame_frac``,
``freq_offset`` and ``freq_word`` are the values after the loop update from
this slot's measurement. When the slot has no loop result, they are the
entry's last frame start, fraction and offset (as in ``CELL_TIMING`` and
``CELL_FREQ``) and the last ``freq_word`` the loops reported for the entry.
Before the entry's first loop result the word is the load word, formed from
f = IFO 65,536 less the frequency (1/65,536 subcarrier) as f 2^16 / N by a
shift at the power-of-two sizes and as floor(f 43,691 / 1,024) at 1536
points, modulo 2^32.
Sample means the carrier's own sample throughout.

Powers are referred to the input scale, in LSB^2, with H(k) the LS estimate
against unit pilots and the transform scaled by 1/sqrt(N). R is the mean of
``abs(H(k))**2`` over the pilots of both ports, both antennas and both
reference symbols, and ``noise`` is the noise power per element N, measured
on the pilots as the channel estimator manual gives. ``rs_power`` is the
signal S = max(R - N, R / 64) and ``sinr`` is S / N, so neither reads high
at low SNR. A zero linear value is coded ``0x8000``. A ``noise`` of ``0x8000``
gives ``rs_power`` = R and a ``sinr`` of +32,767, and a ``sinr`` is otherwise
saturated to -32,767 to +32,767. ``sinr`` is ``0x8000`` when ``rs_power`` is
``0x8000``.

The codes span -128 dB to +128 dB, and the input scale keeps ``rs_power`` and
``noise`` well inside the top of that range. The pilots of both ports in one
window are 4 N\ :sub:`RB` elements, and by Parseval's relation their summed
power cannot exceed the window's energy, at most 2^31 LSB^2 per sample of
16-bit I and Q times the transform size N\ :sub:`FFT`. Rotation, phase ramp
and transform add no gain, so R is at most 2^31 N\ :sub:`FFT` / (4
N\ :sub:`RB`), which is 100.6 dB at 1.4 MHz, 99.6 dB at 3 MHz and 100.4 dB
at 5 to 20 MHz. The second difference bounds the noise by 3 N\ :sub:`RB` /
(N\ :sub:`RB` - 1) times R, so ``noise`` is at most 106.2 dB, and
``rs_power`` never exceeds R. Small powers have no such bound, so a nonzero
``rs_power`` or ``noise`` below -128 dB is coded -32,767. A ``noise`` held at
-32,767 makes ``sinr`` read low, never high.

.. list-table:: Flag bits (``flags``)
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Name
     - Set when
   * - 0
     - ``INVALID``
     - A window of the slot read an invalid sample.
   * - 1
     - ``DEADLINE``
     - A job of the slot was dropped at its deadline.
   * - 2
     - ``NO_MEAS``
     - The slot has no measurement (masked subframe, invalid or dropped
       window, no first path found, or windows made on a set two or more
       behind the loops' latest). The loops coast.
   * - 3
     - ``TIMING_VALID``
     - ``timing_error`` holds a measurement and the delay loop updated.
   * - 4
     - ``FREQ_VALID``
     - ``freq_error`` holds a measurement and the frequency loop updated.
   * - 5
     - ``PPS_VALID``
     - A capture at or before ``frame_start`` exists. Otherwise the three
       PPS fields are zero.
   * - 6
     - ``EARLIER_SET``
     - The slot's windows were placed and rotated with a parameter set older
       than the loops' latest one, because a loop command reached the
       scheduler after the slot had begun. Set only for a slot the estimator
       measured.
   * - 7
     - reserved
     - Zero.

``timing_error`` is zero without ``TIMING_VALID`` and ``freq_error`` zero
without ``FREQ_VALID``. With ``NO_MEAS``, ``rs_power``, ``noise`` and ``sinr``
hold ``0x8000`` and ``delay_spread`` holds zero, while the timing and frequency
fields carry the coasting estimates. An invalid or dropped window of the slot
sets ``NO_MEAS`` as well as its own flag. A slot whose windows were all read but
in which the channel estimator finds no tap above its first-path threshold is
also unmeasured. Its power, noise and SINR are not reported either, so that
every record that holds a power also holds a timing measurement. A locked cell
reports such a slot as ``HOLDOVER``.

A slot with ``EARLIER_SET`` made on the set just before the latest one has its
``timing_error`` and ``freq_error`` referred to the latest set, by the steps of
the tracking-loop manual (Parameter sets), and the loops update from them as
from any slot. The record's timing and frequency fields are then the values
after that update, as for every slot. A slot made on an older set is not used
by the loops, and its record has ``EARLIER_SET`` with ``NO_MEAS`` and is
otherwise reported as an unmeasured slot. ``EARLIER_SET`` therefore always
comes with exactly one of ``TIMING_VALID`` and ``NO_MEAS``.

The capture used is the later of ``PPS0`` and ``PPS1`` whose index is at or before ``frame_start``, comparing modulo 2^48 by the sign
of the 48-bit difference.

.. list-table:: Lock states (``lock``)
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Name
     - Meaning
   * - 0
     - ``ACQUIRING``
     - Acquisition gains. No lock declared yet since TRACK was entered.
   * - 1
     - ``LOCKED``
     - Lock declared, tracking gains.
   * - 2
     - ``HOLDOVER``
     - Locked, but this slot gave no valid measurement.
   * - 3
     - ``LOST``
     - Lock lost (entry in LOST), acquisition gains.

Lock is declared after ``LOCK_SLOTS`` consecutive measured slots in which
the settled timing error is at most ``LOCK_ERRORS.TIMING`` in magnitude, the
settled frequency error at most ``LOCK_ERRORS.FREQ`` and ``sinr`` at least
``LOCK_SINR``. The settled errors are leaky means of ``timing_error`` and
``freq_error`` with the rule of the tracking-loop manual. It is lost after
``UNLOCK_SLOTS`` consecutive slots that fail that test, and a slot without a
measurement fails it. A slot of a subframe outside the cell's ``DL_MASK`` is
skipped by the lock test. It neither passes nor fails and leaves both runs as
they are, and a locked cell reports it as ``HOLDOVER``.

Sequence numbers come from one 16-bit counter for the whole block, cleared by
reset and not by soft reset. Every record takes the next number at its
release, whether it is then written or dropped, so a gap in the numbers shows
lost records. Records released in the same cycle are numbered and written in
ascending cell order.

Record latency
~~~~~~~~~~~~~~

``last_index`` is the last sample of the window of the slot's last reference
symbol (symbol 4, or 3 with extended prefix), which is the same on both
antennas. The record is released exactly D\ :sub:`bw` cycles after the nominal
tick of ``last_index``, also when the slot has no measurement. When the record
queue is empty and the master is idle, ``m_axi_awvalid`` of the record's burst
rises in that cycle. The master is idle when it has no burst outstanding and no
snapshot to write, and its last B handshake, in cycle b, lies at least 4
cycles back, because the next burst address settles in cycles b + 1 to b + 3.
Otherwise the record waits in the queue and is written in release order, so a
record released in cycles b to b + 3 behind an empty queue raises
``awvalid`` at b + 4.
Both variants use the same values.

.. list-table:: Record latency
   :header-rows: 1
   :widths: 30 30

   * - Bandwidth
     - D\ :sub:`bw` (cycles)
   * - 1.4 MHz
     - 54,272
   * - 3 MHz
     - 55,296
   * - 5 MHz
     - 57,856
   * - 10 MHz
     - 62,976
   * - 15 MHz
     - 74,240
   * - 20 MHz
     - 82,432

The derivation from the full-load budget is in the architecture manual.

Only one record is released per cycle. Records due in the same cycle form a
group and are released in consecutive cycles in ascending order of carrier,
then entry, and a record that falls due while a group is being released follows
the group. Each release cycle t is given 8 cycles ahead, in cycle t - 8, to the
first record in that order not yet given one.

A drop applied before the cycle in which the entry's record is given its
release cycle withdraws the record, which takes no cycle, so every later record
of the group is released one cycle earlier. A record already given its release
cycle keeps it, and when the drop is applied before the release cycle, that
cycle passes with no record released and the rest of the group keeps its
cycles. For example,
with entries 0 to 3 of one carrier due in cycle R and entry 0 dropped in cycle
c, entries 1 to 3 are released in cycles R to R + 2 when c < R - 8, and in
cycles R + 1 to R + 3 when R - 8 <= c < R, with no record in cycle R.

Record ring
-----------

Records are written to a ring of ``RING_SIZE`` slots of 64 bytes at
``RING_BASE``. Firmware owns ``RING_RD`` and hardware owns ``RING_WR``. The ring
is empty when ``RING_WR`` = ``RING_RD`` and full when
(``RING_WR`` + 1) mod ``RING_SIZE`` = ``RING_RD``.

1. A released record enters the record queue (32 records). A record released
   while the queue is full is dropped and counted in ``RING_QUEUE_DROPS``.
2. When the master is idle it takes the oldest record. If the ring is disabled
   or stopped, the record is dropped and counted in ``RING_STOP_DROPS``. If the
   ring is full, it is dropped, counted in ``RING_FULL_DROPS``, and
   ``IRQ.RING_FULL`` is raised. A slot that has not been read is never
   overwritten.
3. Otherwise the record is written as one 8-beat INCR burst at
   ``RING_BASE`` + 64 * ``RING_WR``.
4. On an OKAY response ``RING_WR`` advances by one modulo ``RING_SIZE`` and
   ``IRQ.RECORD`` is raised. The pointer never moves before the response.
5. On any other response ``RING_WR`` is unchanged, the record is counted in
   ``RING_STOP_DROPS``, ``RING_STATUS.STOPPED`` and ``BRESP`` are set and
   ``IRQ.DMA_ERROR`` is raised. The master then issues nothing until firmware
   writes ``RING_CLEAR``. Records taken from the queue while stopped are
   dropped as in step 2. After the clear the master resumes with the next
   record in the queue.

The full test of step 2 uses ``RING_RD`` as it was at the start of the cycle in
which the record is taken, so a ``RING_RD`` write in that cycle counts from the
next record on. A ``RING_RD`` write and a ``RING_WR`` advance in the same cycle
both take effect. Clearing ``RING_CTRL.ENABLE`` lets an outstanding burst
finish, and its OKAY still advances ``RING_WR``.

Snapshot
--------

Firmware writes ``SNAP_ADDR`` (64-byte aligned) and ``SNAP_CTRL.CELL`` and then
``SNAP_REQ``, which sets ``BUSY``. The first slot of that cell with a
measurement whose CIR results arrive after the request is captured. Its
snapshot is written right after the slot's record, before any later record, by
the same master as 17 bursts of 64 bytes at increasing addresses from
``SNAP_ADDR``. Then ``DONE`` is set, ``BUSY`` cleared and ``IRQ.SNAPSHOT``
raised. The snapshot is written whether or not the ring is full. It is
cancelled, with ``CANCELLED`` set, ``BUSY`` cleared and ``IRQ.SNAPSHOT``
raised, in these cases:

- The cell is freed, or its carrier is not active (``ENABLE`` 0 or
  ``SOFT_RESET`` 1), before the slot's record is released. A request for a
  cell of a carrier that is not active is therefore cancelled at once.
- The ring is disabled or stopped when the master takes the slot's record, or
  when the first snapshot burst would start.
- The record's burst or one of the snapshot bursts gets an error response,
  which also stops the ring as in step 5 above.

Once the record is released, freeing the cell or stopping its carrier no
longer cancels the snapshot.

.. list-table:: Snapshot layout
   :header-rows: 1
   :widths: 16 84

   * - Bytes
     - Contents
   * - 0 to 7
     - Header word 0: ``seq_number``, ``cell_id``, ``carrier``, ``entry`` and
       ``slot`` of the slot's record at their record word 0 positions, other
       bits zero. The record's ``seq_number`` is used also when the record
       was dropped because the ring was full.
   * - 8 to 15
     - Header word 1: as record word 1 of the slot.
   * - 16 to 23
     - Header word 2: [15:0] ``first_tap``, signed. [31:16] CIR size M.
       [39:32], [47:40], [55:48], [63:56] block exponents of CIRs 0 to 3,
       signed.
   * - 24 to 63
     - Zero.
   * - 64 + 256 q + 4 j
     - Tap j (0 to 63) of CIR q: [15:0] I, [31:16] Q, signed.

CIR q = 2a + p holds antenna a and port p. Tap j is tap ``first_tap`` + j of
the CIR (modulo M), where tap 0 is the cell's timing and ``first_tap`` is the
first path rounded down to a whole tap, less 8 (a first path at -0.4 gives
-9). A tap's value is its mantissa times
2^exponent, with the CIR normalized so that the sum of ``abs(h)**2`` over all M taps
equals the mean of ``abs(H)**2`` over the CIR grid.

Interrupts
----------

``irq_o`` is high while any bit of ``IRQ_RAW`` and ``IRQ_ENABLE`` are both set.
An event sets its bit in ``IRQ_RAW`` whatever the enable. Bits of sources
absent from the variant are never set in ``IRQ_RAW``, while their
``IRQ_ENABLE`` bits can be written and read back and have no effect. An event
and a W1C clear of the same bit in the same cycle leave the bit set. Several
events in one cycle set all their bits.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Event
   * - 0
     - ``RECORD``
     - ``RING_WR`` advanced.
   * - 1
     - ``RING_FULL``
     - A record dropped because the ring was full.
   * - 2
     - ``DMA_ERROR``
     - Error response, ring stopped.
   * - 3
     - ``SNAPSHOT``
     - Snapshot done or cancelled.
   * - 4
     - ``CELL_PENDING``
     - An entry reached PENDING by confirmation.
   * - 5
     - ``CELL_LOST``
     - An entry went from TRACK to LOST.
   * - 6
     - ``PENDING_TIMEOUT``
     - A PENDING entry timed out.
   * - 7
     - ``DEADLINE_DROP``
     - A job dropped at its deadline.
   * - 8
     - ``PPS0``
     - PPS captured on carrier 0.
   * - 9
     - ``PPS1``
     - PPS captured on carrier 1 (scanner).
   * - 10
     - ``EQ_DROP``
     - The equalizer discarded a symbol (receiver).
   * - 11
     - ``REPLICA_READY``
     - ``STATUS.REPLICA_READY`` set.

Reset
-----

While ``rst_n`` is low the whole block is in reset, and the internal reset is
released at the second rising edge of ``clk`` after ``rst_n`` rises. Until
then sample ``tready``, ``s_axil_awready``,
``s_axil_wready`` and ``s_axil_arready`` are low, ``s_axil_bvalid``,
``s_axil_rvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axis_eq_tvalid`` and
``irq_o`` are low, and the master issues nothing. Reset returns every register
to its reset value and clears all state. Table RAMs keep no defined contents.
In the first cycle after reset ends, AXI4-Lite transfers are accepted and
handled normally. Sample ``tready`` stays low until a carrier is enabled. The
PSS replicas are rebuilt after every reset, and ``REPLICA_READY`` is set within
20,000 cycles.

A carrier's soft reset (``CTRL.SOFT_RESET``) holds that carrier in reset while
the bit is 1. Clearing ``CTRL.ENABLE`` has the same effect, except that the
carrier's counters and PPS captures keep their values. Either one:

- drops the carrier's sample ``tready`` within 2 cycles of the ``CTRL`` write
  being performed, and discards any beat accepted in between
- stops its time base and search
- frees every entry of the carrier and advances its generation
- removes its queued jobs, discards its results in flight and releases every
  reservation it owns
- discards its records not yet released, and cancels a snapshot request for
  one of its cells
- marks its stored reference symbols stale
- clears its counters and PPS captures (soft reset only)

A soft reset leaves the other carrier, the register values, the ring, the
record queue, the interrupt status, the tables and the sequence counter as
they are. Records of the carrier already released are still written. In the
receiver, the equalizer discards its held, queued and buffered symbols, holds
a beat already presented until it is accepted, ends a partly sent symbol with
one beat that has ``tuser[0]`` and ``tlast`` set and zero estimates and SINR,
and then sends nothing until the carrier runs again. The AXI4-Lite slave stays available throughout a soft
reset. When the carrier starts again it begins as after reset (index preload,
new tick phase, new search cycle).

Meeting requests
----------------

Requests that meet on one address or resource are resolved as follows. Where
the table says the order is free, either outcome is correct.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Meeting
     - Outcome
   * - RW/S write in the cycle of a frame wrap
     - Wrap loads the old value, the write applies at the next wrap.
   * - ``CP_CFG`` write while a ``JOB_CP`` job runs
     - The job keeps the values read at its first pair.
   * - ``RING_RD`` write and ``RING_WR`` advance
     - Both take effect. The full test uses the old ``RING_RD``.
   * - W1C clear and event on one bit
     - Bit stays set.
   * - Two interrupt events in one cycle
     - Both bits set.
   * - Counter read and increment in one cycle
     - Read returns the old value.
   * - PPS capture and a read of a ``PPS`` group
     - The group is consistent. Whether it holds the new capture is free.
   * - Pilot table access and hardware read
     - Cannot meet (access only in FREE or PENDING).
   * - Pilot table access and FREE to CONFIRM or PENDING to FREE in one
       cycle
     - Checked against the state before the transition, so accepted.
   * - SSS or sign table access and detection
     - Cannot meet (access only with no carrier active).
   * - Command and hardware transition on one entry
     - Hardware first (see Cell table commands).
   * - Drop and record release of the entry in one cycle
     - Record released.
   * - Soft reset and a command in flight
     - Command applied after the soft reset is rejected (carrier stopped).
   * - ``CTRL`` write that stops a carrier and its sample beats
     - Beats accepted within 2 cycles after the write are discarded.
   * - Records of several cells released in one cycle
     - Ascending cell order.
   * - AXI4-Lite read and write ready in one cycle
     - Write first.

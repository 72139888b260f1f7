Architecture
============

Hoheria-OFDMRX finds LTE downlink cells on up to two carriers, confirms their
identity and then tracks the frame timing and frequency of every confirmed cell
from its reference signals. One core, ``hoh_ofdmrx_core``, is wrapped by the
scanner and receiver tops described in the interface manual. The core holds
the synchronizers, the cycle count, the state of each carrier and the
scheduler link, and connects four groups of units: one ``hoh_core_carrier``
per carrier for the front end and search, ``hoh_core_windows`` for the
scheduler, window reader, FFT, post-FFT correction and PSS replicas,
``hoh_core_measure`` for the CP correlator, tracking loops, channel estimator
and equalizer, and ``hoh_core_control`` for the cell control, SSS detector,
registers, record DMA and measurement link. The tops, the core and the four
group modules only connect units, so that every gate of a build lies in a unit
that is laid out (timing manual, Layout). All widths, enumerations and
structures that cross a unit boundary are in ``hoh_pkg``.

Methods follow the thesis "Long Term Evolution - Orthogonal Frequency Division
Multiplexing Time and Frequency Synchronization Techniques": the PSS definition
(section 4.7, table 4.1), cyclic-prefix timing and fractional offset (section
4.4.1), the split of the offset into integer and fractional parts (section
4.5), first-path timing from the impulse response (figure 4.12) and the
two-stage pilot acquisition and tracking (figure 4.17). LTE signal structure
follows 3GPP TS 36.211.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Unit
     - Instances
     - Function
   * - ``hoh_ingress``
     - one per stream
     - Beats to indexed capture words, gap, overrun and overflow detection
   * - ``hoh_timebase``
     - one per carrier
     - Tick, 48-bit index, 10 ms frame counter, PPS capture
   * - ``hoh_capture_ram``
     - one per stream
     - 8,192 x 33-bit circular store in four banks (index mod 4)
   * - ``hoh_search_decim``
     - one per stream
     - Halfband and third-band decimation to 1.92 Msps
   * - ``hoh_pss_gen``, ``hoh_pss_search``
     - one generator, one searcher per carrier
     - Replicas, partial correlations, hypotheses, accumulation, peak list
   * - ``hoh_cp_corr``
     - one
     - ML timing and fractional offset on candidate windows
   * - ``hoh_window_sched``, ``hoh_window_reader``, ``hoh_rotator``
     - one each
     - Job generation, EDF queue, reservations, capture reads with rotation
   * - ``hoh_fft_in_mux``
     - one
     - OR of the executors' FFT input buses
   * - ``hoh_fft``
     - one
     - Forward and inverse, 128 to 2048 points and 1536, two samples per cycle
   * - ``hoh_post_fft``
     - one
     - Integer shift, phase ramp, element extraction
   * - ``hoh_sss_detect``
     - one
     - Coherent SSS detection over 336 candidates
   * - ``hoh_chan_est``
     - one
     - LS estimates, interpolation, staging grids, CIR jobs, PDP, first path,
       power, noise, delay spread, snapshot taps
   * - ``hoh_track_loop``
     - one, shared by all cells
     - Delay and frequency loops, lock detection, loop commands
   * - ``hoh_equalizer``
     - receiver only
     - 2x2 MMSE or MRC, per-element SINR
   * - ``hoh_cell_ctrl``
     - one
     - Cell table, confirmation sequence, command pipeline
   * - ``hoh_regs``, ``hoh_report_dma``, ``hoh_irq``
     - one each
     - Registers and shadows, record release and DMA, interrupts
   * - ``hoh_carrier_state``
     - one per carrier
     - Stop lines of the carrier's units, last published index and its wraps
       modulo 3 for the scheduler
   * - ``hoh_cycle_count``
     - one
     - Cycle count of the replica generator's deadlines
   * - ``hoh_scheduler_link``
     - one
     - Backoff limited by bandwidth, serving flag cleared outside TRACK,
       deadline drops by carrier, turn of the loop-command port
   * - ``hoh_measure_link``
     - one
     - Serving cell SINR from the record stream, SSS smoothing of the requested
       carrier, pilot table and snapshot requests in table indices

Leaf modules in ``rtl/lib`` hold the RAM wrappers, synchronizers, FIFO, CORDIC,
divider, square root and dB converter. No array over 4,096 bits is declared
outside the RAM wrappers.

Sample indexing and time base
-----------------------------

Each ``hoh_timebase`` counts cycles between ticks (P cycles, the 15, 15, 14
pattern at 15 MHz) and publishes ``timebase_tick_o``, ``timebase_index_o`` and
``timebase_frame_wrap_o``. The tick phase is fixed by the first beat of antenna
0 as the interface manual defines. Each ``hoh_ingress`` keeps one held beat per
period and publishes exactly one capture word per period when the period
closes, so the index is never shifted by a gap, an overrun or an overflow.

The capture store is written through a one-entry buffer that waits for a bank
pair not used by the reader and completes within the tick. Reads return
``CAPTURE_RD_LATENCY`` = 2 cycles after the request, two lanes per cycle, and
the two lanes of one cycle must use different banks (asserted). Sequential
reads alternate bank pairs, so the write always finds a free pair. CP jobs read
r(i) and r(i + N), which share a bank, at one pair every two cycles.

The PPS edge enters through ``hoh_sync_2ff``. Each
timebase subtracts the fixed 2-cycle delay from its cycle phase counter,
borrowing from the index when the phase goes below zero.

Search
------

The decimators run on every running stream and tag each 1.92 Msps output with
the native index of its aligned input sample. The group delay of each chain is
a constant of the bandwidth. An output is invalid when any input within the
filter span was invalid. From 3 to 20 MHz a band stage at 1.92 Msps stops the
data subcarriers outside the centre 72, which would otherwise raise the window
energy of the searcher.

``hoh_pss_gen`` builds the three Zadoff-Chu sequences (roots 25, 29, 34) in the
frequency domain, 62 elements around DC of a 128-bin grid, with the phase index
u n (n + 1) mod 126 formed incrementally. After reset it submits three
128-point inverse ``JOB_REPLICA`` jobs and stores the replicas, then sets
``REPLICA_READY``. Search waits for that bit.

For each decimated sample and antenna the searcher forms four 32-sample partial
correlations per root. Roots 29 and 34 are complex conjugates in time and share
the real products. Nine hypotheses h = -4 to +4 (7.5 kHz steps) recombine the
partials with rotations of h pi/4 per segment. The metric of a root and
hypothesis is

    M = sum over antennas of abs(C)**2 / (E_ref * sum over antennas of E)

where C is the correlation, E the energy of the 128-sample window and E_ref the
replica energy. Behind the band stage M is multiplied by the noise gain of that
stage, so that noise alone gives the same metric at every bandwidth. It lies
between 0 and 1 and is held as a 16-bit fraction
(2^-16 units), saturated, with its reciprocal taken from a normalized table
instead of a divide, to a relative error of at most 2^-8. Sums over up to
eight half-frames are 19 bits in the same unit. The largest M
over the hypotheses is accumulated with its hypothesis for each of 9,600
positions and three roots per carrier. The first half-frame of a search cycle
writes instead of adding, so no clear pass is needed. A position whose window
overlaps an invalid sample adds nothing, and in the first half-frame of a
cycle it is written as zero, so no position keeps a value from an earlier cycle
or from reset. After ``HALF_FRAMES`` half-frames, the last pass also feeds a
peak list per carrier (24 sorted registers, parallel insert, the best 16 handed
over), which suppresses a peak within two positions of a larger one of the same
root, drops or removes a peak of the same root within 128 positions of one more
than four times larger (the side peaks of the sequence's delay-Doppler ridge),
and ignores values below ``DETECT_THRESHOLD``. The list is handed to
``hoh_cell_ctrl`` and a new cycle starts.

Confirmation
------------

A peak matches an entry when the entry is not FREE, has the same root and lies
within two search positions of the peak modulo 5 ms. Every unmatched peak takes
a free entry into CONFIRM (never entry 0 of the receiver). At most
``CONFIRM_MAX`` confirmations of a carrier start at one PSS occurrence, and at
most ``CONFIRM_MAX`` place their frequency-domain windows on any one
occurrence, so the FFT budget below holds. Confirmation jobs are queued
only while the EDF queue has room for all of them in its shared places.

The TDD SSS lies three symbols before the PSS, so at 20 MHz its window is
overwritten before the PSS symbol of the same occurrence is complete.
Confirmation therefore measures timing and offset first and places every
frequency-domain window on a later occurrence, in this order:

1. CP jobs, one per symbol, ``CP_SYMBOLS`` of them, each read while its samples
   are in the capture store. They use symbols that end before the earliest SSS
   position of the occurrence chosen for confirmation, and the next occurrence
   is chosen when too little time remains. The rotator runs at the hypothesis
   frequency. The CP correlator averages the correlation and energy terms over
   the symbols at each candidate position, for the extended prefix and for
   the normal prefix twice, aligned to the slot starts of a TDD and of an FDD
   cell, and returns the integer timing of all three and the residual offset
   from a CORDIC angle. The windows are placed one normal-prefix symbol
   (N + 9N/128 samples) apart, and the kept positions of each job follow its
   symbol under each of the three hypotheses (CP correlator manual). The
   windows of steps 3 and 4 are placed by the prefix that the correlator's
   rule prefers, and the frame start is taken after step 5 from the average
   of the prefix and duplex that the SSS detector finds.
2. The total offset e (hypothesis plus residual, in subcarriers) is split into
   IFO = round(e) and FFO = e - IFO. The rotator takes FFO and the post-FFT
   shift takes IFO. At e exactly on a half subcarrier either split is valid,
   and step 4 must give the same total.
3. SSS windows on the chosen occurrence for the positions allowed by the
   duplex and prefix hints (up to four), on both antennas. Each is transformed
   as soon as it is complete, and its 64 central elements (the 62 SSS elements
   and one on each side) are held in the detector.
4. The PSS window of the same occurrence on both antennas. The 62 PSS elements
   are correlated at shifts IFO - 1, IFO and IFO + 1 in six groups of adjacent
   elements, whose energies are summed so that a timing error of the window
   does not cancel the correlation, and the best shift is kept together with
   the PSS channel estimate. The element bus never carries
   k = 0 and carries PSS elements only for abs(k) <= 31. At the shifts
   IFO - 1 and IFO + 1 the SSS element that falls on DC and the PSS elements
   that fall on DC or on k = -32 or +32 are therefore taken as zero, where a
   complete check would need 65 SSS bins. The SSS detector manual gives the
   loss, and the reference model must apply the same zeros.
5. Detection. For each held position, z(k) = Y_sss(k) conj(H_pss(k)) at the
   chosen shift is summed over antennas and correlated with each of the 336
   candidates multiplied element by element by the detected root's signs. The
   metric is the squared magnitude of the coherent sum, so the common phase
   that the residual offset builds up between the PSS and SSS symbols does not
   matter. H_pss is estimated jointly for the three roots by least squares
   over groups of adjacent elements, so that time-aligned sectors of one site
   do not enter each other's estimate (SSS detector manual). One candidate is
   read per cycle through an adder tree, and four positions take 1,468 to
   1,471 cycles from the last PSS element. The result gives N1, half-frame,
   prefix, duplex and a confidence of 10 log10(best / second best) in 1/256
   dB.
6. If the confidence reaches ``SSS_THRESHOLD`` and 3 N1 + N2 is not held by an
   entry of the carrier that is not FREE, the entry goes to PENDING with its
   identity, timing, prefix, duplex, mask and frequency. Otherwise it is freed
   and counted.

Firmware then writes the pilot table and issues table-ready, which moves the
entry to TRACK. The SSS depends on N2 through its scrambling codes, which is
why the candidate table holds the N2 = 0 sequences and a separate sign table
holds each root's signs.

Jobs
----

Sources and executors
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 30 26 26

   * - Job type
     - Source
     - Executor
     - Size
   * - ``JOB_TRACK``
     - scheduler's job generator
     - window reader
     - N, forward
   * - ``JOB_DATA``
     - scheduler's job generator (serving cell)
     - window reader
     - N, forward
   * - ``JOB_SSS``, ``JOB_PSS``
     - cell control
     - window reader
     - N, forward
   * - ``JOB_CP``
     - cell control
     - window reader to CP correlator
     - no FFT
   * - ``JOB_CIR``
     - channel estimator
     - staging reader
     - M, inverse
   * - ``JOB_REPLICA``
     - PSS generator
     - PSS generator
     - 128, inverse

The job generator walks the cell table one entry per cycle and enqueues a
window job once the ingress index has passed the window's last sample. A
tracked cell needs its two reference symbols per slot on both antennas in the
downlink subframes of its mask. The serving cell of the receiver needs every
symbol of its downlink subframes while it is in TRACK. In LOST it gets its
reference symbols only, like any other tracked cell, because the equalizer
takes no elements from it, and the core clears its serving bit in the
scheduler's view of the cell table for that. The window starts at the symbol's FFT start
less the effective backoff.

The scheduler starts a job with a one-cycle ``sched_<executor>_start`` pulse
carrying the ``hoh_job_t``. An executor that feeds the FFT drives its first
beat exactly ``FFT_SRC_LATENCY`` = 16 cycles after the pulse and then one beat
per cycle without a gap until ``last`` (N/2 beats, 768 at 1536 points). The
scheduler never starts two jobs whose beats overlap, so the OR in
``hoh_fft_in_mux`` is safe.

EDF queue
~~~~~~~~~

The queue has 64 places. Ready time, deadline and flags of every place sit in
registers (64 x 64 bits) for the comparator tree, and the rest of each
descriptor sits in a 1R1W RAM, because the full descriptors (194 bits each)
exceed the register array limit. A pipelined tree picks the ready, eligible job
with the earliest deadline, ties going to the lower place. Deadlines are 32-bit
cycle times compared modulo 2^32.

Deadlines are latest start times:

- Window jobs (``JOB_TRACK``, ``JOB_DATA``, ``JOB_SSS``, ``JOB_PSS``,
  ``JOB_CP``): the capture limit, tick(s + 8,128) - 16 for a window starting at
  index s, which leaves 64 samples for the write buffer.
- ``JOB_CIR``: tick(``last_index``) + D\ :sub:`bw` - (16 + L\ :sub:`FFT` +
  M/2 + L\ :sub:`meas`).

A job still queued at its deadline is dropped, counted in its carrier's
``DEADLINE_DROPS``, flagged in its record and signalled by ``DEADLINE_DROP``.

Places are divided so that confirmation work can never shut out tracking:

- Every symbol-4 forward job that reserves staging grids also reserves, in the
  same cycle, one queue place for each CIR job those grids will produce.
- 32 of the 64 places are never used by ``JOB_CP``, ``JOB_SSS`` or
  ``JOB_PSS``. The cell control queues a confirmation's jobs only when the
  other 32 places have room for all of them.

Reservations
~~~~~~~~~~~~

There are eight staging grids (``NUM_GRIDS``) and four PDP buffers
(``NUM_PDP``). A job that needs a downstream buffer is eligible only while that
buffer is reserved for it, and the reservation is taken in the cycle the job
starts. The first symbol-4 forward job of a cell and slot reserves the slot's
PDP buffer, and every symbol-4 forward job reserves the two grids (ports 0 and
1) its CIRs will fill. The grid and PDP numbers travel in the job and its tag.

Every reservation records its owner: carrier, entry, generation and job (slot
and antenna). A release is honoured only when it names the current owner. A
late release from a job of a soft-reset carrier therefore cannot free a grid
that the other carrier now holds.

A symbol-4 forward job whose window read an invalid sample still hands its
grids to the channel estimator. The estimator releases them when the result
arrives and counts their CIRs as finished without starting them, so the PDP
buffer is released and the slot is marked unmeasured. A dropped job, a stale
result and a soft reset release what they hold in the same way, and a PDP
buffer whose remaining CIRs were dropped is released with its slot marked
unmeasured. This ordering keeps the queue free of circular waits, and a formal
progress property covers it.

FFT
~~~

``hoh_fft`` is a streaming radix-2\ :sup:`2` pipeline taking two samples per
cycle. It has one fixed latency, ``LATENCY``, for every size and direction,
measured from a job's first input beat to its first output beat and at most
L\ :sub:`FFT` = 2,304 cycles. Shorter transforms pass through the unused early
stages as plain delays, so jobs of mixed sizes and directions follow each other
with no idle cycle. The 1536-point size runs three interleaved 512-point
transforms read at stride 3 and a radix-3 combine at the output. A ping-pong
reorder buffer gives natural order and tracks the block maximum, and on readout
each bin is shifted to a 16-bit mantissa with the block exponent beside it. The
output never stalls, so every consumer accepts two elements per cycle. The tag
of a job is taken from its first input beat, with ``tag.invalid`` ORed over all
of the job's beats, and is the same on every output beat.

``hoh_post_fft`` relabels bin b as k = b - IFO wrapped to [-N/2, N/2), applies
the common phase exp(-j 2 pi IFO n0 / N) for the window start n0 and the ramp
of ``tag.ramp_step``, and emits ``hoh_elem_beat_t``. The start n0 is counted
without the wrap of the 48-bit index, from ``tag.start_index`` and the index
wraps modulo 3 in ``tag.start_wraps``, which the scheduler sets when it starts
the window, because 2^48 is not a multiple of 1,536. The ramp is the phase step
per subcarrier in 2^-32 turn that the scheduler sets from the backoff and the
frame fraction, and it moves CIR tap 0 onto the cell's timing. Pilots are
placed by ``tag.pilot_shift``, which the job generator takes from the cell
table with the generation, so no window in flight reads the table. Inverse jobs
pass through as ``ELEM_TAP`` elements with k = tap index. Every consumer of the
element bus relies on these rules:

- Elements leave in FFT bin order, lane 0 with bin 2j and lane 1 with bin
  2j + 1 on beat j, so k does not rise monotonically within a job (the
  post-FFT manual gives the order) and a consumer must place elements by k,
  not by arrival.
- Every beat of a job is sent, ``first`` on beat 0 and ``last`` on beat
  N/2 - 1, with ``lane_valid`` marking the lanes that carry an extracted
  element. A beat may carry none.
- Forward elements are halved after the rotation, so their exponent is the
  FFT exponent + 1. Inverse elements keep the FFT's mantissas and exponent.
  A consumer that combines elements of different jobs aligns them by this
  exponent.

Rotator
~~~~~~~

The rotator phase of sample n of a cell is fw n + offset modulo 2^32 (2^-32
turn). The start phase of a job is formed from the window's first index by a
pipelined 32 x 32 multiply that keeps the low half, so it never depends on the
order in which windows are served. Each cell holds an old and a new parameter
set and the reader selects per sample by comparing n with the effective index
m. A command that changes fw sets offset_new = offset_old + (fw_old - fw_new) m,
so the phase is continuous at m. Phase to amplitude conversion keeps spurs 80
dB below the carrier. The rotator absorbs any frequency drift, so IFO stays as
confirmation set it.

Generation tags
---------------

Every entry has a ``GEN_W`` = 4 bit generation, advanced when the entry is
freed and when its carrier is soft reset or disabled. Jobs, tags, measurements
and loop commands carry it. Every consumer compares it with the entry's current
generation, discards a stale result and releases what that result held. A
stale result could pass this check only if its entry were freed 16 times while
the result was in flight. That needs 16 seed and drop pairs within one record
latency, which firmware must not issue, and the hardware does not check it.

``JOB_REPLICA`` jobs carry carrier 0, entry = root and generation 0 but belong
to no cell. The scheduler therefore never removes them for a soft reset of
carrier 0 or for a generation change of entries 0 to 2, so a carrier started
and reset right after ``rst_n`` cannot hold back ``REPLICA_READY``.

Channel estimation and loops
----------------------------

LS estimates use the cell's pilot table, so the conjugate multiply is a sign
and swap. Each cell keeps its previous reference symbol's LS values per antenna
and port (4 x 200 complex at 20 MHz), read before they are overwritten.
Exponents of different jobs are aligned before values are combined.

- Frequency statistic. The sum of H_cur conj(H_prev) over ports and antennas,
  with the previous symbol interpolated onto the current pilot positions. A
  pair is used only when both symbols are valid, consecutive reference symbols
  of the cell and at most four symbols apart. The stored symbol is marked
  stale across a masked subframe, an invalid or dropped window and a soft
  reset.
- CIR. At the slot's last reference symbol the two symbols are averaged in time
  and interpolated in frequency onto the CIR grid of M points and step D
  subcarriers. One grid per port and antenna goes to a staging grid, and each
  becomes a ``JOB_CIR`` of size M. The tap spacing is one native sample at
  every bandwidth.
- Noise. The noise per element is the smaller of two estimates: the second
  difference of neighbouring LS pilots, which a flat channel cancels, and the
  mean PDP tap of the noise region outside the search window. The signal is
  the mean pilot power less the noise.
- PDP. The squared magnitude of the four CIRs accumulates in the slot's PDP
  buffer. The first path is the earliest tap at or before the strongest tap
  whose power exceeds both ``PEAK_FRACTION``/256 of the peak and
  ``NOISE_MULTIPLE``/16 of the expected noise of a window tap, taken from the
  measured noise and the interpolation's gain. Its fraction is the earlier
  of the parabola through the three taps around the first local maximum,
  corrected by a bias table, and a leading-edge estimate from the ratio of
  that maximum to the tap before it.
- Delay spread weights the taps above ``SPREAD_MULTIPLE``/16 of the window
  noise by their excess over that threshold, with the sequential divider and
  square root.
- Power, noise and SINR go through the dB converter in 1/256 dB, and the
  signal is formed from the received power and the noise by a table in dB.

The estimator hands the loops one ``hoh_meas_t`` per tracked cell and slot.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Meaning
   * - ``invalid``, ``dropped``
     - A window of the slot read an invalid sample, or a job of the slot was
       dropped.
   * - ``timing_valid``, ``timing_error``
     - A first path was found, and its position minus the cell's timing,
       signed, 1/256 sample.
   * - ``freq_valid``, ``freq_angle``
     - A frequency statistic was formed, and its angle, signed, 2^-16 turn.
   * - ``freq_span``
     - Mean spacing of the symbol pairs behind the statistic, in units of
       N/128 samples (1/128 of the useful symbol).
   * - ``rs_power``, ``noise``, ``sinr``, ``delay_spread``
     - The record fields of the slot.
   * - ``param_set``
     - Number of the parameter set the slot's windows were placed and
       rotated with.

A slot is measured when ``timing_valid`` is set and ``invalid`` and
``dropped`` are clear. Every other slot has no measurement, and both loops
coast. The frequency loop also needs ``freq_valid``.

``hoh_track_loop`` keeps per-cell state in a register file. The delay loop
filters the first-path error into the cell's timing (index and 8-bit
fraction). The frequency loop filters the angle of the frequency statistic,
divided by 2 pi times the symbol spacing over N, into fw. Both loops are second
order, with the acquisition gain set until lock and the tracking set after it.
A loop update is a ``hoh_loop_cmd_t`` that names the first sample of the slot
after the measured one. The scheduler accepts it only when no queued or running
window of the cell still uses the old set, and otherwise the loop keeps it. The
scheduler applies it at that index, or at the first slot none of whose windows
has been made if that slot has already begun, so a slot never mixes two
parameter sets. Each set carries a number, which the scheduler puts on every
window it rotates and the estimator passes on with the slot. A slot measured on
the set before the loop's latest has its errors referred to the latest set by
that set's step, and a slot on an older set is not used (tracking-loop manual,
Parameter sets).

Equalizer
---------

``hoh_equalizer`` (receiver only, ``rtl/eq``) takes the serving cell's
``JOB_DATA`` elements from the element bus and its least-squares pilots from
the channel estimator, and follows the equalization and held-symbol rules of
the interface manual.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``hoh_eq_capture``
     - Symbol buffer writes, the held-symbol rule and the queue of symbol jobs
   * - ``hoh_eq_pilots``
     - Pilot store writes, pilot exponents and offsets, and the pilot power in
       dB without the block exponent, which the reader adds back
   * - ``hoh_eq_reader``
     - One element every two cycles: data of both antennas, frequency
       interpolation of both ports and antennas, exponent alignment, time
       interpolation, and sigma^2 of the symbol
   * - ``hoh_eq_mimo``
     - Gram matrix, matched filter, normalization, the 2 x 2 solve per layer,
       SINR in 1/256 dB
   * - ``hoh_eq_recip``
     - Reciprocal from a 128-entry normalized table and one Newton step
   * - ``hoh_eq_out``
     - Element FIFO of one symbol, whole-symbol admission, ``EQ_DROPS``
       pulse

Symbol buffers hold both antennas of a symbol (6 x 2 x 1,200 x 32 bits, two
banks by resource-element parity, so the two lanes of a beat are written
together). The pilot store keeps three reference symbols (the last valid one,
the one arriving and one still read by queued jobs) in eight banks by antenna,
port and pilot parity, so both neighbouring pilots of every port are read in
one cycle. The reader reads the earlier reference symbol in the first cycle
of an element and the later one in the second, which gives one element every
two cycles, 2,400 cycles for a 20 MHz symbol against about 24,000 between
symbols.

The solve uses the closed form of the 2 x 2 case. With a(l) the diagonal of
H\ :sup:`H` H, g the off-diagonal element of G and z = H\ :sup:`H` y,

    x(0) = (G(1,1) z(0) - g z(1)) / (G(1,1) a(0) - |g|^2)

and the SINR of layer 0 is (G(1,1) a(0) - |g|^2) / (sigma^2 G(1,1)), and
symmetrically for layer 1, so each layer needs one reciprocal and two dB
conversions and no determinant. G and a carry 8 fraction bits below one
channel code squared, so a weak channel still gets a fine noise term. Before
the solve G and a are shifted together to 18 bits and z on its own to 20
bits, and the difference of the two shifts joins the exponent of the result,
so a weak serving cell beside a strong signal keeps its precision. The
reciprocal returns a mantissa and an exponent. sigma^2 comes from the pilot
power in dB less the SINR, turned back to a mantissa and exponent by a
256-entry table of 2^(i/256). The equalizer keeps the last two measured records
of the serving cell, and each pilot buffer takes its SINR from them when its
power is converted, comparing the window's last sample with the record's
``last_index`` plus L\ :sub:`bw` on the whole 48-bit index. The lag is taken
off the window side, so that the record keeps its ``last_index`` as released:
when the window's first pilots arrive, X = start + N - L\ :sub:`bw` is formed
in two 24-bit halves, and the newest record is late for the window when
(``last_index`` - X) modulo 2^48 is below 2^16. That takes a 24-bit subtraction
of the low halves, a compare of the high halves with X or X + 2^24 by its
borrow, and a zero test of bits 23:16. A window's pilots arrive far less than
2^16 samples after its end, so no record due later than that can have been
released by then. The newest record is marked settled once it has counted for
a window, and a settled record is not compared again. The estimator's
least-squares values are sqrt(2) times the channel, and the output stage
multiplies by sqrt(2) to restore the unit scale. The tables are in ``hoh_eq_tables_pkg``, which
``rtl/eq/gen_eq_tables.py`` writes.

Record release
--------------

The measurement of a cell and slot is held until tick(``last_index``) +
D\ :sub:`bw`, when the record is assembled and released to the DMA, so the
latency depends on neither beat jitter nor write-buffer delay. A slot without
a measurement is released at the same time with ``NO_MEAS``.

Flow control
------------

Most unit boundaries carry valid and ready. Three paths have no ready and rely
on a bound instead.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Rule
   * - Element bus, FFT output
     - Never stalls. Every consumer accepts two elements per cycle.
   * - Measurements to ``hoh_track_loop``
     - ``meas_ready_o`` of the loop must never be low when a measurement
       arrives. The bound below holds it, and the core checker asserts it
       (``a_meas_ready``) in every top-level simulation.
   * - Snapshot words to ``hoh_report_dma``
     - The DMA counts the 136 beats of a snapshot itself and takes no last
       flag. The core checker asserts that the estimator's
       ``chest_snap_last_o`` falls on the beat that ends the count
       (``a_snap_last``).

The loop holds 21 measurements before it refuses one: 16 in its measurement
FIFO, one in the sequencer and four whose commands wait in the command FIFO.
It refuses only when the scheduler holds back the command at the head of that
FIFO, which it does while a window of the cell that uses the old parameter set
is queued or running. Those windows were queued before the measurement that
produced the command, so they have started by the time the FFT budget gives
for their slot (less than D\ :sub:`bw`) and end N/2 + 16 cycles later.
Measurements of one cell arrive between tick(``last_index``) and
tick(``last_index``) + D\ :sub:`bw`, at least one slot less D\ :sub:`bw`
apart (86,528 cycles at 20 MHz). A backlog together with the measurements that
arrive while the head command waits therefore spans less than that spacing and
holds at most one measurement per cell, 16 in all, which is below 21. The
sequencer needs at most 102 cycles per update, 1,632 cycles for 16 cells.
Note that the bound rests on the FFT budget, because a window job waits in
the queue until its capture limit at most, and at narrow bandwidths that limit
lies several slots after the window. The estimator has no backpressure.

Cycle time
----------

Deadlines and release times are 32-bit cycle times. The core, the scheduler,
the channel estimator and the record assembler each keep their own cycle
counter, and times formed in one unit are compared in another (the PSS
generator's replica deadlines and the estimator's ``JOB_CIR`` deadlines in
the scheduler). The counters agree because they leave the core reset in the
same cycle and count every cycle after it. No unit may gate its counter or
reset it by soft reset, and the core checker asserts that all four agree
(``a_cycle_counters``).

Numeric formats
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Format
   * - Sample, element, tap
     - 16-bit signed I and Q, block exponent ``EXP_W`` = 6 bits for FFT output
   * - Sample index
     - 48-bit unsigned, modulo 2^48
   * - Timing
     - Index plus ``FRAC_W`` = 8 bit fraction of the carrier's own sample
   * - Phase, rotator word
     - 32-bit, 2^-32 turn (per sample for the word)
   * - Frequency offset
     - 32-bit signed, 1/65,536 subcarrier
   * - Power, noise, SINR, confidence
     - 16-bit signed, 1/256 dB
   * - PSS metric
     - 16 bits per half-frame, 19-bit sum, 24-bit field, 2^-16 units
   * - Cycle time, deadline
     - 32-bit, modulo 2^32
   * - Loop gains
     - 16-bit U0.16

Budgets
-------

FFT time
~~~~~~~~

A 20 MHz slot is 168,960 cycles. At full scanner load (16 FDD cells, two
antennas, tracking) the forward jobs take 64 x 1,024 = 65,536 cycles and the
CIR jobs 64 x 256 = 16,384 cycles, 48.5 % of the slot. When all 16 cells are
time aligned, their last reference symbols give a burst of 32 forward and 64
CIR jobs, 49,152 cycles of FFT input.

With eight grids, four symbol-4 forward jobs can hold grids at once. A grid
pair is turned around in T\ :sub:`g` = 16 + L\ :sub:`FFT` + N/2 + 64 cycles
(start pulse, FFT, last output beat, grid write and CIR enqueue), 3,408 cycles
at 20 MHz, which is less than the 4,096 cycles of input of the four forward
jobs. Since the FFT latency does not depend on size, the FFT input therefore
never idles during the burst, which takes exactly 49,152 cycles. The last
symbol-4 forward job starts at most 59 + 1,024 + 31 x 1,024 + 56 x 256 =
47,163 cycles after the tick of its window's last sample, against a capture
limit of (8,128 - 2,047) x 11 - 16 = 66,875 cycles.

Record latency
~~~~~~~~~~~~~~

D\ :sub:`bw` is the sum of these terms, rounded up to a multiple of 512:

- L\ :sub:`issue` = P + 48. From the tick of the last sample to the earliest
  start pulse (period close, capture write, job generation, queue and tree).
- B = 1,024. A job of the largest size that started just before.
- W\ :sub:`own`. The aligned burst of the carrier's eight entries at its own
  bandwidth, the largest over C = 0, 1, 2 confirming entries of
  (8 - C)(N + 2M) + 5 C N, where a tracked entry needs two forward and four CIR
  jobs and a confirmation at most ten forward jobs.
- W\ :sub:`other` = 38,912. The same burst of the other carrier at 20 MHz,
  the largest it can be.
- R. Idle input while grids turn around, at most four rounds of
  max(0, T\ :sub:`g` - 2N - 4M) for the carrier's own sixteen symbol-4 forward
  jobs.
- L\ :sub:`tail` = 16 + L\ :sub:`FFT` + L\ :sub:`meas` = 3,344, with
  L\ :sub:`meas` = 1,024 for post-FFT, PDP, first path, delay spread, dB
  conversion, loop update and record assembly.

.. list-table::
   :header-rows: 1
   :widths: 12 10 10 12 10 10 12 12

   * - Bandwidth
     - L\ :sub:`issue`
     - W\ :sub:`own`
     - W\ :sub:`other`
     - R
     - B + L\ :sub:`tail`
     - Sum
     - D\ :sub:`bw`
   * - 1.4 MHz
     - 224
     - 3,584
     - 38,912
     - 6,720
     - 4,368
     - 53,808
     - 54,272
   * - 3 MHz
     - 136
     - 5,632
     - 38,912
     - 5,952
     - 4,368
     - 55,000
     - 55,296
   * - 5 MHz
     - 92
     - 9,728
     - 38,912
     - 4,416
     - 4,368
     - 57,516
     - 57,856
   * - 10 MHz
     - 70
     - 19,456
     - 38,912
     - 0
     - 4,368
     - 62,806
     - 62,976
   * - 15 MHz
     - 63
     - 30,720
     - 38,912
     - 0
     - 4,368
     - 74,063
     - 74,240
   * - 20 MHz
     - 59
     - 38,912
     - 38,912
     - 0
     - 4,368
     - 82,251
     - 82,432

The receiver (one carrier, four entries, the serving cell's data windows) stays
well inside this budget, so both variants use one table. The FFT must meet
``LATENCY`` <= 2,304 and the estimator L\ :sub:`meas` <= 1,024 for the table to
hold.

Note that the 20 MHz capture check above assumes no confirmation in the
burst. With two confirmations per carrier aligned with the burst, the last
symbol-4 forward job can start about 67,600 cycles after its window closed,
slightly past the capture limit. The confirmation windows of one occurrence
span more than 7,680 samples, which makes this alignment unlikely but not
impossible, so it is a limit of the specification.

Memory
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Memory (scanner)
     - Contents
     - Size
   * - Capture
     - 4 streams x 8,192 x 33
     - 1.08 Mbit
   * - PSS accumulation
     - 2 carriers x 28,800 x about 20
     - 1.15 Mbit
   * - Pilot tables
     - 16 cells x 1,000 x 32
     - 512 kbit
   * - Channel store
     - 16 cells x 800 x 32
     - 410 kbit
   * - FFT reorder and delay lines
     - about 4,096 x 2 x 40
     - 330 kbit
   * - Staging grids
     - 8 x 512 x 32
     - 128 kbit
   * - PDP buffers
     - 4 x 512 x 32
     - 64 kbit
   * - SSS candidates and signs
     - 336 x 62 + 3 x 62
     - 21 kbit
   * - Held SSS elements
     - 4 positions x 2 antennas x 64 x 32
     - 16 kbit
   * - Replicas
     - 3 x 128 x 32
     - 12 kbit
   * - EDF queue
     - 64 x 194
     - 12 kbit
   * - Equalizer symbol buffers (receiver)
     - 6 x 2 x 1,200 x 32
     - 461 kbit
   * - Equalizer pilot store (receiver)
     - 3 x 2 x 2 x 200 x 32
     - 77 kbit
   * - Equalizer output FIFO (receiver)
     - 1,200 x 131
     - 157 kbit

Timing
~~~~~~

The design is pipelined for 2.959 ns at the slow ASAP7 corner. Every
multiplier is registered on both sides, and one wider than 16 x 16 is split
over two stages. Adder chains are at most 32 bits per stage, comparator trees
at most two levels per stage, and RAM outputs are registered before
arithmetic. The 48-bit index compares are split.

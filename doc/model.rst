Reference model
===============

The reference model is a floating-point, transaction-level model of the
Hoheria-OFDMRX chain, written in Python with NumPy and SciPy from the interface
and architecture manuals. It also holds the waveform generator that feeds the
testbench. It lives in ``dv/model/hoh_model`` and is run with
``PYTHONPATH=dv/model``. The model never reads the RTL, and expected values
given to a scoreboard come only from it or from the planted truth.

.. list-table:: Modules
   :header-rows: 1
   :widths: 18 82

   * - Module
     - Contents
   * - ``lte``
     - Numerology of the six bandwidths, frame layout, PSS, the standard SSS
       (3GPP TS 36.211, section 6.11.2), SSS table and sign layout, CRS
       positions and the pilot-table layout.
   * - ``waveform``
     - Scenario to streams, truth and tables.
   * - ``ingress``
     - Capture words with one index per tick period, tick times and PPS
       capture.
   * - ``decim``
     - The model's own halfband and third-band cascade, its response figures
       and a response comparison for another implementation's taps.
   * - ``search``
     - PSS metric, accumulation, the write and invalid rules, peak list.
   * - ``cp``, ``confirm``
     - CP maximum-likelihood estimator, offset split, the confirmation
       sequence (CP stage, PSS check at IFO - 1 to IFO + 1, SSS detection)
       and the order in which the peaks of a list take confirmations.
   * - ``rotator``, ``fft``
     - Rotator words and old and new parameter sets, transforms, post-FFT
       relabelling, common IFO phase and ramp.
   * - ``sss``
     - PSS check over the channel groups, the joint least-squares PSS channel
       of the three roots (``numpy.linalg.pinv`` per group, over the elements
       delivered at the shift, with the timing ramp taken from the slope
       between groups removed before the fit and put back after it) or the
       element-wise one, 336-candidate detection with the root's signs and
       the confidence. ``confirm`` holds the reset ``SSS_THRESHOLD``.
   * - ``chanest``
     - LS estimates, interpolation, CIR, PDP, noise, first path with bias
       table, delay spread, power and SINR codes.
   * - ``loops``, ``track``
     - Frequency pair statistic, second-order loops, lock detection and the
       per-slot tracking chain that builds the expected record.
   * - ``record``
     - Bit-exact packing of ``hoh_record_t`` and the scoreboard comparison.
   * - ``equalizer``, ``receiver``
     - 2x2 MMSE and MRC with per-element SINR, and the serving-cell chain
       with the interpolation weights, noise and held-symbol rules of the
       interface manual.
   * - ``snapshot``
     - The four CIRs of a measured slot, every tap, as the snapshot check
       needs them.

Waveform generator
------------------

A scenario is a JSON object with a ``seed``, an ``sss_mode`` (``random`` or
``standard``) and a list of ``carriers``. Each carrier is generated at
fs = N x 15 kHz from whole radio frames, and every cell of it is built on its
own resource grid:

- PSS from the Zadoff-Chu definition on port 0, SSS from the candidate table
  times the root's signs on port 0, in the positions of the duplex mode. The
  other ten elements of the central 72 subcarriers in those symbols are empty.
- CRS for ports 0 and 1 from a random QPSK pilot table in the layout of the
  interface manual, with v_shift = N_ID mod 6. A port is silent where the
  other port has a pilot.
- QAM data on every other element, on two ports (``layers`` = 2) or port 0
  only (``layers`` = 1).
- TDD cells send nothing in uplink subframes and only three DwPTS symbols in
  special subframes.

Each cell is delayed by its ``timing`` plus the delay of each path, as phase
slopes over the whole frame-periodic record, so every delay is exact. Each
path has one power and an independent random phase per receive antenna and
port, and the powers are normalized to unit sum. The cell is then scaled by
its ``power_db`` and rotated by its ``freq_offset`` (subcarriers) at the
absolute sample index. Noise is added per antenna at ``snr_db``, which is the
SNR per resource element of a cell with ``power_db`` = 0 and one port
transmitting (a pilot element). The sum is scaled to ``backoff_db`` below full
scale, rounded and saturated to 16 bits.

.. list-table:: Scenario keys
   :header-rows: 1
   :widths: 22 16 62

   * - Key
     - Default
     - Meaning
   * - ``bandwidth``
     -
     - "1.4", "3", "5", "10", "15", "20" or a bandwidth code.
   * - ``frames``
     - 2
     - Radio frames in the record.
   * - ``start_index``
     - 0
     - Index of the first sample.
   * - ``snr_db``, ``backoff_db``
     - 20, 12
     - Noise and input level.
   * - ``extended_cp``, ``tdd``, ``tdd_config``
     - false, false, 1
     - Carrier defaults, which a cell may override.
   * - ``gaps``, ``overflow``
     - none
     - Lists of [antenna, first sample, count].
   * - ``noise_only``
     - false
     - Leave the cells out of the sum, keeping their truth.
   * - cell ``cell_id``
     -
     - Physical identity 3 N1 + N2.
   * - cell ``timing``
     - 0
     - Arrival of the first path of frame 0, samples from ``start_index``.
   * - cell ``freq_offset``, ``power_db``, ``phase``
     - 0, 0, 0
     - Offset in subcarriers, power, start phase in turns.
   * - cell ``taps``
     - [[0, 0]]
     - Paths as [delay in samples, power in dB]. The first path should have
       delay 0 and can be weaker than the strongest.
   * - cell ``serving``, ``layers``, ``data_order``
     - false, 2, 16
     - Keep the grid for EVM, data layers, QAM order (4, 16, 64).

.. list-table:: Output files
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``stream<s>.txt``
     - One line per tick period of stream s: I, Q, overflow, present. A line
       with present = 0 is a gap (no beat is sent) and holds zeros.
   * - ``streams.npz``
     - The same samples for the model.
   * - ``sss_candidates.hex``, ``sss_signs.hex``
     - Table words in register order, two 32-bit words per entry.
   * - ``pilots_c<c>_id<id>.hex``
     - The cell's 1,000 pilot-table words.
   * - ``truth.json``
     - Tables, scale, gaps and, per cell, identity, duplex, prefix, timing,
       the timing of every slot as index, fraction and 1/256 code, offset,
       powers, paths, path gains and pilot codes.
   * - ``grids.npz``
     - Transmitted grids of serving cells, for EVM.

Command line
------------

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Command
     - Output
   * - ``python3 -m hoh_model waveform SCENARIO DIR``
     - Streams, truth and tables. SCENARIO is a file or inline JSON.
   * - ``python3 -m hoh_model search DIR``
     - ``peaks_c<c>.json``, the expected peak list of one search cycle.
   * - ``python3 -m hoh_model track DIR``
     - ``records_c<c>.json`` and ``.hex``, the expected records of the planted
       cells seeded at their truth. ``--snapshots`` adds
       ``snapshots_c<c>.txt`` (a line per measured slot with carrier,
       identity, ``last_index``, first path and M, then a line of M taps per
       CIR q = 2a + p), and ``--mask`` replaces the duplex's subframe mask.
       A ``seed.json`` in DIR moves a cell's seed off its truth and starts it
       at a later slot (testbench manual, File formats). ``--unmeasured N``
       makes the first N slots of each cell without windows, reported as
       unmeasured slots in which the loops coast, and ``--records NAME``
       writes ``NAME_c<c>`` in place of ``records_c<c>``.
   * - ``python3 -m hoh_model receiver DIR``
     - ``elements_c0.txt``, the serving cell's equalized symbols (a line per
       symbol with slot count, slot, symbol, invalid flag, mode and element
       count, then a line per element with k, a data flag, the values sent on
       ports 0 and 1, the model's two layer estimates and SINR codes). The
       estimates are written as the stream carries them, rounded and
       saturated at 16 bits. A near-singular channel can put a few elements
       far outside that range, and unsaturated values would then dominate
       the model's EVM.
       ``--mode mmse`` or ``mrc``, ``--slots`` and ``--mask``.
   * - ``python3 -m hoh_model fft DIR``
     - Random full-scale blocks with their NumPy transforms.
   * - ``python3 -m hoh_model decim BW DIR``
     - The model's decimator stages and response figures.

Scenario runs belong in ``build/model/``.

Chain model
-----------

Transforms are unitary (1/sqrt(N)), which is the scale of the interface
manual's power fields, so one unit of transmitted energy per element reads
back as one unit times the square of the input scale. The decimated sample j
is aligned with native index j x N/128, and search positions are that index
modulo 9,600. The rotator multiplies sample n by exp(j 2 pi (fw n + offset)
2^-32), so removing an offset of e subcarriers takes fw = -e 2^32 / N. The
post-FFT ramp for a window started B samples before the integer timing, with
fraction f, is k (B + f) / N turns, which puts the first path on CIR tap 0.
The timing that places a tracked cell's windows is the loop's frame start
rounded to 1/256 sample, as the loop command carries it.

The CIR is the inverse transform (1/M) of the M-point grid with step D, with
zeros outside the occupied band. First path, delay spread and the noise
region follow the architecture manual, searched over the taps -M/8 to
M/2 - 1. The bias table is made by the model for each bandwidth from a
noise-free single path through the same interpolation and CIR.

.. list-table:: Scoreboard tolerances (``record.TOLERANCE``)
   :header-rows: 1
   :widths: 30 20 50

   * - Field
     - Tolerance
     - Reason
   * - frame start with fraction
     - 16 / 256 sample
     - Fixed-point CIR, interpolation and bias table.
   * - ``timing_error``
     - 16 / 256 sample
     - As above, compared when both records have ``TIMING_VALID``.
   * - ``freq_offset``, ``freq_error``
     - 656 (0.01 subcarrier)
     - CORDIC angle and fixed-point statistic.
   * - ``freq_word``
     - 0.01 subcarrier
     - Converted to a word step with the record's N.
   * - ``rs_power``, ``noise``, ``sinr``
     - 1, 1.5, 1.5 dB
     - Block exponents and dB converter.
   * - ``delay_spread``
     - 0.25 sample
     - Divider and square root. Compared only where the model's ``sinr`` is
       at least 5 dB, below which the spread is not specified to this
       tolerance (channel-estimator manual, First path and delay spread).
   * - identity, carrier, entry, slot, prefix, duplex, bandwidth, PPS count
       and phase, ``last_index``, lock, flags
     - exact
     - ``pps_offset`` is checked through ``pps_offset - frame_start``.

Assumptions
-----------

The model fills the points below, on which the manuals are silent, as stated.
Each is a single constant or function in the named module.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Point
     - Assumption
   * - Decimation phase
     - Outputs sit on native indices that are multiples of N/128. Filters are
       zero-phase in the model, so the group delay is not modelled.
   * - Stored hypothesis
     - The accumulation keeps the hypothesis of the last half-frame that
       wrote the position.
   * - Peak suppression
     - A position is dropped when a strictly larger value of the same root
       lies within two positions, circularly over the 9,600 positions. Equal
       values do not suppress each other.
   * - Peak index
     - The native index of the window start in the last half-frame of the
       cycle.
   * - CP positions
     - Symbols four and more before the PSS, stepped back by whole
       other-prefix symbols. For a TDD cell with normal prefix they lie in the
       previous slot, so the best shift is N/128 samples early. Correlation
       length is the other-symbol prefix, shifts -8 to +8, rho = 1.
   * - Half-subcarrier split
     - IFO = floor(e + 1/2).
   * - SSS second best
     - The second largest metric over every position and candidate.
   * - Interpolation
     - Linear in the occupied-element index (DC skipped), flat beyond the
       outer pilots. The CIR uses the union of both reference symbols' pilots
       of a port.
   * - Window noise gain
     - Computed from the interpolation weights of port 0, normal prefix and
       v_shift 0 for every bandwidth, as the largest tap noise in the window.
   * - Three-tap fraction
     - Parabola through the PDP values (power, not magnitude). The
       leading-edge table is interpolated in floating point, not in its
       0.25 dB steps.
   * - Frequency error of a slot
     - Angle of the sum of the slot's pair statistics times N / (2 pi) over
       the mean pair spacing in samples.
   * - Loop form
     - rate += KI e, value += KP e + rate, once per slot with a measurement.
       Without a measurement the value advances by the rate. The gains of the
       state before the update are used.
   * - Lock test
     - A slot without ``FREQ_VALID`` leaves the settled frequency sum as it
       is, and a sum not yet written passes.
   * - Loop command
     - Effective at the first sample of the next slot. The model does not
       follow a command that the scheduler applies a slot late.
   * - Slot without measurement
     - ``rs_power`` and ``noise`` are coded ``0x8000``, ``sinr`` and
       ``delay_spread`` are zero, and ``last_index`` is that of the nominal
       window of the last reference symbol, also in a masked subframe.
   * - Equalizer noise
     - The SINR in the noise variance is that of the latest measured record
       released by the end of the window of the reference symbol whose pilot
       power sets the variance. The release is taken as ``last_index`` plus
       D\ :sub:`bw` in samples.

Agreement with the design
-------------------------

The model's findings below are settled in the interface and architecture
manuals. The table gives the rule and where the model stands against it.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Point
     - Rule of the manuals
     - Model
   * - PSS check at IFO - 1 and IFO + 1
     - A complete check needs 65 SSS bins. The design takes the SSS element
       that falls on DC, and the PSS elements on DC and on k = -32 or +32, as
       zero (architecture manual, confirmation step 4).
     - ``sss.pss_check`` and ``sss.detect`` use the bins they are given. The
       SSS unit testbench zeroes those bins, while the chain in ``confirm``
       passes whole spectra and so keeps them.
   * - ``rs_power`` and ``sinr``
     - ``rs_power`` is the signal S = max(R - N, R / 64) and ``sinr`` is
       S / N (interface manual, Records).
     - Same, with F(x) computed exactly rather than from its table, and
       ``sinr`` saturating at -32,768 rather than -32,767.
   * - ``sinr`` and ``delay_spread`` of a slot without a measurement
     - ``sinr`` is ``0x8000`` and ``delay_spread`` zero.
     - ``sinr`` is zero (Assumptions above), which differs.
   * - CP windows across a slot start
     - Windows one normal-prefix symbol apart, so those after the slot start
       sit N/128 samples later in their symbols (architecture manual,
       confirmation step 1).
     - Windows stepped back by whole other-prefix symbols (CP positions
       above).

Self-check
----------

``make test-model_selfcheck`` runs ``dv/model/selfcheck.py``, which checks the
model on its own waveforms. It is not a test of the design. The figures below
are from that target.

.. list-table::
   :header-rows: 1
   :widths: 58 42

   * - Check
     - Result
   * - First-path timing, 20 MHz, 10 dB, single path, 95 slots
     - RMS 0.0063 sample (bound 1/32)
   * - Delay loop, 60 records after lock, seed 0.1 sample late
     - lock at slot 25, RMS 0.0007 sample (bound 1/16)
   * - Frequency loop after lock
     - RMS 0.00003 subcarrier
   * - SINR, 20 MHz, planted 10 dB
     - mean 9.98 dB
   * - Search, 1.4 MHz, 0 dB, two cells, four half-frames
     - both found at the planted position and hypothesis
   * - Noise only, reset threshold
     - no peak (largest 0.133)
   * - CP estimator, 5 MHz, 10 dB, planted 1.23 subcarrier
     - residual 0.2345, shift 0
   * - Standard SSS, N1 = 55 on each root
     - correct with signs, N1 74 and 122 without
   * - First-path bias correction
     - within 0.0002 sample
   * - Equalizer EVM, 5 MHz, 25 dB, three paths
     - MMSE -20.3 dB, MRC -22.8 dB
   * - Record packing, rotator continuity, decimator alias rejection
     - exact, exact, 54.1 dB worst

Probes
------

``python3 dv/model/probes.py`` runs these cases outside CI, with the methods of
the channel-estimator and tracking-loop manuals and the reset register values.
They concern the specified methods, so the design is expected to show them too.
The top-level figures of the requirements come from ``make measure``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Result
   * - Single path, 20 MHz, 10 dB, seed 0.1, 0.25 and 0.4 sample late
     - Lock at slot 30, 30 and 31, RMS 0.0043, 0.0022 and 0.0028 sample
       over 60 records after lock (target 1/16).
   * - Three paths at 0 (-3 dB), s (0 dB) and 3s (-6 dB) samples, 20 MHz,
       10 dB, two seeds each, RMS over 60 records after lock
     - RMS 0.82 and 1.15 sample at s = 1.7, 0.23 and 0.028 at 2.5, 0.174 and
       0.036 at 3.3 (target 1/4), 0.036 and 0.009 at 4.5, 0.113 and 0.012 at
       6.5, 0.059 and 0.010 at 13.
   * - Loop equilibrium over 60 random path phases, same channel, no noise
     - RMS 0.057, 0.089, 0.070 and 0.053 sample, largest 0.30, 0.227, 0.21
       and 0.13, at s = 2.5, 3.3, 4.5 and 6.5. At s = 3.3 the error is the
       cross term of the first two paths in the four CIRs, which moves the
       parabola and the leading edge alike.
   * - First path with the loops frozen at the truth, 38 slots, fractions 0
       and 0.5
     - More than one sample off in 0 slots at 1.4 MHz and 0, 5 and 10 dB,
       and at 20 MHz and 0 and 10 dB.
   * - Mean of ``rs_power``, ``noise`` and ``sinr`` over 20 records less the
       planted values, single path, 0, 10 and 25 dB
     - Within 0.52 dB at every bandwidth and SNR. The largest are at 1.4 MHz
       and 0 dB (``rs_power`` -0.52 dB, ``sinr`` -0.51 dB), and at 25 dB the
       noise reads at most 0.25 dB high.
   * - Frequency, 5 dB, planted -2.2, -0.5, +1.5 and +2.2 subcarrier, seeded
       0.02 subcarrier and 0.2 sample off, RMS over 60 records after lock
     - Lock at slot 32 in every case, residual 0.00012 to 0.00047
       subcarrier at 1.4 MHz and 0.00011 to 0.00036 at 20 MHz (target
       0.01).
   * - Acquisition, 1.4 MHz, 0 dB, eight trials, top four peaks confirmed
     - 8 of 8 correct with the reset ``SSS_THRESHOLD`` of 512. With the
       former 768 two trials were lost, whose right identities came out at
       confidence 712 and 665.
   * - Three time-aligned sectors of one N1, 1.4 MHz, 10 dB, three seeds
     - With the element-wise PSS channel all nine identities are wrong,
       because each root's estimate holds the other two PSS element by
       element. With the joint estimate all nine are right, with confidences
       of 2.8 to 5.8 dB.

Search path
===========

The search path turns every enabled stream into 1.92 Msps samples, correlates
them with the three primary synchronization signals and keeps a list of the
strongest positions per carrier. It is made of three units:
``hoh_search_decim`` (one per stream), ``hoh_pss_gen`` (one, serving both
carriers) and ``hoh_pss_search`` (one per carrier). The searcher is split into
``hoh_pss_corr`` (window sweep and partial correlations), ``hoh_pss_hyp``
(frequency hypotheses and normalization) and ``hoh_pss_peaks`` (peak list).
Constant tables are written by ``dv/unit/search/gen_search_tables.py`` into
``hoh_search_decim_rom`` (halfband, third-band and band stage taps),
``hoh_pss_gen_rom`` and ``hoh_pss_search_recip``.

Decimator
---------

The decimator takes the ingress sample bus and applies up to four halfband
stages, or a third-band stage and two halfbands, as the bandwidth requires.
From 3 to 20 MHz a band stage (BS) follows at 1.92 Msps without decimation.
It stops the data subcarriers outside the centre 72 that the last halfband
passes, so that they do not enter the window energy of the searcher. At
1.4 MHz the carrier holds nothing outside the centre 72 subcarriers and the
stage is not used. Every stage is a symmetric FIR that computes one output per
decimation period by stepping through its distinct coefficients, with the two
samples of a pair added before the multiply. The first stage (HB1 or TB) has a
multiplier for each of I and Q, the later stages share one multiplier between
I and Q.

.. list-table:: Stages per bandwidth
   :header-rows: 1

   * - Bandwidth (MHz)
     - Stages
     - Decimation
     - Group delay (native samples)
     - Latency (cycles)
   * - 1.4
     - none
     - 1
     - 0
     - 2
   * - 3
     - HB4, BS
     - 2
     - 39
     - 52
   * - 5
     - HB3, HB4, BS
     - 4
     - 87
     - 68
   * - 10
     - HB2, HB3, HB4, BS
     - 8
     - 183
     - 84
   * - 15
     - TB, HB3, HB4, BS
     - 12
     - 269
     - 79
   * - 20
     - HB1, HB2, HB3, HB4, BS
     - 16
     - 375
     - 94

Each output carries the native index of the input sample it is aligned with,
which is the index of the last native sample used less the group delay. The
latency is counted from the ingress pulse of that last sample to
``decim_sample_valid_o``. The output phase is free running from the last soft
reset, so consecutive output indices differ by exactly the decimation factor
but need not be multiples of it.

An output is flagged invalid when any native sample within its span (group
delay on either side of the aligned index) was invalid, or was not yet received
after the last soft reset. The bandwidth input may only change under soft
reset.

Filter taps
~~~~~~~~~~~

All three filters are Kaiser-windowed sinc designs (beta 5.0) normalized to
unit DC gain. Coefficients are held in Q1.14. A pair coefficient is stored as twice the
tap value and multiplies the halved pair sum, so the pair sum keeps 16 bits.

.. list-table:: Halfband, 19 taps
   :header-rows: 1

   * - Offset from center
     - Code
     - Tap value
   * - 0
     - 8196
     - 0.50024
   * - +-1
     - 10150
     - 0.30975
   * - +-3
     - -2697
     - -0.08231
   * - +-5
     - 992
     - 0.03027
   * - +-7
     - -300
     - -0.00916
   * - +-9
     - 43
     - 0.00131

.. list-table:: Third-band, 17 taps
   :header-rows: 1

   * - Offset from center
     - Code
     - Tap value
   * - 0
     - 5471
     - 0.33392
   * - +-1
     - 8738
     - 0.26666
   * - +-2
     - 3928
     - 0.11987
   * - +-4
     - -1251
     - -0.03818
   * - +-5
     - -691
     - -0.02109
   * - +-7
     - 147
     - 0.00449
   * - +-8
     - 42
     - 0.00128

.. list-table:: Band stage, 31 taps, edge 600 kHz at 1.92 Msps
   :header-rows: 1

   * - Offset from center
     - Code
     - Tap value
   * - 0
     - 10241
     - 0.62506
   * - +-1
     - 9542
     - 0.29120
   * - +-2
     - -3544
     - -0.10815
   * - +-3
     - -1216
     - -0.03711
   * - +-4
     - 2219
     - 0.06772
   * - +-5
     - -619
     - -0.01889
   * - +-6
     - -849
     - -0.02591
   * - +-7
     - 825
     - 0.02518
   * - +-9
     - -444
     - -0.01355
   * - +-10
     - 242
     - 0.00739
   * - +-11
     - 90
     - 0.00275
   * - +-12
     - -156
     - -0.00476
   * - +-13
     - 37
     - 0.00113
   * - +-14
     - 38
     - 0.00116
   * - +-15
     - -24
     - -0.00073

The tap at +-8 rounds to zero and is not stepped through, so the band stage
takes 15 coefficients, 30 cycles a sample with I and Q sharing the multiplier.
Its noise gain g, the sum of the squared taps, is 0.59948.

Products are truncated by 8 bits and accumulated in 26 bits. The stage output
is rounded to 16 bits and saturated.

Response
~~~~~~~~

The design target is a passband within 0.05 dB of unity up to 0.6 MHz at
1.4 MHz and up to 0.5 MHz at the other bandwidths, which covers the PSS with a
2.2-subcarrier offset, at least 50 dB rejection of every tone that aliases onto
the band within 0.6 MHz of DC at 1.92 Msps, and from 3 to 20 MHz at least 40 dB
rejection from 0.7 MHz to the band edge. The test ``search_decim_response``
sweeps complex tones through each bandwidth and compares the gain and phase at
the labelled index with a NumPy model of the quantized cascade, within 5e-4 in
complex gain and 2e-3 rad in phase.

.. list-table:: Measured by ``make test-search_decim_response``
   :header-rows: 1

   * - Bandwidth (MHz)
     - Worst passband gain (dB)
     - Worst alias tone (dB)
     - Worst tone at 0.7 to 0.9 MHz (dB)
   * - 1.4
     - 0.0001
     - no filter
     - no filter
   * - 3
     - -0.023
     - -60.7
     - -47.9
   * - 5
     - -0.015
     - -61.1
     - -47.9
   * - 10
     - 0.012
     - -61.2
     - -47.9
   * - 15
     - 0.018
     - -61.1
     - -47.9
   * - 20
     - 0.013
     - -61.2
     - -47.9

Replica generator
-----------------

``hoh_pss_gen`` builds d_u(n) for the roots 25, 29 and 34 as given by equation
4.1 of the thesis "Long Term Evolution - Orthogonal Frequency Division
Multiplexing Time and Frequency Synchronization Techniques", section 4.7. The
phase index q = u m (m + 1) / 2 mod 63 (m = n below 31, n + 1 from 31 on) is
stepped by modular adds, two bins per cycle. Element n goes to bin n - 31 for
n below 31 and to bin n - 30 otherwise, so the 62 elements sit on both sides of
an empty DC bin of a 128-bin grid. A 32-entry table gives cos and sin of
2 pi q / 63 with amplitude 2^14, and the upper half of the circle is read
mirrored.

After ``rst_n`` the generator pushes three ``JOB_REPLICA`` jobs (128-point
inverse, entry field = root 0, 1, 2) to the scheduler. Each started job drives
its 64 input beats from exactly 16 cycles after ``sched_gen_start_i``. Results
are taken from the post-FFT element bus (``ELEM_TAP``, ``tag.job_type`` equal
to ``JOB_REPLICA``, root from ``tag.entry``) and scaled with the block
exponent:

    replica = saturate(round(mantissa * 2^(exponent - 9)))

so that a stored replica is 32 times the unit-amplitude time-domain sequence, in
10-bit signed I and Q. The bias of 9 assumes an unnormalized inverse transform.
Taps are stored by parity in two banks per root, so both taps of a beat are
written in one cycle, with one copy per reader. ``gen_search_replica_ready_o``
rises once 128 taps of each root are written and stays high until ``rst_n``.
Soft reset does not reach the generator.

Searcher
--------

Correlation
~~~~~~~~~~~

Both antennas of a carrier arrive in the same cycle with the same index. Every
sample is written into a 128-deep history per antenna (invalid samples as zero)
and starts a sweep over the window, oldest sample first, one tap per cycle.
Sixteen 16 x 10 multipliers form, per antenna, r x and r conj(x) products for
the root 25 and root 29 replicas. Root 34 is the time-domain conjugate of
root 29, so its terms reuse the root 29 products. Products are summed into four
32-sample partials per root and antenna (32 bits). Four squarers accumulate the
window energy E of both antennas in 40 bits.

Hypotheses and metric
~~~~~~~~~~~~~~~~~~~~~

For hypothesis h (-4 to +4, 7.5 kHz each), the partial of segment s is turned
back by h s pi/4. Quarter turns are swaps and negations. Odd eighths are
multiplied by (1 + j), summed apart and scaled once by 181/256.

Before that, the partials are shifted right by

    sh = max(0, ceil((L - 5) / 2))

where L is the bit length of E, and kept in 18 bits. The replica energy is below
2^23, so the shifted correlation fits 16 bits and its squared magnitude 28 bits.
With C_a the correlation of antenna a, the half-frame metric is

    m = round(2^16 (abs(C_0)^2 + abs(C_1)^2) / (E 2^23)), saturated to 16 bits

which is below 1.0 (0xFFFF) for any input. The maximum over the nine hypotheses
is normalized once per root. The maximum's leading-one mantissa (16 bits) is
multiplied by a reciprocal of E from a 64-entry table, indexed by the six bits
below the leading one of E (code = round(2^15 / (1 + (i + 0.5) / 64))), and the
product is shifted right by L + 20 - 2 sh - z with rounding, where z is the
number of bits dropped from the maximum. Ties between hypotheses keep the lower
hypothesis.

From 3 to 20 MHz the samples come through the band stage, which passes the
fraction g = 0.59948 of white noise. The reciprocal table then has a second set
of 64 codes, round(2^15 g / (1 + (i + 0.5) / 64)), so that the metric is

    m = g 2^16 (abs(C_0)^2 + abs(C_1)^2) / (E 2^23)

and noise alone gives the same sums at every bandwidth, which lets one
threshold serve them all. The factor also lowers the largest metric that a
cell can reach from 1.0 to g.

Accumulation
~~~~~~~~~~~~

The accumulation RAM (``hoh_ram_sp``, 9,600 x 57 bits) holds three 19-bit sums
per position, one per root. The position is the count of samples since the
start of the half-frame, for the window that ends on that sample. Every sample
makes one read and, three cycles later, one write of its position.

.. list-table:: Write rule
   :header-rows: 1

   * - Half-frame of the cycle
     - Window valid
     - Window overlaps an invalid sample
   * - first
     - metric written
     - zero written
   * - later
     - sum plus metric written
     - sum written back unchanged

A window is valid when its 128 samples were received after the search started
and none of them is invalid. The cycle length is read from ``half_frames_i``
(clamped to 2 to 8) at the start of every cycle.

Peak list
~~~~~~~~~

The last half-frame of a cycle feeds every written sum to the peak list. A sum
becomes a candidate when it is at least the threshold, larger than the sums of
the two positions before it and at least the sums of the two positions after it
(same root). Positions wrap at 9,600, so the first four positions are fed again
after the last one, and candidates are decided in the order of positions 2 to
9,599, then 0 and 1, root 0 first at each position.

A strong cell also gives peaks along the delay-Doppler ridge of its sequence,
at other hypotheses and 10 to 80 positions from its own, only 0.6 to 8 dB below
it. The list therefore applies a side-peak rule between entries of one root. An
entry suppresses a candidate of its root when their positions are less than 128
apart (cyclic distance) and the entry's sum is more than four times the
candidate's. A suppressed candidate is dropped. Otherwise it is inserted after
every entry at least as large, and the entries of its root that it exceeds four
times within 128 positions are then removed, one per cycle. The rule is applied
against the list as it stands when the candidate is decided. Entries of other
roots are never suppressed, because aligned sectors and cells of nearby sites
cannot be told from cross-root side peaks by their level (Detection threshold).

The list holds 24 sorted registers and hands over the best 16, so that side
peaks that are inserted before their cell and removed by it later do not push a
weaker entry out for good. A candidate equal to an entry goes after it. A
candidate takes four cycles and one more per removal, at most 84 cycles for
the three candidates of a position, which the sample spacing of at least 129
cycles covers. The wrap-around feeds are spaced 96 cycles for the same reason.

At the end of the cycle the list is handed over as one cycle of
``search_ctrl_peaks_valid_o`` with ``search_ctrl_peak_count_o`` entries, best
first, and the next cycle starts with the next sample. Each entry holds:

.. list-table::
   :header-rows: 1

   * - Field
     - Contents
   * - ``root``
     - 0, 1, 2 for roots 25, 29, 34
   * - ``position``
     - window end position in the half-frame, 0 to 9,599
   * - ``hypothesis``
     - best hypothesis at that position in the last half-frame
   * - ``metric``
     - accumulated sum, unsigned, 2^-16 units (as ``DETECT_THRESHOLD``)
   * - ``index``
     - native index of the first sample of the window in the last half-frame

The index is the decimator's aligned index of the window's last sample less
127 times the decimation factor.

Detection threshold
~~~~~~~~~~~~~~~~~~~

The reset ``HALF_FRAMES`` is 2 and the reset ``DETECT_THRESHOLD`` is 0x1D80
(0.115). Two half-frames give the first list 10 ms after the search starts,
which leaves room for the confirmation within the 25 ms of the acquisition
target. A third half-frame would give more margin at 20 MHz, but its list at
15 ms is confirmed after 25 ms for about one PSS phase in seven, because the
confirmation moves to the next PSS occurrence.

The threshold is set from the largest noise-only sum of any root and position
in a cycle. Behind the band stage the metric carries the stage's noise gain,
so the sums of noise alone are the same at 1.4 and 20 MHz, and one threshold
serves every bandwidth. The sum grows with the number of half-frames, so
firmware that changes ``HALF_FRAMES`` must change the threshold with it. The
recommended value is 1.2 times the larger of the two figures below, rounded up
to a multiple of 0x80.

.. list-table:: Largest noise-only sum in a cycle, reference model, 24 cycles at 1.4 MHz and 36 at 20 MHz (``make measure-search_levels``)
   :header-rows: 1

   * - Half-frames
     - 1.4 MHz (mean)
     - 20 MHz (mean)
     - Recommended threshold
   * - 2
     - 0.095 (0.086)
     - 0.096 (0.083)
     - 0x1D80
   * - 3
     - 0.117 (0.108)
     - 0.115 (0.106)
     - 0x2400
   * - 4
     - 0.141 (0.130)
     - 0.150 (0.128)
     - 0x2E80
   * - 5
     - 0.170 (0.151)
     - 0.169 (0.149)
     - 0x3480
   * - 6
     - 0.187 (0.174)
     - 0.184 (0.171)
     - 0x3980
   * - 7
     - 0.205 (0.193)
     - 0.215 (0.191)
     - 0x4280
   * - 8
     - 0.234 (0.214)
     - 0.226 (0.210)
     - 0x4800

No noise-only sum of the 60 cycles reaches the reset threshold, the largest
being 0.83 of it. A noise entry would also have to pass the SSS test before a
cell reaches tracking. The table below gives the sums of the cases the
instrument is used for, at the waveform generator's 12 dB backoff (unless
stated) with full two-layer 16QAM data load, eight seeds a case (six for the
two sites). Cells have random timing and offsets within +-2.2 subcarriers. The
run fails while any planted cell is below the threshold.

.. list-table:: Sum at the cell's own position, two half-frames, smallest and median (``make measure-search_levels``)
   :header-rows: 1

   * - Case
     - Cells
     - Smallest
     - Median
     - Below 0x1D80
   * - Lone cell, 0 dB, 1.4 MHz, FDD and TDD
     - 16
     - 0.336
     - 0.514
     - 0
   * - Lone cell, 0 dB, 3 to 20 MHz, FDD and TDD, worst bandwidth (15 MHz)
     - 16
     - 0.212
     - 0.389
     - 0
   * - Three aligned sectors, 10 dB, 1.4 MHz, FDD and TDD
     - 48
     - 0.154
     - 0.488
     - 0
   * - Three aligned sectors, 10 dB, 20 MHz, FDD
     - 24
     - 0.125
     - 0.257
     - 0
   * - Three aligned sectors, 10 dB, 20 MHz, TDD
     - 24
     - 0.000
     - 0.036
     - 14
   * - Three aligned sectors, 10 dB, 20 MHz, TDD at 16 dB backoff
     - 24
     - 0.087
     - 0.267
     - 2
   * - Two aligned sites of three sectors, 3 dB and 12 search samples apart,
       20 MHz, FDD
     - 36
     - 0.046
     - 0.130
     - 16

Three effects hold the 20 MHz figures down. The band stage takes away most of
the first:

- At 3 to 20 MHz the PSS symbol carries data outside the centre 72
  subcarriers. Without the band stage, what the last halfband passes of it
  raised the window energy E of a lone cell at 40 dB by 3.6 dB. The band stage
  removes most of it, but it cannot give the whole 3.6 dB back as margin,
  because it also narrows the noise that E sees and the metric is referred to
  that noise. The weakest FDD sector of a 20 MHz site went from 0.90 to 1.08
  times the threshold that the noise allows.
- Roots 25 and 34 correlate at -8.3 dB at lag 0 and zero offset, because their
  difference 9 shares a factor with 63 (roots 25 and 29, 29 and 34 at
  -17.8 dB). Aligned sectors 0 and 2 add up to 0.38 of each other's amplitude
  to their correlations, so with a static channel the weakest sector of a site
  sits up to 4.5 dB below the site's median.
- A TDD record scaled to 12 dB below full scale over its whole length, uplink
  silence included, runs its downlink about 3.5 dB hotter. Three aligned
  20 MHz sectors then clip, and a 20 MHz window spans about 2,200 native
  samples, so 32 % of the windows carry an overflow sample and add nothing.
  This belongs to the waveform generator's backoff, not to the search.

A lone cell at every bandwidth, the sectors of a 1.4 MHz site and the
sectors of an FDD 20 MHz site are listed at every tried timing and offset. Two
of the 24 sectors of TDD 20 MHz sites at 16 dB backoff and 16 of the 36 sectors
of two sites fall below the threshold, which the noise does not allow lower
(known issues).
Before the band stage the same run gave 3 of 24 FDD sectors below a threshold of
0.125 (smallest 0.113), 3 of 24 TDD sectors at 16 dB backoff and 20 of 36
sectors of two sites.

Control
~~~~~~~

The searcher runs while ``search_enable_i`` is high and
``gen_search_replica_ready_i`` has been seen. The first sample after that is
position 0 of the first half-frame. Soft reset or a low enable clears the sweep,
the hypotheses, the peak list and the counters, and the search starts again
from position 0 once both conditions hold. Stale RAM contents are never read
into a list because the first half-frame of every cycle writes every position.

Latencies
~~~~~~~~~

.. list-table:: Measured by ``make test-search_noise_only``
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - sample valid
     - accumulation write of the window ending on it
     - 182
   * - last sample of a cycle
     - ``search_ctrl_peaks_valid_o``
     - 664

Samples must be at least 129 cycles apart (176 in operation).

Ports
-----

.. list-table:: ``hoh_search_decim``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``soft_reset_i``
     - in
     - clears the stages and the output
   * - ``bw_i``
     - in
     - ``hoh_bw_e``
   * - ``ingress_sample_valid_i``, ``ingress_sample_index_i``, ``ingress_sample_word_i``
     - in
     - ingress sample bus
   * - ``decim_sample_valid_o``, ``decim_sample_index_o``, ``decim_sample_word_o``
     - out
     - 1.92 Msps sample, aligned native index, invalid flag

.. list-table:: ``hoh_pss_gen``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``sched_now_i``
     - in
     - scheduler cycle time for the job's ready time and deadline
   * - ``gen_sched_job_valid_o``, ``gen_sched_job_ready_i``, ``gen_sched_job_o``
     - out, in, out
     - job push
   * - ``sched_gen_start_i``, ``sched_gen_job_i``
     - in
     - job start
   * - ``gen_fft_valid_o``, ``gen_fft_in_o``
     - out
     - FFT input beats
   * - ``post_elem_valid_i``, ``post_elem_beat_i``
     - in
     - post-FFT element bus
   * - ``search_replica_rd_en_i``, ``search_replica_rd_addr_i``
     - in
     - one read port per carrier, tap 0 to 127
   * - ``gen_search_replica_o``
     - out
     - three replicas per port, 10-bit I in the low half, one cycle after the read
   * - ``gen_search_replica_ready_o``
     - out
     - all replicas written

.. list-table:: ``hoh_pss_search``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``soft_reset_i``, ``search_enable_i``
     - in
     - restart and enable
   * - ``bw_i``
     - in
     - bandwidth, for the window start index
   * - ``half_frames_i``
     - in
     - half-frames per cycle, 2 to 8
   * - ``threshold_i``
     - in
     - minimum accumulated metric, 2^-16 units
   * - ``gen_search_replica_ready_i``
     - in
     - replicas written
   * - ``decim_sample_valid_i``, ``decim_sample_index_i``, ``decim_sample_word_i``
     - in
     - one sample per antenna, both in one cycle
   * - ``search_replica_rd_en_o``, ``search_replica_rd_addr_o``, ``gen_search_replica_i``
     - out, out, in
     - replica read port
   * - ``search_running_o``
     - out
     - search in progress
   * - ``search_half_frames_o``
     - out
     - half-frames completed in the current search cycle, 0 while stopped
       (``CAR_STATUS[7:4]``)
   * - ``search_ctrl_peaks_valid_o``, ``search_ctrl_peaks_o``, ``search_ctrl_peak_count_o``
     - out
     - peak list hand-over

Verification
------------

The tests run from ``dv/unit/search/test.mk``. Expected values come from
``dv/unit/search/search_model.py`` (NumPy), and the FFT is modelled in the
generator testbench in real arithmetic.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``search_decim_response``
     - gain, phase at the labelled index, label step, latency and invalid span
       at every bandwidth, with the band stage from 3 to 20 MHz
   * - ``search_pss_gen_replicas``
     - job handshake under backpressure, input bins, first beat 16 cycles after
       start, replicas of both copies within 1 LSB of a NumPy IFFT
   * - ``search_pss_planted``
     - four planted cells (0 to 6 dB, -22.5 to +15 kHz, one at the wrap), every
       valid window's metric and hypothesis, the peak list
   * - ``search_noise_only``
     - no peak above a threshold of 1.25 times the largest noise-only sum of
       three model trials
   * - ``search_dr7_invalid_first_half_frame``
     - a strong cell in the first cycle, then noise with an overflow burst over
       it and gaps in the first half-frame of the second cycle, whose list must
       be empty
   * - ``search_soft_reset``
     - soft reset in the last half-frame, then the planted run from position 0
   * - ``search_pss_wrap``
     - cells at the first two positions of the half-frame, two cycles
   * - ``search_pss_side_peaks``
     - a 10 dB cell at position 9,590, whose side peaks cross the wrap, a cell
       9 dB weaker on another root at the same position, which must be listed,
       and a weak cell decided before the side peaks arrive
   * - ``search_pss_band``
     - the searcher at 20 MHz, with indices 16 native samples apart, four
       planted cells (two aligned sectors among them) against the model's
       metric with the band stage's factor g, and the peak list

Metrics must agree with the model within 1.2 % plus 8 units. A hypothesis is
compared where the model's best and second-best differ by more than 3 % plus 16
units. A list entry within the metric tolerance of the threshold or of the
17th-ranked entry, an entry whose local maximum is within the tolerance of a
neighbour, and an entry decided by a side-peak comparison within the tolerance
of the ratio may be present or absent.

CP correlator
=============

``hoh_cp_corr`` estimates the symbol timing and the fractional frequency offset
of a confirming cell from the redundancy of the cyclic prefix, with the
maximum-likelihood metric of the thesis "Long Term Evolution - Orthogonal
Frequency Division Multiplexing Time and Frequency Synchronization
Techniques", section 4.4.1. It evaluates the normal and the extended prefix at
the candidate positions that the PSS position leaves open, averages over 1 to
14 symbols and returns one result per average. The result gives the timing
of three averages (normal prefix aligned for a TDD cell, normal prefix aligned
for an FDD cell, extended prefix), so that the cell control can take the frame
start from the one that SSS detection confirms.

Operation
---------

Each ``JOB_CP`` job covers one symbol. The window reader delivers its 1.5 N
pairs in order, pair i holding early = r(s + i) and late = r(s + i + N), where
s is ``tag.start_index``. At most one pair arrives per cycle and gaps between
pairs are allowed. For each prefix length L and each window position d from
0 to 1.25 N - 1, the job forms::

    gamma_L(d) = sum over i = d .. d + L - 1 of r(s + i) r*(s + i + N)

    phi_L(d) = 1/2 sum over i = d .. d + L - 1 of |r(s + i)|^2 + |r(s + i + N)|^2

with L = 9N/128 for the normal prefix (the length of symbols 1 to 6) and
L = N/4 for the extended one. Both sums slide: each pair adds its own terms
and removes those of the pair L earlier, which two cascaded delay RAMs supply.

Only N/4 positions of each average are kept (see Candidate range). Their sums
are added into an accumulator RAM, one word per position, average and
averaging context. The normal sums feed two averages, which keep different
positions of a job (see Slot starts). Every job carries its average's symbol
count K in ``tag.slot`` and its job number j in ``tag.symbol``, both set by the
cell control at the plan. The job numbered K - 1, the last one the cell
control places, ends the average with the valid symbols the context holds at
that point, and also computes for every kept position::

    metric_L(d) = |gamma_L(d)| - rho phi_L(d)

with ``|gamma|`` from a CORDIC in vectoring mode, and keeps the first position of
the largest metric for each average. The result gives:

- the better prefix, chosen as described below, by which the cell control
  places its SSS windows
- ``timing[h]`` for each average h of ``hoh_cp_hyp_e`` (``CP_NORMAL_TDD``,
  ``CP_NORMAL_FDD``, ``CP_EXTENDED``), the sample index of the FFT start of the
  last job's own symbol at that average's best position, with s of the job that
  completed the average (see Candidate range)
- ``residual[h]`` for each average, the residual offset -angle(gamma_L(d)) /
  2 pi in subcarriers from the CORDIC angle at that average's position, as a
  signed 16-bit value in 2^-16 subcarrier

Candidate range
~~~~~~~~~~~~~~~

The PSS position p already places every symbol start to within a few search
samples, because the decimators remove their group delay from the index they
deliver (search manual), so only N/4 positions per prefix are evaluated. Positions are counted
in steps of N/128 samples, one search sample. The cell control places job j of
an average over K symbols at

  s = p - (4 + K - j) S - 5N/16, with S = N + 9N/128 (control manual)

and gives j in ``tag.symbol``. The job's symbol lies i = 4 + K - j symbols
before the PSS. Its FFT start is then expected 40 steps after s for the normal
prefix, and 40 - 23 i steps after s for the extended prefix, whose symbols are
23 steps longer than S. The extended start is taken modulo one extended
symbol (160 steps), which is also the span of window positions, so every
expected start has exactly one place in the window. Kept position a, from 0 to
N/4 - 1, is the window position

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Prefix
     - Window position d of kept position a
   * - Normal
     - 15 steps + a
   * - Extended
     - (-8 - 23 i steps + a) modulo 160 steps

which puts the expected start 16 steps into the range and leaves 16 steps on
either side for the PSS position error (at most two search samples), the
longer prefix of symbol 0 (one step for every slot boundary that the average
spans) and delay spread. The range is 128 samples either side at 20 MHz. The
same a then means the same offset from the symbol start in every job, so the
average stays aligned for both prefixes. The timing result is

  T = s + a + 24 steps (normal), T = s + a + 24 steps - 23 i steps (extended)

with s and i of the job that completed the average, which is the FFT start of
that job's own symbol. For K jobs placed as above the last job has i = 5, and
the PSS follows T by five symbols of the chosen prefix. A job whose symbol
lies more than 4 + K symbols back is taken as i = 0, and one with K above 14
as i = 19 at most.

Slot starts
~~~~~~~~~~~

Symbol 0 of a normal-prefix slot has a prefix one step longer, so a symbol
that lies beyond a slot start, seen from the last job, starts one step earlier
in its window than the job grid assumes. Without a correction an average over
symbols on both sides of a slot start is spread over a plateau of one step (16
samples at 20 MHz), and its maximum wanders across it. The slot starts depend
on the duplex mode, because the PSS is symbol 6 of slot 0 for FDD and symbol 2
of slot 2 for TDD. The two normal averages therefore move the kept positions
of job i back by

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Average
     - Steps moved back
   * - ``CP_NORMAL_TDD``
     - (i >= 10) + (i >= 17)
   * - ``CP_NORMAL_FDD``
     - (i >= 7) + (i >= 14)

which is zero for the last job (i = 5). For K <= 5 the TDD-aligned average is
the plain normal average. Extended-prefix slots hold six equal symbols and need
no correction.

Residual range
~~~~~~~~~~~~~~

The residual covers [-0.5, 0.5) subcarrier. An offset of exactly half a
subcarrier puts the angle of gamma on -pi or +pi, so the estimator returns a
value close to +0.5 or close to -0.5, with the sign decided by the noise. Both
are the same offset modulo one subcarrier, and either split of the total into
IFO and FFO is valid. An angle of exactly half a turn gives the code -32,768
(-0.5). ``make test-cp_half`` plants +0.5 and -0.5 and checks the result against
the reference modulo one subcarrier.

Prefix choice
~~~~~~~~~~~~~

The rule places the SSS windows only. The frame start is taken after SSS
detection from the average of the prefix and duplex found (control manual), so
a wrong choice costs some ISI in the SSS windows but not the frame timing.

The two maxima cannot be compared directly, because the log-likelihood holds a
term L log(1 / (1 - rho^2)) that favours the longer prefix. Scaled to the
metric, the design picks the extended prefix when

    metric_ext - metric_normal + b phi_ext > 0

where phi_ext is the energy at the extended maximum and
b = (23/32) k(rho), k(rho) = -(1 - rho^2) ln(1 - rho^2) / (2 rho). The factor
23/32 is (L_ext - L_normal) / L_ext at every bandwidth. Firmware writes b with
rho. The rule compares the TDD-aligned normal average with the extended one.
For samples that are uncorrelated outside the prefix, a normal-prefix cell then
loses at least (rho - k) phi_ext, about half its extended correlation energy.
At 1.4 MHz with rho below the actual SNR this margin does not hold. With the
reset rho of 0.5, a 30 dB normal-prefix cell of the reference model's waveform
is taken for extended on one PSS occurrence in eight (``make
test-cp_prefix_1m4``), whose windows are then placed about five samples late.

Averaging contexts
~~~~~~~~~~~~~~~~~~

Two contexts average two entries at once, each with its three averages. A job's first pair looks up the
context of its carrier, entry and generation, or takes a free one. A context is
free when it holds no entry or its generation differs from ``entry_gen_i``. A
job that finds no context is dropped and counted in ``cp_drop_count_o``, and
the cell control must not run more than two averages at once.

Each context has two banks per prefix. A job reads the committed bank, adds its
own sums and writes the other bank. At the job's last pair the job is accepted
only if no pair was invalid and the entry's generation is unchanged. An
accepted job makes the written bank the committed one and counts one symbol.
A job with an invalid pair leaves the committed bank as it was, so its sums are
never used, and is counted in ``cp_invalid_count_o``. The last job ends the
average whether or not it is valid, so one invalid sample never leaves an
entry waiting for a result. When that last job is itself invalid, the result
has ``valid`` = 0 and the cell control rejects the confirmation. One sample
lies in up to three overlapping windows of an average, so a single converter
overflow can leave it with one valid symbol. A job whose generation is
stale when it starts or ends is counted in ``cp_stale_count_o``, and its
context is freed, which discards the partial sums. The first symbol of a
context writes without reading, so no clear pass is needed.

When the last pair of the job that ends the average is presented in cycle
n, the result is sent in cycle n + 69, and the context is freed. A result
whose generation has gone stale by then is dropped and counted as stale.

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Input
     - Format
     - Meaning
   * - ``cfg_bw_i[c]``
     - ``hoh_bw_e``
     - Bandwidth of carrier c, sets N, the prefixes and the term shift
   * - ``cfg_rho_i``
     - U1.15
     - rho = SNR / (SNR + 1), 32,768 = 1.0
   * - ``cfg_prefix_bias_i``
     - U0.16
     - b = (23/32) k(rho) for the prefix choice
   * - ``entry_gen_i[8c + e]``
     - ``GEN_W``
     - Current generation of every entry

The bandwidth, rho and b are taken at a job's first pair, so a change applies
from the next job. The symbol count K comes with every job (``tag.slot``, 1 to
14, 0 taken as 1), so a change of ``CP_SYMBOLS`` never moves the end or the
position maps of an average already placed. Rho travels with every pair to the metric,
because the last positions of a job are still in the vectoring pipeline when
the next job's first pair arrives. Rho and b come from ``CP_CFG`` (interface
manual), whose reset value matches rho to 0 dB and b to that rho by the
formula above.

Fixed point
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Format
   * - Pair products
     - exact, each 16 x 16 product registered as the two partial products of
       its first operand's high and low byte
   * - Pair terms
     - r r* and the energy half-sum, rounded right by log2(N/4) + 4 bits
       (13 at 15 and 20 MHz), 25-bit
   * - Sliding sums
     - 30-bit, at most 2^27 in magnitude
   * - Accumulators
     - 32-bit, 14 symbols at most 2^30.8
   * - Vectoring
     - 19 micro-rotations on 42-bit words with 8 guard bits, each split over
       two stages of 21-bit adds, and the gain removed by 16 x 16 partial
       products, so that no stage adds operands wider than 32 bits
   * - Metric
     - ``(|gamma| - rho phi) / 2``, 32-bit signed, in the accumulator scale
   * - Result metric
     - the chosen metric divided by 128, clamped to 0 and 2^24 - 1
   * - Residual
     - signed 16-bit, 2^-16 subcarrier

.. list-table:: Memories
   :header-rows: 1
   :widths: 34 22 44

   * - Memory
     - Size
     - Contents
   * - Normal delay (``hoh_ram_1r1w``)
     - 256 x 75
     - pair terms, L_normal pairs back
   * - Extended delay (``hoh_ram_1r1w``)
     - 512 x 75
     - the normal delay's output, L_ext - L_normal pairs further back
   * - Accumulator banks (``hoh_ram_sp``), 2 per average
     - 6 x 1,024 x 96
     - gamma and phi of 512 positions for 2 contexts

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 22 44

   * - Port
     - Dir
     - Type
     - Function
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock, asynchronous active-low reset
   * - ``cp_pair_valid_i``
     - in
     - 1
     - Pair valid
   * - ``cp_pair_i``
     - in
     - ``hoh_cp_pair_t``
     - Early and late sample, tag, first and last of the job
   * - ``cfg_*``, ``entry_gen_i``
     - in
     - see Configuration
     -
   * - ``cp_result_valid_o``
     - out
     - 1
     - One-cycle result pulse
   * - ``cp_result_o``
     - out
     - ``hoh_cp_result_t``
     - Carrier, entry, generation, ``valid`` (0 when the last job was
       invalid), prefix, timing and residual of the three averages, metric
   * - ``cp_invalid_count_o``, ``cp_drop_count_o``, ``cp_stale_count_o``
     - out
     - 16 bits each
     - Wrapping counts of excluded, dropped and stale jobs and results

Reset clears the contexts, the counters and every valid bit. A job cut by reset
gives nothing, and a job may start in the first cycle after reset.

Verification
------------

The testbench ``dv/unit/cp/tb_cp_corr.sv`` drives pairs from vector files
written by ``dv/unit/cp/gen_vectors.py``. The generator builds OFDM symbols
with random QPSK on the occupied subcarriers, a frequency offset and white
noise, quantizes them to 16 bits, and computes the expected results with a
floating-point NumPy version of the metric, the candidate range, the slot-start
alignment, the prefix choice and the context rules above. In these synthetic
streams each window is placed at the offset from its own symbol that the
placement rule gives for its job number in a TDD cell, shifted by a PSS position
error of up to two search samples. The LTE cases take one antenna of the
reference model's waveform and place the windows as the cell control does from
a PSS index up to two search samples off. A result must name the reference's
prefix (unless the reference's margin is within 0.2 % of phi_ext), and a timing
of each average among the positions whose reference metric is within 2 x 10^-4
phi of the maximum, with that average's residual at the position within 128 x
2^-20 subcarrier. At 10 dB and above, in the synthetic streams the planted
average's timing must also be within 2 samples of the planted FFT start and the
residual within 0.05 subcarrier of the planted offset. In the LTE cases the
frame start formed from the planted prefix and duplex by the control manual's
rule must lie within one sample of the planted frame start. The bound checker ``hoh_cp_corr_chk`` asserts
pair framing and count, a constant tag within a job, one result per completed
average within 256 cycles, and that no accumulator bank is read and written in
one cycle.

.. list-table:: Measured results against the planted truth (simulator)
   :header-rows: 1
   :widths: 22 48 30

   * - Target
     - Content
     - Result
   * - ``make test-cp_snr``
     - 1.4 and 20 MHz, both prefixes, 20, 10, 5 and 0 dB, 4 symbols
     - all 16 prefixes right, timing error 0 (1 sample at 0 dB with the
       normal prefix at 1.4 MHz), residual error at most 0.011 subcarrier at
       20 MHz and 0.026 at 1.4 MHz down to 5 dB, 0.003 and 0.088 at 0 dB
   * - ``make test-cp_half``
     - planted +0.5 and -0.5 subcarrier at 10 dB, both prefixes
     - residual within 0.016 of 0.5 modulo 1, both signs seen
   * - ``make test-cp_average``
     - 1, 4 and 14 symbols at 5 dB, two entries at different bandwidths
       (1.4, 5, 15 and 20 MHz), jobs interleaved, and two averages of one
       carrier with K of 2 and 5
     - timing error 0, residual error at most 0.023
   * - ``make test-cp_invalid``
     - invalid jobs inside an average and as its last job, a generation
       change in mid-average, a stale job, a third entry with no context,
       reset in mid-job
     - counts 4 invalid, 1 dropped, 1 stale as expected, one result with
       ``valid`` = 0, residual error at most 0.024
   * - ``make test-cp_prefix_1m4``
     - the FDD cell of the 1.4 MHz top-level smoke test at 30 dB, windows
       placed by the cell control on three PSS occurrences of the reference
       model's waveform, reset rho and bias
     - normal prefix on occurrences 1 and 3, extended prefix on occurrence 2,
       as the reference gives it, and the FDD-aligned frame start 0.129
       sample early on all three
   * - ``make test-cp_frame_start``
     - every PSS occurrence of two-frame waveforms of the reference model, FDD
       and TDD, normal and extended prefix, 1.4 and 20 MHz, 10 and 30 dB,
       reset rho, bias and ``CP_SYMBOLS`` (K = 8), 64 averages
     - every timing as the reference gives it, all 64 frame starts within one
       sample
   * - ``make test-cp_frame_start_k4``
     - the same with K = 4
     - every timing as the reference gives it, 63 frame starts within 0.71
       sample, one (1.4 MHz, FDD, extended prefix, 10 dB) 1.234 samples late
       (fails, known issue)
   * - ``make test-cp_metric``
     - 14 symbols at 20 MHz and 30 dB, both prefixes, against a rho of 10 dB
     - result metrics 3,891 and 1,067, as the reference gives them, timing
       error 0

With the candidate range and two averages, ``make synth-unit UNIT=hoh_cp_corr``
gave a worst setup slack of +1,465.7 ps at the slow corner with 93,297 cells
and an area of 33,584 square micrometres. With the three averages, ``make
synth-unit UNIT=hoh_cp_corr SYNTH_EFFORT=medium`` gives +175.7 ps in the
accumulators' rho products, 105,977 cells and 45,132 square micrometres, of
which each accumulator takes 13,101 and 24 macros (196,608 bits). That run
was made before the bias product was split into partial products.

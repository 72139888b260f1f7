SSS detector
============

``hoh_sss_detect`` confirms the identity of a candidate cell. It holds the SSS
elements of up to four positions on both antennas, checks the PSS of the same
occurrence at three element shifts, forms the coherent products of the SSS
with the PSS channel estimate and correlates them with the 336 firmware
candidates, each multiplied by the detected root's signs. It returns N1, the
half-frame, the prefix, the duplex mode, the final IFO and a confidence. One
instance serves both carriers and runs one detection at a time. The
sub-modules are ``hoh_sss_pss`` (held PSS elements, PSS check, shift choice
and channel), ``hoh_sss_sweep`` (candidate sweep, adder tree and best and
second-best metrics) and the packages ``hoh_sss_pkg`` and ``hoh_sss_rom_pkg``.
The latter is written by ``rtl/est/hoh_sss_gen_rom.py`` and holds the PSS
phase indices of the three roots and the unit circle at 63 points.

Operation
---------

The cell control issues a request (carrier, entry, generation, root N2, IFO
and the positions to expect) while ``busy_o`` is low. The detector then takes
every ``hoh_elem_beat_t`` whose tag carries the same carrier, entry and
generation, is a forward job and has type ``JOB_SSS`` (with a requested
``tag.position``) or ``JOB_PSS``. SSS elements with 1 <= abs(k) <= 32 are
written into four banks, one per antenna and parity of k, so that the two
lanes of a beat never meet on one bank. PSS elements with 1 <= abs(k) <= 31
are held in registers. Each job's block exponent, its invalid flag and the
OR of its element magnitudes are kept. Jobs may arrive in any order and with
gaps, and a job is complete at its ``last`` beat.

The PSS check runs while the PSS jobs arrive, and the rest of the detection
starts once every requested position and both PSS jobs are complete:

#. PSS check. Every PSS element on label L is multiplied by conj(P(n)) of the
   root's element n on subcarrier L - s, for s = -1, 0 and +1, and
   accumulated per antenna and shift (two lanes by three shifts, six complex
   products per cycle). The scores, sum over antennas of abs(C)^2 after
   exponent alignment, choose the shift, with the lowest shift winning a tie.
#. Scale. The product exponent of each position and antenna is the sum of its
   SSS and PSS block exponents. Products are aligned to the largest one, and
   a common right shift is chosen from the leading bits of the SSS and PSS
   mantissas, so that the sum over antennas fits 16 bits. This runs while the
   shift is chosen.
#. Channel. The held PSS elements at the chosen shift, times conj(P(n)), give
   H(n) as 16-bit parts (product / 2^15). With smoothing on, H(n) is
   replaced by the sum of H over the seven elements n - 3 to n + 3 that
   exist, divided by 8.
#. Products. For each usable position, z(n) = sum over antennas of
   Y_sss(k(n) + s) conj(H(n)) is formed at one element of both antennas per
   cycle and written into one of two z register sets. The first position
   trails the channel pass by eight elements.
#. Sweep. One candidate per cycle is read, XORed with the root's sign row and
   applied to the 62 z values as signs. A four-stage adder tree gives the
   coherent sum S, whose parts are shifted right by 2, and abs(S)^2 is formed
   from three small products per part. The best and second-best metrics are
   kept over every candidate and position. The products of the next position
   are formed while the current one is swept.
#. Confidence. Both metrics pass through ``hoh_db_conv`` and the difference
   is the confidence, 10 log10(best / second) in 1/256 dB. It is 0 when the
   best metric is 0 and 0xFFFF when only the second is 0.

A position is usable when it was requested and none of its jobs read an
invalid sample. With an invalid PSS job, no usable position or root 3, the
result has ``valid`` = 0.

DC and the edge labels
~~~~~~~~~~~~~~~~~~~~~~

The post-FFT unit never delivers k = 0, and it delivers PSS elements only for
abs(k) <= 31. At the shifts -1 and +1 one PSS element therefore falls on DC
and one on k = -32 or +32, and one SSS element falls on DC. The detector
takes every such element as zero. At the outer shifts that drops 2 of 62
PSS terms (0.3 dB of check score) and 1 of 62 SSS terms (0.14 dB of metric),
and at shift 0 nothing. The testbench gives the reference model the same zeros, so the
expected values describe this rule.

Smoothing
---------

The raw estimate H(n) = Y_pss(n) conj(P(n)) also holds the PSS of other cells
that send the same SSS positions. With three time-aligned sectors of one N1
the other two roots' PSS, multiplied element by element, spread into noise
that swamps the coherent SSS sum. Summing H over seven neighbouring elements
averages that cross term while the channel, which is nearly flat over seven
subcarriers for the delay spreads of interest, is kept. Smoothing is selected
per request by ``cfg_smooth_i``, which is driven from ``SSS_CFG.SMOOTH`` of
the request's carrier (on after reset).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Port
     - Dir
     - Meaning
   * - ``soft_reset_i[c]``
     - in
     - Soft reset of carrier c. Ends a detection of that carrier with no
       result.
   * - ``entry_gen_i[cell]``
     - in
     - Current generation of every entry. A change of the requested entry's
       generation ends the detection with no result.
   * - ``cfg_smooth_i``
     - in
     - Channel smoothing, sampled with the request.
   * - ``req_valid_i``, ``req_ready_o``
     - in, out
     - Request handshake. Ready is high while idle and no table access is
       presented.
   * - ``req_carrier_i``, ``req_entry_i``, ``req_gen_i``
     - in
     - Entry under confirmation.
   * - ``req_root_i``
     - in
     - N2 (0 to 2) of the detected root.
   * - ``req_ifo_i``
     - in
     - IFO used by the post-FFT unit for the jobs.
   * - ``req_positions_i[3:0]``
     - in
     - Positions to expect, bit p for ``hoh_sss_pos_e`` p.
   * - ``busy_o``
     - out
     - A detection is in progress.
   * - ``elem_valid_i``, ``elem_i``
     - in
     - Element beats of the post-FFT unit, never stalled.
   * - ``sss_result_valid_o``, ``sss_result_o``
     - out
     - One-cycle result, ``hoh_sss_result_t``.
   * - ``tbl_valid_i``, ``tbl_ready_o``
     - in, out
     - Table access handshake, ready only while idle.
   * - ``tbl_write_i``, ``tbl_signs_i``
     - in
     - Write or read, sign table or candidate table.
   * - ``tbl_index_i[8:0]``, ``tbl_word_i``
     - in
     - Entry (candidate 2 N1 + h, or N2) and word (+0 or +4).
   * - ``tbl_wdata_i[31:0]``
     - in
     - Word in the layout of the interface manual.
   * - ``tbl_done_o``, ``tbl_rdata_o[31:0]``
     - out
     - Access done, read data (zero for writes), two cycles after the
       handshake. Bits 31:30 of word +4 read zero.

Each table word is stored in a RAM or register row of its own, so a write of
one word never reads or disturbs the other. The candidate table uses two
``hoh_ram_1r1w`` of 336 entries (32 and 30 bits), and the three sign rows are
registers. Neither is reset. The register block grants access only while no
carrier is active, and the detector's ready is low while it is busy, so a
table access never meets a detection.

Result
------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``carrier``, ``entry``, ``gen``
     - From the request.
   * - ``valid``
     - 0 for an invalid PSS, no usable position or root 3.
   * - ``group``
     - N1, the best candidate divided by 2.
   * - ``half_frame``
     - Best candidate modulo 2 (1 for the subframe 5 sequence).
   * - ``extended_cp``, ``tdd``
     - Bits 0 and 1 of the best position.
   * - ``ifo``
     - Request IFO plus the chosen shift.
   * - ``confidence``
     - 10 log10(best / second best) in 1/256 dB, unsigned.

Formats and latency
-------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Quantity
     - Format
   * - PSS reference
     - Q1.14 from a 63-point table
   * - PSS check accumulator
     - 31-bit parts, products shifted right by 8
   * - Channel H(n)
     - 16-bit parts, product shifted right by 15
   * - Products z(n)
     - 16-bit parts, aligned and scaled per detection
   * - Coherent sum S
     - 23-bit parts, shifted right by 2 before squaring
   * - Metric
     - 40-bit unsigned

From the last PSS beat, the check drains in 4 cycles and the shift is chosen
in 6. The scale passes take 24 cycles from the end of the capture, the first
products start after them and take 66 cycles, and every usable position is
swept in 336 cycles with a gap of 2. The metric pipeline and the confidence
add about 25 cycles. With four positions the result comes 1,465 to 1,468
cycles after the last PSS beat (``test-sss_all_candidates``), with one
position 457 cycles.

Verification
------------

The testbench ``dv/unit/sss/tb_sss_detect.sv`` writes and reads back both
tables through the table port, sends every job as the post-FFT unit would
(natural bin order, IFO relabelling, two lanes, gaps and foreign beats) and
compares each result with the reference model's ``pss_check`` and
``detect`` run on the same quantized elements. The identity and IFO are
compared exactly when the reference confidence is at least 26 (0.1 dB), and
the confidence within 32 (0.125 dB). A planted N1, where given, must be
found.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Make target
     - Result
   * - ``test-sss_all_candidates``
     - Every one of the 336 candidates planted once, roots in turn, random
       tables, position masks, shifts and SNR from 0 to 12 dB. 336 of 336
       identities equal to the model, worst confidence difference 8.
   * - ``test-sss_noise``
     - 24 noise-only detections, both smoothing settings. Worst confidence
       difference 21. 18 had a reference margin large enough for the
       identity to be compared, and all agreed.
   * - ``test-sss_reset``
     - 24 detections, eight of them cut halfway by a reset, a generation
       change or a soft reset and then repeated. Worst difference 4.
   * - ``test-sss_dr2_three_roots``
     - Standard SSS from the model's generator, 1.4 MHz, 10 dB, N1 = 55 on
       each root, alone and time-aligned, with and without smoothing.
       Alone, every detection finds N1 = 55. Time-aligned without
       smoothing, the model and the design agree on the wrong N1 (52, 22 and
       111). With smoothing all three find N1 = 55, with confidences of 3.1
       to 3.4 dB. Worst difference from the reference 11.

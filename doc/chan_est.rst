Channel estimator
=================

``hoh_chan_est`` turns the pilot elements of a tracked cell's reference symbols
into one measurement per cell and slot (``hoh_meas_t``). It forms least-squares
estimates at the pilots, keeps each cell's previous reference symbol for the
frequency statistic, builds four CIR grids per slot for the shared IFFT, and
reduces the four impulse responses to first path, power, noise, SINR and RMS
delay spread. It also captures a 64-tap snapshot on request. The estimator
never stalls the element bus.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``hoh_chan_ls``
     - Pilot selection, pilot number m, pilot tables (16 x 1,000 x 32 bits),
       conjugate multiply by the QPSK pilot
   * - ``hoh_chan_store``
     - Previous-symbol store (16 cells x 4 x 200 complex, one RAM per cell
       behind registered requests), pair rule, stale marking, neighbour
       reads, frequency statistic and pilot power per job
   * - ``hoh_chan_stat``
     - Frequency statistic and pilot power of a job
   * - ``hoh_chan_noise``
     - Second differences of each port's pilots and their power per job
   * - ``hoh_chan_expand``
     - Frequency interpolation of one port onto the CIR grid (two instances)
   * - ``hoh_chan_grid``
     - Eight staging grids, CIR job queue, staging reader to the FFT, grid
       releases
   * - ``hoh_chan_pdp``
     - Four PDP buffers, exponent-aligned accumulation of the four CIRs
   * - ``hoh_chan_slot``
     - Per cell and slot bookkeeping of results, drops and CIRs, hand-over to
       the measurement stage, PDP release of stale results
   * - ``hoh_chan_path``
     - Measurement sequence: levels, noise region, window noise, thresholds,
       fractions, SINR
   * - ``hoh_chan_angle``
     - Frequency statistic scaled into the CORDIC and its angle
   * - ``hoh_chan_report``
     - Measurement output, PDP release and clear, first tap for the snapshot
   * - ``hoh_chan_first``
     - Window peak, first-path search and the taps around it
   * - ``hoh_chan_fraction``
     - Parabola fraction, its bias correction and the earlier of the two
       fractions, as the timing code
   * - ``hoh_chan_window``, ``hoh_chan_lerp``
     - Window noise in PDP words, leading-edge and SINR table interpolation
   * - ``hoh_chan_moments``, ``hoh_chan_spread``
     - Delay-spread moments, their dividers and the square root
   * - ``hoh_chan_snap``
     - Snapshot capture and the 64-bit word stream
   * - ``hoh_chan_acc``
     - Wide accumulator with a registered carry between its halves

The constant tables (grid gain, level offsets, bias and leading-edge
correction, window noise, SINR and 2^f) are in
``hoh_chan_tables_pkg``, which ``rtl/est/gen_chan_tables.py`` writes.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Function
   * - ``clk``, ``rst_n``, ``soft_reset_i[c]``
     - in
     - Clock, reset, per-carrier soft reset
   * - ``cell_cfg_i[cell]``
     - in
     - Cell table view: generation, identity (v_shift), prefix, state
   * - ``carrier_index_i``, ``carrier_tick_i``
     - in
     - Sample index and tick of each carrier (CIR deadline)
   * - ``carrier_firstpath_cfg_i``, ``carrier_noise_cfg_i``
     - in
     - Active ``FIRSTPATH_CFG`` [15:0] and ``NOISE_CFG`` [7:0]
   * - ``post_elem_valid_i``, ``post_elem_beat_i``
     - in
     - Element bus of the post-FFT unit
   * - ``regs_pilot_*``
     - in/out
     - Pilot table port: write or read valid, cell, word address, data; read
       data two cycles after the request
   * - ``regs_snap_request_i``, ``regs_snap_cell_i``
     - in
     - Snapshot request pulse and cell
   * - ``regs_snap_cancel_i``
     - in
     - Cancel pulse of the register block, in any state
   * - ``sched_drop_valid_i``, ``sched_drop_i``
     - in
     - Jobs dropped by the scheduler (``hoh_drop_t``)
   * - ``chest_job_valid_o``, ``chest_job_ready_i``, ``chest_job_o``
     - out/in
     - ``JOB_CIR`` jobs to the scheduler
   * - ``sched_chest_start_i``, ``sched_chest_job_i``, ``chest_ready_o``
     - in/out
     - Staging reader start and its ready
   * - ``chest_fft_valid_o``, ``chest_fft_o``
     - out
     - FFT input of the CIR jobs
   * - ``chest_grid_release_*``, ``chest_pdp_release_*``
     - out
     - Releases with grid or buffer index and owner (``hoh_owner_t``)
   * - ``chest_meas_valid_o``, ``chest_meas_o``
     - out
     - One-cycle measurement pulse (``hoh_meas_t``)
   * - ``chest_ls_valid_o``, ``chest_ls_o``
     - out
     - Least-squares pilots as formed (``hoh_chan_ls_t``), read by the
       receiver's equalizer
   * - ``chest_snap_valid_o``, ``chest_snap_ready_i``, ``chest_snap_data_o``,
       ``chest_snap_last_o``, ``chest_snap_cancel_o``
     - out/in
     - Snapshot words to the report DMA, last word, cancel pulse
   * - ``chest_snap_capture_valid_o``, ``chest_snap_capture_carrier_o``,
       ``chest_snap_capture_entry_o``, ``chest_snap_capture_gen_o``,
       ``chest_snap_capture_slot_o``
     - out
     - One-cycle pulse with the captured slot, to the record assembler

Least-squares estimates
-----------------------

Pilot elements (``ELEM_PILOT``) of ``JOB_TRACK`` and ``JOB_DATA`` jobs at the
reference symbols (symbols 0 and 4, or 0 and 3 with extended prefix) are used.
The post-FFT unit puts at most one pilot on a beat. The pilot number is
m = floor(re/6), where re is the resource-element index of k (k + 6 N_RB below
DC, k + 6 N_RB - 1 above it). The 2-bit code is read from the pilot table at
the bit position of the interface manual. The estimate is
(Y (s0 - j s1)) / 2 with s0 = 1 - 2 b0 and s1 = 1 - 2 b1, stored as 16-bit I
and Q with the job's exponent plus one. N_RB and the pilot count of a job
follow from the transform size in its tag, as every bandwidth figure of a job
in flight does (Releases, drops and resets). A firmware access and a hardware
read of one cell's table never meet, because firmware reaches a table only in
FREE or PENDING and the hardware only in TRACK and LOST (both asserted). A cell
that is dropped or soft reset can still have windows on the element bus, so
the generation of each pilot is compared with the cell's in the cycle of the
table read. A stale pilot skips the read and goes on with a zero code, which
keeps the pilot count of its job for the noise estimate, and the store
discards the job. The cell turns FREE in the cycle in which its generation
changes, so no read of a FREE cell's table is ever issued.

Previous symbol and frequency statistic
---------------------------------------

Each cell, antenna and port has 200 stored estimates of the previous reference
symbol with a status word: valid, generation, slot, which reference symbol,
exponent and the low 24 bits of the window start. A new job pairs with the
stored symbol when it is valid, of the same generation and the consecutive
reference symbol of the cell (the second of the same slot, or the first of the
next slot). The pair spans three or four symbols. A symbol that is masked,
invalid, dropped or soft reset therefore breaks the chain, and the stored
symbol of both antennas is marked stale when a window is invalid or dropped.

The previous symbol lies three subcarriers from the current pilots, so the
current pilot at resource element x uses the stored pilots at x - 3 and x + 3.
Each stored value is read once: the upper neighbour of one pilot is the lower
neighbour of the next, and is kept in a register. The post-FFT order wraps from
the top of the band to the bottom, so the first pilot of the job also saves its
lower neighbour, which the last pilot before the wrap needs after it has been
overwritten. The current value is written back in the cycle of its last read.
Values of the two symbols are shifted to the larger exponent before any sum.

The statistic of one job is the sum of H_cur conj((H_prev(x - 3) + H_prev(x + 3)) / 2)
over both ports, with one neighbour alone at the band edges. A symbol
contributes only when both antennas paired. The slot's statistic is the sum of
its symbols' statistics, and its span is their mean window distance in units
of N/128 samples, so the frequency error is

    freq_angle / 65,536 x 128 / freq_span subcarriers

with ``freq_angle`` in 2^-16 turn from the CORDIC. ``freq_valid`` is set only
for a measured slot with at least one pair.

CIR grids
---------

At the slot's last reference symbol each pilot of a port is interpolated with
the stored first symbol, whose pilots lie between, so the union of the two
symbols has one pilot every three resource elements. Interpolation is linear in
the resource-element index with DC half way between k = -1 and k = 1, and flat
beyond the outer pilots. Grid point q has k = qD with D and M from
``bw_cir_step`` and ``bw_cir_points``, and points with |k| > 6 N_RB are zero.
Weights are in sixths of the pilot spacing. A per-bandwidth gain from the table
scales the grid to the LS estimate against unit pilots with the unitary
transform, so the grid exponent is the aligned LS exponent less the table
shift. Grid point q is stored at index q mod M, even and odd points in separate
banks, in the grids that the forward job reserved (``tag.grid`` for port 0, the
next grid for port 1). When both ports of a job are written, two ``JOB_CIR``
jobs are queued with the forward job's owner fields and PDP buffer, size M,
inverse, and deadline

    tick(last_index) + D_bw - (16 + 2,304 + M/2 + 1,024)

The tick of the window's last sample is recovered from the carrier index and
the cycles since its last tick.

On a start pulse the staging reader drives the grid on ``chest_fft_o``, natural
order, two points per beat, the first beat exactly 16 cycles after the pulse and
no gap until ``last``. The grid is released after its last beat. A second start
may arrive while a grid streams.

A forward symbol-4 job that is invalid, stale, or lacks its first reference
symbol builds no grid. Its two grids are released with its owner when its
result ends, and its CIRs are counted as finished.

Power delay profile
-------------------

The |h|^2 of the four CIRs of a slot (power divided by 8, 32-bit words) is
accumulated in the slot's PDP buffer. Each CIR's exponent is 2 (e_FFT + e_grid)
plus 3, and the buffer keeps the larger exponent, shifting the stored or the
new values as each tap is read, added and written back. Results of a stale
generation never reach a buffer.

Noise and power
---------------

Noise is measured on the LS estimates, not on the CIR, because the CIR
sidelobes of a strong path fill any tap region at high SNR. For every job and
port the store takes the pilots in resource-element order, six elements apart,
and forms the second difference

    d(x) = H(x) - (H(x - 6) + H(x + 6)) / 2

at every pilot with both neighbours, so 2 N_RB - 2 terms per port and job. A
flat channel cancels, and white noise of power N per element gives
E|d|^2 = 1.5 N. The post-FFT order runs from k = 1 upward and then wraps to the
lowest k, so the store keeps the last two pilots of each port and also the first
two of the job, which complete the two triples that straddle DC after the last
pilot. Each |d|^2 is formed from the aligned values and summed with eight more
fraction bits than the power sum, because a clean channel gives terms of a few
units, in a 40-bit accumulator. The job sum ``difference`` leaves with its own
exponent beside ``power`` in the job summary, and the slot adds both over its
four jobs with exponent alignment.

A late path leaves part of its power in d (see below), so a second estimate
is taken from the noise region of the PDP, the taps M/2 to 7M/8 - 1 that lie
outside the search window. Their mean, divided by the mean noise gain G_r of
those taps per unit of pilot noise, is the region estimate. G_r comes from the
interpolation weights like G_w below (0.000681 at 1.4 MHz, 0.00157 at 10 MHz
and 0.000783 at 20 MHz). The sidelobes of strong paths fill the region at high
SNR, while the second difference is exact for a single path, so the smaller of
the two estimates is used.

With R the mean |H|^2 over the 16 N_RB pilots of the slot, C = 8 (2 N_RB - 2)
terms and P_r the mean PDP tap of the noise region,

    noise N = min(sum |d|^2 / (1.5 C), P_r / G_r)
    signal S = max(R - N, R / 64)

The region sum goes through ``hoh_db_conv`` with a table shift and offset, and
the smaller of the two codes is kept. ``noise`` is N and ``rs_power`` is S, both in 1/256 dB from ``hoh_db_conv``
after a table shift and less a table offset. The subtraction is done in dB.
With x = R - N in 1/256 dB, ``sinr`` is F(x) = 10 log10(max(10^(x/10) - 1,
10^(x/10) / 64)), read from a 129-entry table over x = 0 to 32 dB in 0.25 dB
steps, linear between entries. Below zero F(x) is x - 18.06 dB and from 32 dB it
is x. ``rs_power`` is ``noise`` plus ``sinr``. For a slot with an invalid or
dropped window ``hoh_meas_t`` holds ``0x8000`` for power and noise and zero
SINR and spread. The record assembler does not use these fields, and the
record of every unmeasured slot reports ``0x8000`` for power, noise and SINR
and zero spread.

The pilot history of a port restarts at pilot m = 0, so no triple spans the
band edge, and a checker counts 2 N_RB - 2 triples per port and job.

Every tracked cell is taken to transmit ports 0 and 1. Multipath leaves part
of the channel in d: a path at delay tau (samples) contributes about
(1 - cos(2 pi 6 tau / N))^2 / 1.5 of its power. The region estimate holds the
sidelobe power of the channel, about 0.0049 S at 20 MHz, and reads a single
path 4.1 dB high at 25 dB SNR. The minimum of the two is biased low by the
spread of the smaller one, at most 0.24 dB at 0 dB SNR. Mean noise over 20
slots against the planted noise in the model, for a second path 3 dB below the
first:

.. list-table::
   :header-rows: 1
   :widths: 28 12 20 20 20

   * - Bandwidth, second path
     - SNR
     - Second difference
     - Region
     - Reported
   * - 20 MHz, 15 samples
     - 25 dB
     - +0.41 dB
     - +3.93 dB
     - +0.41 dB
   * - 20 MHz, 46 samples
     - 10 dB
     - +0.98 dB
     - +0.17 dB
     - +0.17 dB
   * - 20 MHz, 46 samples
     - 25 dB
     - +9.57 dB
     - +3.88 dB
     - +3.88 dB
   * - 10 MHz, 46 samples
     - 10 dB
     - +5.83 dB
     - +0.32 dB
     - +0.32 dB
   * - 10 MHz, 46 samples
     - 25 dB
     - +19.6 dB
     - +6.10 dB
     - +6.10 dB

A late path of a few microseconds at high SNR therefore still reads the noise
high. A single path reads within 0.25 dB at every bandwidth from 0 to 25 dB.
The pilots next to DC lie 7 subcarriers apart, so a timing slope leaves a
little signal in the two triples around DC.

First path and delay spread
---------------------------

When all four CIRs of a slot are in, with every window valid, the measurement
stage makes two passes over the window taps -M/8 to M/2 - 1 of the buffer:

1. The strongest tap P (first of equal values in window order).
2. The first path and the delay-spread moments.

The noise of a window tap depends on the tap, because linear interpolation over
pilots three elements apart colours the noise, and at 1.4 MHz the taps near zero
hold about 20 times the noise of taps beyond M/2. The thresholds therefore use
n_w = N G_w, the largest mean noise of a window tap per unit of pilot noise
(G_w is 0.01372 at 1.4 MHz, 0.00357 at 5 MHz and 0.000897 at 20 MHz, and does not
depend on port, prefix or v_shift). With the register fields of the carrier,

    first path:   max(PEAK_FRACTION / 256 x P, NOISE_MULTIPLE / 16 x n_w)
    delay spread: SPREAD_MULTIPLE / 16 x n_w

n_w is formed from the noise in dB as 2^y PDP words, with
y = k (N_dB + W_bw) - e_pdp, k = log2(10) / 2,560 and W_bw a table constant. The
multiply by k is registered on both sides, the integer part of y is a shift and
its fraction, rounded to six bits, reads a 64-entry table of 2^f.

The first path is the earliest window tap at or before the strongest tap that
exceeds the first-path threshold, moved on to the first local maximum c. Two
fractions are formed there:

- f_p, the parabola vertex through the powers L, C and R of taps c - 1, c and
  c + 1, 0.5 (R - L) / (2C - L - R), clipped to half a tap and corrected by the
  65-entry bias table of the bandwidth (raw offsets -1/2 to 1/2 in steps of
  1/64, linear between entries, 1/4096 sample),
- f_l, the leading-edge offset, read from a 65-entry table of the bandwidth at
  the ratio C / L in dB (0 to 16 dB in 0.25 dB steps, linear between entries,
  +1/2 at 16 dB and above, and for L = 0).

``timing_error`` is c + min(f_p, f_l) in 1/256 sample relative to tap 0,
saturated. A later path widens the lobe of the first on its trailing side and
pulls f_p late, while L stays nearly clean, so the earlier of the two follows
the leading edge. Both tables are made from a noise-free single path through the
same interpolation and CIR. C and L are converted by ``hoh_db_conv``, so the
ratio is a difference of codes.

A first path more than PEAK_FRACTION below the strongest path is not found. The
reset value (-9 dB) sits above the first CIR sidelobe (-13.3 dB, about -12.5 dB
after interpolation), which noise would otherwise lift over the threshold.
Taking the earlier fraction biases a single path early at low SNR: at 1.4 MHz
and 0 dB the mean error with the loops held at the truth is -0.04 sample
(-0.007 for the parabola alone), against an RMS of 0.075 sample.

The delay spread weights each window tap above its threshold T by its excess
p - T, in 20 bits, and forms the mean and mean square with two sequential
dividers, then the variance and the sequential square root, in 1/256 sample.
The excess is used rather than p because noise taps cross T at every slot.
With p as the weight a tap that crosses T adds at least T at once, and a noise
tap 200 samples from the path moves the 20 MHz spread by several samples. The
excess makes the spread continuous in T and in the noise estimate, and also
takes most of the noise floor out of the result.

The spread is that of the band-limited CIR and is not corrected for its own
width, so a single path reads the spread of its own lobe and of the sidelobes
above T. The figure grows with SNR and with the bandwidth, because the peak
rises above the window noise with the number of pilots. One clean path in the
reference model (20 records each at delays of 0, 0.25 and 0.5 sample, the reset
``SPREAD_MULTIPLE``, ``python3 dv/model/probes.py spread``, outside CI) reads:

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Bandwidth
     - Spread at 18 dB (samples)
     - Spread at 30 dB (samples)
   * - 1.4 MHz
     - 1.21 to 1.60
     - 2.20 to 2.61
   * - 3 MHz
     - 1.34 to 1.64
     - 2.29 to 2.52
   * - 5 MHz
     - 1.90 to 2.44
     - 2.82 to 2.98
   * - 10 MHz
     - 2.27 to 3.09
     - 3.85 to 4.08
   * - 15 MHz
     - 2.69 to 3.32
     - 4.80 to 5.31
   * - 20 MHz
     - 3.13 to 3.79
     - 5.22 to 5.44

Samples are those of the carrier's own rate, as in the record.

A change of 1 % in T moves the spread of the model's three-path channel at
20 MHz by at most 0.10 sample at 10 dB SNR and 0.20 sample at 5 dB, but by up
to 0.45 sample at 0 dB, where many window taps are noise near T. The spread is
therefore specified to the model within 0.25 sample only where the model's
SINR is at least 5 dB, and the top-level scoreboard compares it only there.

Releases, drops and resets
--------------------------

A cell can be dropped, and its entry seeded again with another identity,
prefix, duplex, mask or offset, while windows, CIRs or slots of the earlier
generation are still in the estimator. A job in flight therefore takes no
setting from the cell table or the carrier. It carries its own generation,
slot, prefix and parameter set, and its bandwidth follows from the transform
size in its tag, also for the grid, the CIR size and deadline, the levels and
the snapshot. The cell table is read to compare a job's generation with the
entry's, and a job whose generation no longer matches is discarded and
releases each grid and PDP buffer it holds exactly once. A CIR job that the
scheduler removes as stale has its grid and PDP buffer freed there instead,
and the estimator's later release of the buffer is ignored. The buffer can
then belong to another slot, and can hold a CIR of that slot, before the
estimator discards the stale one. A buffer's CIR count is therefore cleared
only by a release that names the carrier, entry, generation and slot of the
CIRs the buffer holds, and the first CIR of another slot starts the buffer
afresh (``test-chanest_pdp_late_clear``). Three other reads remain. An armed
snapshot is cancelled when the entry reads FREE, and the snapshot takes the
cell identity for its header in the cycle in which it compares the generation
of its first tap. A drop report is classified as a reference symbol with the
entry's prefix, and it is applied only when its generation is the entry's.
The scheduler reports a window that its generator makes too late without
comparing generations, so such a report can arrive after the entry has been
seeded again, and a report of an earlier generation changes neither the stored
symbols nor the slots of the new one.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Event
     - Outcome
   * - Forward result invalid
     - Stored symbols of both antennas stale. Grids released at the end of
       the result, no CIR. Slot reported with ``invalid``.
   * - Forward job dropped (``sched_drop``)
     - Stored symbols stale. Slot reported with ``dropped``.
   * - Drop report of an earlier generation
     - Ignored (``test-chanest_store_stale_drop``).
   * - CIR job dropped
     - Counted as finished. Slot reported with ``dropped``.
   * - Result of a stale generation
     - Discarded and its grids released with its owner. The slot's PDP
       buffer is released once, when the slot is discarded if a result of
       the slot had opened it before the generation changed, else with its
       first symbol-4 result.
   * - CIR job of a stale generation still in the estimator
     - Removed at the head of the CIR job queue, its grid released with its
       owner (``test-chanest_drop_mid_cir``).
   * - Soft reset of a carrier
     - Its stored symbols, slots and queued CIR jobs are dropped. The
       scheduler frees its reservations, and later releases that name the
       old owner are ignored there.
   * - Carrier started again at another bandwidth
     - Jobs of windows read before the stop keep the bandwidth of their
       transform size (``top_restart_soft_reset``).
   * - All CIRs of a slot accounted
     - PDP buffer released with the slot's owner after the measurement.

Measurements are emitted for every slot of which a symbol-4 job reached the
estimator or was dropped. A slot without forward jobs (masked subframe) gives
none. The loops step such a slot themselves (tracking-loop manual, Slots
without forward jobs), and its record is unmeasured. Each measurement carries
the number of the parameter set its windows were rotated with (``param_set``),
taken from the tags of the slot's forward jobs. The scheduler makes every
window of a slot with one set, and ``hoh_chan_slot_chk`` asserts that the jobs
of one slot agree.

Snapshot
--------

A request arms the capture for one cell. The first slot all four of whose CIR
results arrive after the request is captured (4 x M taps with their
exponents). When its measurement has a first path, 136 words follow on the
stream: header words 0 to 7 and 32 words per CIR, tap j of CIR q = 2a + p in
word 8 + 32q + j/2 (even taps in bits [31:0]), taps ``first_tap`` + j modulo M
with ``first_tap`` = floor(first path) - 8. Header word 2 holds ``first_tap``,
M and the four exponents (tap exponent e_FFT + e_grid - log2 M, so the taps
are the CIR of the unit-pilot grid). Header word 0 carries cell identity,
carrier, entry and slot. Word 0's ``seq_number`` and word 1 are the record's
and must be filled by the report DMA. A slot without a first path re-arms the
capture. A soft reset or a freed cell cancels it.

The capture pulse is given in the cycle of the slot's measurement, before the
first word, so the record assembler can mark that slot's record as carrying a
snapshot. A cancel from the register block (``regs_snap_cancel_i``) ends the
snapshot in any state, also while words are being sent, because the register
block cancels a snapshot whose record was never released and the report DMA
then never takes its words. The estimator does not report such a cancel on
``chest_snap_cancel_o``.

Latency
-------

.. list-table::
   :header-rows: 1
   :widths: 56 44

   * - Path
     - Cycles
   * - Element beat to LS estimate
     - 7
   * - Last beat of a symbol-4 result to its two CIR jobs queued
     - 36 (64 at 1.4 MHz), budget 64
   * - Last beat of the fourth CIR to ``chest_meas_valid_o`` (M = 512)
     - 615 (at M = 128, 338 alone and 447 behind three queued measurements), budget 1,024 with post-FFT and loops
   * - Start pulse to first FFT input beat
     - 16

The figures are the worst over the test cases below.

Verification
------------

The testbench ``dv/unit/chanest/tb_chan_est.sv`` drives pilot beats as the
post-FFT unit gives them, keeps the grid and PDP reservations as the scheduler
does, computes each inverse transform in real arithmetic with a block exponent,
and returns ``ELEM_TAP`` beats. As the scheduler does, it removes a queued
CIR job of a stale generation and frees its grid and PDP buffer at once.
``dv/unit/chanest/gen_vectors.py`` writes the pilot elements and the reference model's expected values (``hoh_model.chanest``
and ``hoh_model.loops``). The testbench also compares every CIR grid with the
model's interpolation and every PDP word that the measurement stage reads with
its own sum of the owner's CIR powers (at most 8 word units apart), checks
every release, and has a cycle watchdog.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Make target
     - Case
   * - ``test-chanest_first_path``
     - 20 MHz, single path at eight fractional delays, no noise
   * - ``test-chanest_three_path``
     - 20 MHz, three paths, first 3 dB below the strongest, no noise
   * - ``test-chanest_accuracy``
     - 20 MHz, three paths, 10 dB
   * - ``test-chanest_narrow``
     - 1.4 MHz, two paths, 15 dB
   * - ``test-chanest_fll``
     - 10 MHz, residual 0.012 subcarrier, 20 dB
   * - ``test-chanest_wide_15m``
     - 15 MHz, single path, 20 dB, the only bandwidth whose CIR grid takes
       every third subcarrier
   * - ``test-chanest_dr5_stale_pairs``
     - TDD mask (subframes 0, 1, 4, 5), a dropped and an invalid window
   * - ``test-chanest_sr1_invalid_release``
     - Invalid symbol-4 and symbol-0 windows, grid release and unmeasured slots
   * - ``test-chanest_gen_discard``
     - Two slots of a stale generation
   * - ``test-chanest_drop_table``
     - Cell dropped during a window of its last slot, firmware writes and reads
       of its pilot table in the following cycles, read data against the
       written words
   * - ``test-chanest_drop_mid_cir``
     - As above, while the CIR jobs of the slot before are still in the
       estimator, every grid and PDP buffer released exactly once
   * - ``test-chanest_pdp_late_clear``
     - Cell dropped while the scheduler holds its CIR jobs, its PDP buffer
       given at once to another entry's slot, whose first CIR is in before
       the dropped slot is discarded behind three measurements. Every PDP
       word read by the measurement stage against the sum of its owner's
       CIRs
   * - ``test-chanest_store_stale_drop``
     - Cell dropped and seeded again, a drop report of the old generation's
       symbol-0 window between the new generation's reference symbols,
       which must still pair
   * - ``test-chanest_reset_mid``
     - Reset and soft reset during a forward job, pilot access in the first
       cycle after reset
   * - ``test-chanest_snapshot``
     - Snapshot words against the model's CIR, one capture pulse naming the
       model's slot
   * - ``test-chanest_snapshot_cancel``
     - Register cancel right after the capture, no word offered after it
   * - ``test-chanest_snapshot_reseed``
     - Cell dropped and seeded with another identity, prefix, duplex, mask
       and offset right after the capture, header naming the captured cell
   * - ``test-chanest_noise_edge``
     - 20 MHz, single path at 25 dB with 0.4 sample timing, where a triple
       across the band edge would dominate the noise
   * - ``test-chanest_low_snr``
     - 1.4 MHz, single path at 0 dB, reset thresholds
   * - ``test-chanest_late_path``
     - 10 MHz, second path 46 samples late and 3 dB down, 10 dB. The mean
       noise of the slots must be within 1 dB of the planted noise, which
       the second difference alone misses by 5.8 dB
   * - ``test-chanest_full_scale_1m4``, ``_20m``
     - Single path at 30 dB with the pilots at the largest power that a
       full-scale window can give them, 2^31 N_FFT / (4 N_RB) LSB^2 (100.6 dB at
       1.4 MHz, 100.4 dB at 20 MHz), so that the record powers are near the
       top of what the interface allows

Measured against the model (worst over all cases, simulator run of the targets
above): first path within 1/256 sample, RS power 2/256 dB, noise 7/256 dB,
delay spread 52/256 sample, frequency angle 3/65,536 turn, snapshot taps 1e-4
of the peak. Noise and SINR are not compared where the model's SINR is above
50 dB, because there the noise of a noise-free case is the rounding of the
16-bit pilot estimates rather than a property of the model. The first path against the planted delay on noise-free single paths is
6/4096 sample (``test-chanest_first_path``, bound 1/64). The tolerances the
testbench applies are those of the model manual's scoreboard table, with 100
units of 2^-16 turn for the angle.

Limits
------

- The store (12,800 words) is not a power of two deep, so the RAM wrapper's
  row select can address past its last macro row; synthesis warns about it.
- Taps are searched one pass after another, so one slot's measurement takes
  about 600 cycles at M = 512 and slots are measured one at a time.
- The second moment of the delay spread is joined from its two halves by one
  add of 56 bits in a stage.

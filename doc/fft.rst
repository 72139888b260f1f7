FFT engine
==========

``hoh_fft`` is the one FFT and IFFT of the subsystem. It takes two samples per
cycle, transforms 128, 256, 512, 1024, 2048 or 1536 points in either
direction, and returns the bins in natural order, two per cycle, as 16-bit
mantissas with one block exponent per job. Every job leaves exactly
``LATENCY`` = 2,116 cycles after it entered, whatever its size and direction,
so the output is the input shifted by a constant. This is within the bound
L\ :sub:`FFT` = 2,304 cycles that the architecture document sets. Jobs may
follow each other with no idle cycle, and the output never stalls.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - Clock and active-low asynchronous reset.
   * - ``fft_in_valid_i``
     - in
     - logic
     - A beat is presented.
   * - ``fft_in_i``
     - in
     - ``hoh_fft_in_t``
     - Two samples, ``first``, ``last`` and the job's tag.
   * - ``fft_out_valid_o``
     - out
     - logic
     - A beat of bins is presented.
   * - ``fft_out_o``
     - out
     - ``hoh_fft_out_t``
     - Bins 2j and 2j+1, exponent, ``first``, ``last`` and the tag.
   * - ``fft_busy_o``
     - out
     - logic
     - High in the cycle after every cycle in which the engine takes an
       input beat.
   * - ``fft_busy_clear_i``
     - in
     - logic
     - Clears ``fft_busy_cycles_o``.
   * - ``fft_busy_cycles_o``
     - out
     - ``[CYCLE_W-1:0]``
     - Cycles with ``fft_busy_o`` high since reset or the last clear,
       saturating.

Input rules
-----------

A job of N points is N/2 beats on consecutive cycles, ``first`` on the first
beat and ``last`` on the last. The size and direction are read from
``tag.size`` and ``tag.inverse`` of the first beat. The tag is stored from
the first beat with ``tag.invalid`` ored over every beat of the job, because a
source may find an invalid sample late in the window. For the power-of-two sizes beat j carries x[2j] in
``sample0`` and x[2j+1] in ``sample1``. A 1536-point job is 768 beats that
hold the three stride-3 sequences one after the other: for r = 0, 1, 2 and
i = 0 to 255, beat 256r + i carries x[6i + r] in ``sample0`` and x[6i + 3 + r]
in ``sample1``. The window reader must feed this order. The next job's first
beat may come in the cycle after a ``last`` beat. The bound checker
``hoh_fft_chk`` asserts these rules.

Output
------

The first output beat of a job appears exactly 2,116 cycles after its first
input beat, and the following beats appear on consecutive cycles. Beat j holds
bins 2j (``bin0``) and 2j+1 (``bin1``), N/2 beats per job (768 for 1536
points). ``first`` and ``last`` mark the first and last beat. The tag, with its
``invalid`` flag, and the exponent are the same on every beat of a job.

The block exponent ``E`` is a signed ``EXP_W``-bit number. For every bin,

  X[k] = mantissa x 2^E,

where X[k] is the sum over n of x[n] exp(-2 pi j nk/N) for a forward job and
of x[n] exp(+2 pi j nk/N) for an inverse job, with x[n] in units of the input
LSB. The inverse carries no 1/N. NumPy's ``N * ifft(x)`` is the reference
for inverse jobs.

For the power-of-two sizes the largest mantissa component of a job lies in
[2^14, 2^15), so E is normally floor(log2(max component of X)) - 14. Noise
near a power of two can move E by one. A 1536-point job gets up to three
more, because its exponent is chosen before the radix-3 sum is formed (see
below). A job of zeros gives zero mantissas and E = log2(N) - 19, or -7 for
1536 points. Full-scale random input gives E = 5 to 7 depending on the size,
and small inputs give small or negative exponents.

Structure
---------

The engine is a radix-2\ :sup:`2` single-delay-feedback pipeline in two lanes.
Lane 0 carries the even input samples and lane 1 the odd ones. Ten lane stages
run decimation in frequency on the index bits above the lowest, with both
lanes in step, and an eleventh stage adds and subtracts across the lanes.

.. list-table::
   :header-rows: 1

   * - Stage
     - Feedback delay (beats)
     - Used from
     - After the butterfly
   * - 1
     - 512
     - 2048
     - -j or +j
   * - 2
     - 256
     - 1024
     - twiddle multiply
   * - 3
     - 128
     - 512
     - -j or +j
   * - 4
     - 64
     - 256
     - twiddle multiply
   * - 5
     - 32
     - 128
     - -j or +j
   * - 6 to 10
     - 16 to 1
     - every size
     - alternating
   * - 11
     - none
     - every size
     - none

A job of N points uses the last log2(N) stages. The stages before them pass it
through their feedback delay unchanged, which takes as long as using them, so
every job sees the same delay. A stage follows the job's own beat count, which
restarts on the ``first`` marker that travels beside the data, so a job of any
size can follow any other. Idle cycles move through the delays like data.

The twiddle after stage 2m is W_M^(r(k1 + 2k2)), with M the transform length
at the first stage of the pair, r the index bits still to be processed
(including the lane) and k1, k2 the two new output bits. When a job starts at
an even stage, k1 is zero and the multiply is the radix-2 twiddle. The twiddle
of lane 0 in stage 10 is always one. An inverse job uses the conjugate
twiddles and +j in place of -j. Twiddles come from the generated constant
package ``hoh_fft_twiddle_pkg`` (a quarter wave each for 2048 and 1536 points,
written by ``rtl/fft/gen_fft_twiddle.py``).

A 1536-point job runs through the pipeline as three 512-point parts A0, A1 and
A2. At readout, ``hoh_fft_radix3`` forms

  X[k] = (A0[k mod 512] + W^k A1[k mod 512] + W^(2k) A2[k mod 512]) / 4

with W = exp(-2 pi j/1536), conjugated for inverse jobs. Power-of-two jobs pass
through the same unit as a plain delay.

Word lengths and scaling
------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Format
   * - Input sample
     - 16 + 16
     - integer
   * - Internal word
     - 21 + 21
     - 17 integer and 4 fraction bits of the input LSB
   * - Twiddle
     - 18 + 18
     - 16 fraction bits, so 1.0 is exact
   * - Output mantissa
     - 16 + 16
     - integer, scaled by 2^E

Every butterfly of a used stage halves its result with rounding, and bypassed
stages do not scale. The radix-3 sum is divided by 4. The pipeline output is
therefore X[k] / N for the power-of-two sizes and X[k] / 2048 for 1536 points,
in units of 2^-4 of the input LSB, and no word can overflow. The complex
multiplier splits the 21-bit word into a 7-bit signed part and two 7-bit
unsigned parts. The three partial products are registered, added exactly in
the next stage and rounded in the third, so the result is the same as that of
one 21 x 18 product.

Reorder buffer and block exponent
---------------------------------

The reorder buffer writes each job at rows given by the cycle in which its
first beat arrives and reads it out in natural order exactly 1,032 cycles
after that beat. This read delay covers the longest job (1,024 beats) and the
settling of its exponent. The bins of one beat go to two banks selected by bit
0 of the bin index XOR its top bit, so both writes and both reads of a beat
fall in different banks. Rows are counted modulo 2,560. A row is written at
most 977 cycles before its row time (bin 2j of a 2,048-point job, in the
bit-reversed output order) and read for the last time 1,544 cycles after it
(the third pass over part A0 of a 1536-point job), so a row is never reused
while it still holds a word to be read. Parts A1 and A2 of a 1536-point job go
to two further pairs of banks of 512 words, in one of two slots, so the
radix-3 sum reads all six words of a beat at once. A 1536-point job starts at
least 768 cycles after the one before, so the next job that takes the same
slot writes its parts at least 15 cycles after the last read. All memories
are ``hoh_ram_1r1w``. ``hoh_fft_reorder_chk`` asserts that no word is overwritten
before its last read, that no word is read before it was written, and that
both main banks read the row of the count.

While a job is written, the OR of the magnitudes (the word XOR its sign) of
all its words is formed. Its bit length b gives the shift to 16 bits, 15 - b,
or 14 - b for 1536 points, where the sum of three rotated parts can exceed the
largest part by a factor of up to 3/(2 sqrt 2). A right shift rounds and
saturates. The exponent is E = S - 4 - shift, with S = log2(N) or 11 for 1536
points.

Tags wait in a 64-entry memory from the first input beat to the start of
readout.

Memory
------

.. list-table::
   :header-rows: 1

   * - Memory
     - Words x bits
     - Total (kbit)
   * - Feedback delays of stages 1 to 5
     - (512 + 256 + 128 + 64 + 32) x 93
     - 95
   * - Reorder banks
     - 2 x 2,560 x 42
     - 215
   * - 1536-point part banks
     - 4 x 512 x 42
     - 86
   * - Tags
     - 64 x 122
     - 8

Stages 6 to 10 and the 32-word delay are registers. The total is about
404 kbit, above the architecture's estimate of about 330 kbit for the reorder
buffer and delay lines. The difference comes from two features the estimate
did not count. The fixed latency for every size reads each job a fixed 1,032
cycles after its first beat, so rows are indexed by time and a row stays in
use for up to 2,521 cycles rather than one 2,048-point block. The 1536-point
size needs its two further parts in banks of their own for the radix-3 sum.
The stored word keeps the full 42 bits of the pipeline's internal word.

Verification
------------

The unit testbench ``dv/unit/fft/tb_fft.sv`` reads jobs, input beats and
NumPy's spectra written by ``dv/unit/fft/gen_fft_vectors.py`` into
``build/fft/``. It checks every job's SQNR against NumPy (65 dB on full-scale
random input), its exponent window, that the largest mantissa is normalized,
the tag, the markers, the latency of 2,116 cycles, and the busy flag and
counter against its own count of input beats. A cycle watchdog ends a run that
does not finish.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``fft_sqnr``
     - three full-scale random jobs per size and direction, back to back
   * - ``fft_mixed``
     - 48 jobs of random size and direction, 60 % with no gap
   * - ``fft_exponent``
     - full scale, amplitude 256 and 8, a full-scale tone and zeros per size
   * - ``fft_latency``
     - one job per size and direction with random gaps
   * - ``fft_tag``
     - 24 mixed jobs with random tags, ``invalid`` among them
   * - ``fft_reset``
     - reset within a job and with jobs in flight, next job in the first
       cycle after reset
   * - ``fft_reuse``
     - ordered pairs of 128, 1024, 2048 and 1536 points and three
       1536-point jobs before 2048-point ones, all back to back, so that
       reorder rows and part slots are reused at the earliest cycle the job
       order allows (the bound checker's overwrite assertion watches them)

SQNR measured by ``make test-fft_sqnr`` (worst of three jobs):

.. list-table::
   :header-rows: 1

   * - Points
     - Forward (dB)
     - Inverse (dB)
   * - 128
     - 84.4
     - 84.2
   * - 256
     - 81.5
     - 81.6
   * - 512
     - 80.9
     - 80.5
   * - 1024
     - 77.6
     - 82.5
   * - 2048
     - 79.4
     - 79.3
   * - 1536
     - 72.1
     - 72.1

Synthesis
---------

``make synth-unit UNIT=hoh_fft`` synthesizes the engine alone at the slow
ASAP7 corner with a 2,959 ps clock (``syn/hoh_ofdmrx.sdc``).

.. list-table::
   :header-rows: 1

   * - Worst setup slack
     - Cells
     - Registers
     - Register-file macros
     - Area (um2)
   * - +472.6 ps
     - 126,045
     - 23,676
     - 75
     - 38,595 (20,410 of it macros)

The worst path runs from the shift of the reorder buffer's read control into
its rounding right shift of the radix-3 sum. The reorder rows
are kept below 2,560, so the reads of the 20-tile banks never reach the
missing tile rows that synthesis warns about.

Simulation speed
----------------

The run of each test was timed on an 8-core machine, with the vectors already
written. The times include reading the vector files, and for the simulator
its compile, which is part of the same command. Verilator builds for about
37 s before the run.

.. list-table::
   :header-rows: 1

   * - Make target
     - Cycles
     - Wall time (s)
     - Cycles per second
   * - ``make test-fft_sqnr``
     - 18,653
     - 1.0
     - 18,600
   * - ``make test-fft_mixed``
     - 24,751
     - 1.7
     - 14,600
   * - ``make SIMULATOR=verilator test-fft_sqnr``
     - 18,653
     - 0.23
     - 81,000
   * - ``make SIMULATOR=verilator test-fft_mixed``
     - 24,751
     - 0.52
     - 48,000

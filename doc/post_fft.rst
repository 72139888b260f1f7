Post-FFT correction
===================

``hoh_post_fft`` sits on the output of the shared FFT. It takes two bins per
cycle in natural order, relabels each bin as a logical subcarrier, removes the
phase that the integer frequency offset and the window position leave on it,
and passes the elements that the job type asks for to the element bus. It has
one fixed latency and never stalls, because the FFT output never stalls.

Operation
---------

A forward job of N points (128 to 2048, and 1536) arrives as N/2 beats with
bins 2j and 2j + 1 on beat j. Bin b becomes logical subcarrier

    k = b - IFO, wrapped into [-N/2, N/2)

where IFO is the job's ``tag.ifo`` (-32 to 31). Subcarrier 0 is DC. Each element
is multiplied by

    exp(j 2 pi (C + k S) / 2^32)

with the common phase C = -IFO (n0 mod N) 2^32 / N and the ramp step
S = ``tag.ramp_step`` in 2^-32 turn per subcarrier. The window start n0 is
counted in continuous time, without the wrap of the 48-bit index:

    n0 = ``tag.start_index`` + 2^48 ``tag.start_wraps``

where ``tag.start_wraps`` is the number of index wraps before the window
start, modulo 3. Every power-of-2 N divides 2^48, so only the 1536-point
transform reads it. There 2^48 is 1,024 modulo 1,536, and a window start taken
modulo 2^48 alone would turn every window after a wrap by 2 pi IFO 2/3 against
the windows before it. The unit forms n0 mod 1536 as 512 ((n0 >> 9) mod 3)
plus n0 mod 512, with (n0 >> 9) mod 3 the digit sum of ``start_index`` bits 47
to 9 plus 2 ``start_wraps``, because 2^39 is 2 modulo 3.

The ramp moves CIR tap 0 from the window start onto the cell's timing, so for
a window backed off by B samples plus a fraction F the scheduler sets
S = (B + F) 2^32 / N. The total phase is formed modulo 2^32 exactly for every
power-of-2 size. At 1536 points C is rounded to the nearest 2^-32 turn, an
error below 2^-29 turn.

Elements leave in the order the bins came, so k runs from -IFO up to
N/2 - 1 and then from -N/2 up to -IFO - 1, with the wrap to k = -N/2 inside
the job. Lane 0 always carries bin 2j and lane 1 bin 2j + 1. Every beat of a job is sent, with
``first`` on beat 0, ``last`` on beat N/2 - 1 and ``lane_valid`` set on the
lanes that carry an extracted element. A beat without elements has
``lane_valid`` = 0. Consumers select by ``tag.job_type`` and ``elem.kind`` and
can never stall the bus.

Inverse jobs (``tag.inverse`` = 1, used by ``JOB_CIR`` and ``JOB_REPLICA``) pass
through unchanged. Every bin is an ``ELEM_TAP`` element with k = b, and the
exponent is the FFT's.

Extraction
----------

.. list-table::
   :header-rows: 1
   :widths: 18 42 20 20

   * - Job type
     - Elements
     - Kind
     - Count
   * - ``JOB_PSS``
     - k = -31 to -1 and 1 to 31
     - ``ELEM_PSS``
     - 62
   * - ``JOB_SSS``
     - k = -32 to -1 and 1 to 32 (the SSS and one more on each side)
     - ``ELEM_SSS``
     - 64
   * - ``JOB_TRACK``
     - reference signal of ports 0 and 1, reference symbols only
     - ``ELEM_PILOT``
     - 4 N\ :sub:`RB` (none in other symbols)
   * - ``JOB_DATA``
     - k = -6 N\ :sub:`RB` to -1 and 1 to 6 N\ :sub:`RB`
     - ``ELEM_PILOT`` at reference signal positions, ``ELEM_DATA`` elsewhere
     - 12 N\ :sub:`RB`
   * - inverse
     - every bin, k = b
     - ``ELEM_TAP``
     - N
   * - any other
     - none
     -
     - 0

Reference signal positions follow 3GPP TS 36.211, section 6.10.1.2, with
v_shift = ``tag.pilot_shift``. That field is N\ :sub:`ID` mod 6 of the entry as
the scheduler's job generator read it when it made the job, together with the
generation. The unit reads no cell table, so a window keeps the pilots of the
cell it was made for from its first bin to its last, even when its entry is
dropped and seeded with another identity while the window is in flight. The
reference symbols are symbol 0 and symbol 4
(normal prefix) or 3 (extended prefix, from ``tag.extended_cp``). Counting
subcarriers from the band edge as k' = k + 6 N\ :sub:`RB` for k < 0 and
k' = k + 6 N\ :sub:`RB` - 1 for k > 0, an element is a pilot of port p when
k' mod 6 equals the offset below. The ``port`` field of a pilot names its port.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Port 0
     - Port 1
   * - 0
     - v_shift
     - (v_shift + 3) mod 6
   * - 4 (normal), 3 (extended)
     - (v_shift + 3) mod 6
     - v_shift

Fixed point
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Format
   * - Element phase
     - 32-bit, 2^-32 turn, modulo 2^32
   * - Rotation angle
     - the phase rounded to 16 bits, 2^-16 turn
   * - Rotation
     - ``hoh_cordic`` in rotation mode, 16-bit input, 17-bit output
   * - Forward element
     - rotated value halved and rounded to 16 bits, exponent = FFT exponent + 1
   * - Inverse element
     - the FFT's mantissas and exponent, unchanged

Forward elements are halved because a rotated bin of magnitude up to
32,767 sqrt(2) does not fit in 16 bits. The exponent of a forward job must
therefore stay below 31, which the checker asserts.

The phase is computed incrementally: the phase of bin 0 is formed once per job
in the setup pipeline as -IFO ((n0 mod N) 2^32/N + S), and each beat adds 2S,
with N S subtracted from the lanes that have wrapped past k = N/2 - 1. All of
this is exact modulo 2^32, so no error builds up along the job.

Latency and ports
-----------------

A beat presented in cycle n appears on the element bus in cycle n + 39, for
every size and direction. The 39 cycles are 12 stages of this unit and the
27-cycle ``LATENCY`` of ``hoh_cordic`` at 16 bits. Back-to-back jobs of any
mix of sizes therefore leave in the order and spacing they came in.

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
   * - ``fft_post_valid_i``
     - in
     - 1
     - FFT output beat valid
   * - ``fft_post_beat_i``
     - in
     - ``hoh_fft_out_t``
     - Two bins, tag, block exponent, first and last
   * - ``post_elem_valid_o``
     - out
     - 1
     - Element beat valid, every beat of every job
   * - ``post_elem_beat_o``
     - out
     - ``hoh_elem_beat_t``
     - Up to two elements, tag, exponent, first and last

The tag and the exponent are held for two jobs, which is enough because the
shortest job (64 beats) is longer than the latency.

Reset clears every valid bit, so a job cut by reset produces nothing after it,
and a job may start in the first cycle after reset.

Verification
------------

The testbench ``dv/unit/post/tb_post_fft.sv`` drives beats from vector files
written by ``dv/unit/post/gen_vectors.py``, which computes the expected elements
with NumPy from the rules above. Every element is compared in lane, k, kind and
port, and forward values within 2 output LSB. The bound checker
``hoh_post_fft_chk`` asserts input framing, output framing (first and last
pairing, no gap within a job, N/2 beats), idle lanes and the element count per
job type.

.. list-table:: Measured accuracy (the simulator and Verilator give the same figures)
   :header-rows: 1
   :widths: 24 46 30

   * - Target
     - Content
     - Result
   * - ``make test-post_shift``
     - every size, IFO -2 to +2, PSS, SSS and data jobs
     - 78.95 dB element SNR, worst 1.37 LSB
   * - ``make test-post_half``
     - offset of half a subcarrier split as IFO 0, FFO +0.5 and IFO 1,
       FFO -0.5, at 128, 1536 and 2048 points
     - both splits match the same elements, 86.2 dB, worst 1.72 LSB
   * - ``make test-post_pilots``
     - identities 0 to 5, 137 and 503, both prefixes, reference and other
       symbols, track and data jobs
     - 78.93 dB, worst 1.53 LSB
   * - ``make test-post_inverse``
     - inverse jobs at 128, 256 and 512 points
     - bit exact
   * - ``make test-post_mixed``
     - 40 random jobs of mixed sizes and directions, IFO -32 to 31, reset in
       mid-job
     - 78.83 dB, worst 1.50 LSB
   * - ``make test-post_wrap``
     - 1536-point jobs starting before the first index wrap, just after it
       and after the second, third and fourth, IFO -5 to 31 with most not a
       multiple of 3, and 128 and 2048 points after the wrap
     - 78.96 dB, worst 1.36 LSB
   * - ``make test-post_reseed``
     - track and data jobs at 128, 1024 (IFO -10), 1536 and 2048 points whose
       entry changes identity (another v_shift) at a random beat, each followed
       by the entry's next job with the new identity
     - 78.89 dB, worst 1.23 LSB

The element SNR is measured against the unquantized product of the input
bins and the ideal phase, with bins of about 7,000 rms per component. It is
limited by the halving to 16 bits. A chain whose FFT reaches exactly 65 dB
therefore ends at about 64.8 dB after this unit.

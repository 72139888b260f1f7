Front end
=========

The front end gives every input sample its index and keeps the last 8,192
samples of each stream. It contains one ``hoh_timebase`` and one
``hoh_carrier_state`` per carrier, and one ``hoh_ingress`` and one
``hoh_capture_ram`` per stream. The carrier state forms the stop lines of the
carrier's units and the last published index with its wraps, which the
scheduler reads. Both antenna streams of a carrier share its time base, so
they share the tick, the 48-bit index and the PPS captures. The periods, mid-period phases, frame lengths and jitter limits
per bandwidth are those of the interface manual (section Sample indexing), and
the cycle numbers below refer to the unit ports.

Time base
---------

A time base is armed in the cycle after ``enable_i`` rises. In that cycle it
loads the index from ``index_preload_i`` and the bandwidth from ``bw_i``, and
both stay in force until the carrier is stopped. The first beat accepted on
antenna 0 after that (``ingress_timebase_beat_i`` in cycle t0) fixes the tick
phase. In cycle t0 ``timebase_start_o`` is high, the index is the preload and
the cycle phase is h. Every later period begins with a one-cycle
``timebase_tick_o`` in which the index has already advanced and the phase is
zero. At 15 MHz the periods run 15, 15 and 14 cycles from the preload period
on, which is 23,040 ticks in every 337,920 cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Function
   * - ``soft_reset_i``
     - in
     - Clears the carrier like a reset while high.
   * - ``enable_i``, ``bw_i``, ``index_preload_i``
     - in
     - Start of the carrier, bandwidth and first index.
   * - ``ingress_timebase_beat_i``
     - in
     - Beat accepted on antenna 0 in this cycle.
   * - ``pps_sync_i``
     - in
     - 1PPS level after the two-flop synchronizer.
   * - ``timebase_start_o``
     - out
     - High in cycle t0 only. Combinational from ``ingress_timebase_beat_i``.
   * - ``timebase_running_o``
     - out
     - High from t0 + 1 while the carrier runs.
   * - ``timebase_tick_o``
     - out
     - First cycle of every period after the preload period.
   * - ``timebase_index_o``, ``timebase_phase_o``
     - out
     - Index of the period now open and cycle phase within it.
   * - ``timebase_frame_pos_o``
     - out
     - Sample position of the open period within the 10 ms frame.
   * - ``timebase_frame_wrap_o``
     - out
     - With the tick of every period at frame position zero.
   * - ``timebase_bw_o``
     - out
     - Bandwidth in force.
   * - ``timebase_pps_o``
     - out
     - One-cycle pulse when a new capture is visible.
   * - ``timebase_pps_valid_o``, ``timebase_pps_index_o``,
       ``timebase_pps_phase_o``
     - out
     - Latest capture in entry 0 and the one before it in entry 1.
   * - ``timebase_pps_count_o``
     - out
     - Captures since the carrier started, 32 bits.

The frame position is zero in the preload period, so the first
``timebase_frame_wrap_o`` comes with the tick of index preload + frame, 10 ms
after the start of the preload period. The index wraps at 2^48 with no effect
on the frame counter. The next index is formed in two 24-bit halves over two
cycles after every change, which always completes before the next tick.

PPS capture
~~~~~~~~~~~

Let k be the cycle in which the 1PPS input rises. The synchronizer output is
high from k + 2, the edge is taken in that cycle and the capture is visible
from k + 3 with ``timebase_pps_o``. The time base removes the two synchronizer
cycles, so it stores the index of the period that holds cycle k and the phase
of cycle k within it. Where the edge is taken in phase 0 or 1, the capture
takes the previous index and adds the previous period's length to the phase,
which also holds across the index wrap.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Value
   * - Delay removed from the phase
     - 2 cycles (``PPS_DELAY``)
   * - First edge taken
     - k >= t0. Edges that rose earlier are ignored.
   * - Capture count
     - Cleared when the carrier starts, then one more per capture.
   * - Soft reset
     - Clears captures, count and valid bits.
   * - Stopping the carrier (``enable_i`` low)
     - Captures and count keep their values until the next start.

The level register behind the edge detector is reset by ``rst_n`` only, so a
pulse that spans a soft reset gives no edge when the carrier returns.

Ingress
-------

``s_axis_tready_o`` is low during reset and in any cycle with
``soft_reset_i`` high. It rises one cycle after ``enable_i`` and falls one
cycle after it. A beat accepted in cycle c belongs to the period open in cycle
c, which is the period that a later tick closes. The record of the period is
published in the cycle after that tick, so exactly one sample is published per
period, including the periods that received no beat. A beat accepted while its
carrier's time base is not running is discarded, and on antenna 1 this covers
every beat before the first beat of antenna 0. A beat in the cycle t0 of its
own carrier is kept on both antennas.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Port
     - Dir
     - Function
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``
     - in, out
     - AXI4-Stream handshake.
   * - ``s_axis_tdata_i``
     - in
     - [15:0] I, [31:16] Q.
   * - ``s_axis_tuser_i``
     - in
     - [0] converter overflow.
   * - ``timebase_start_i``, ``timebase_running_i``, ``timebase_tick_i``,
       ``timebase_index_i``
     - in
     - From the carrier's time base.
   * - ``ingress_beat_o``
     - out
     - Accepted beat, combinational. Antenna 0 drives the time base with it.
   * - ``ingress_sample_valid_o``, ``ingress_sample_index_o``,
       ``ingress_sample_word_o``
     - out
     - Published sample, one per period.
   * - ``ingress_gap_count_o``, ``ingress_overrun_count_o``,
       ``ingress_overflow_count_o``, ``ingress_discard_count_o``
     - out
     - Counters, 32 bits each.

A gap is written as zero with the invalid flag. A beat with ``tuser[0]`` set is
written with the invalid flag. A further beat in a period that holds one is
dropped and the period is written with the first beat's value and the invalid
flag.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Advanced by
   * - ``ingress_gap_count_o``
     - Each published period that received no beat.
   * - ``ingress_overrun_count_o``
     - Each dropped further beat, whatever its ``tuser[0]``.
   * - ``ingress_overflow_count_o``
     - Each written beat with ``tuser[0]`` set.
   * - ``ingress_discard_count_o``
     - Each beat accepted while the time base is not running.

All four saturate at ``0xFFFF_FFFF``. Reset and soft reset clear them, and
stopping the carrier leaves them as they are.

Capture store
-------------

Each stream's store holds 8,192 words of 33 bits (invalid flag, Q, I) at
address index mod 8,192. It is made of four banks of 2,048 words, one
single-port RAM each, with bank index mod 4. A published sample is taken into
a one-entry write buffer in the cycle after it is published and is written to
its bank in the first cycle in which neither read lane uses that bank. Reads
are never refused, so the buffer is written only in a cycle that the readers
leave free. Pairs (i, i + 1), cp pairs r(i) and r(i + N) read on one lane at a
time, and stride-3 pairs (i, i + 3) all leave a bank free within two cycles.

The read port has two lanes. ``rd_data_o`` and ``rd_valid_o`` follow
``rd_en_i`` and ``rd_addr_i`` by exactly 2 cycles. When both lanes are enabled
their banks must differ. A read of the sample published in the same cycle, or
of the sample still in the write buffer, returns that sample, so a sample can
be read from the cycle it is published.

The store counts the samples published since its carrier last started, up to
8,192. A read of an address outside the newest of them returns an invalid zero
sample, because the word there was never written or belongs to the run before
the stop. A window that lies partly before the carrier's first sample is
therefore invalid, as a window with a gap is, and the transform never sees
unwritten RAM.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Port
     - Dir
     - Function
   * - ``ingress_sample_valid_i``, ``ingress_sample_index_i``,
       ``ingress_sample_word_i``
     - in
     - Published sample, index bits [12:0].
   * - ``stop_i``
     - in
     - Carrier in soft reset or not running. Clears the count of samples
       written.
   * - ``rd_en_i``, ``rd_addr_i``
     - in
     - Read request per lane, address index mod 8,192.
   * - ``rd_data_o``, ``rd_valid_o``
     - out
     - Read word per lane, 2 cycles after the request.

Latencies
---------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - From, to
     - Cycles
   * - ``enable_i`` rise to ``s_axis_tready_o`` high
     - 1
   * - ``soft_reset_i`` high to ``s_axis_tready_o`` low
     - 0
   * - Phase-setting beat to ``timebase_start_o``
     - 0
   * - ``timebase_tick_o`` to published sample of the closed period
     - 1
   * - Last cycle of a period to its published sample
     - 2
   * - Published sample to readable through the read port
     - 0
   * - Published sample to its RAM write
     - at least 1, and before the next sample
   * - Read request to ``rd_data_o``
     - 2
   * - 1PPS input rise (cycle k) to ``timebase_pps_o``
     - 3

Checkers
--------

``hoh_timebase_chk`` checks the tick spacing against the bandwidth's period
pattern, the index step of one at every tick, ticks only while running and
the frame wrap with its tick. ``hoh_ingress_chk`` checks the AXI4-Stream source
rules, ``tready`` low in reset, one published sample per tick, the index step
of one between published samples, and that each counter steps by one, holds
at all ones, clears on soft reset and keeps its held next value and full flag
in step with its count (also proved, ``make formal-ingress_counts``).
``hoh_capture_ram_chk`` checks that the
buffered write lands before the next sample arrives, that both lanes name
different banks and the 2-cycle read latency.

Tests
-----

The unit tests run ``tb_frontend`` with one case each. The testbench holds its
own model of the time base and of the ingress and compares every cycle with
it: tick, index, phase, frame position, published samples, PPS captures and
read data.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Make target
     - Content
   * - ``test-frontend_tick``
     - Ticks counted over 337,920 cycles at every bandwidth against fs / 1000
       (23,040 at 15 MHz).
   * - ``test-frontend_frame``
     - One 10 ms frame at 20 MHz and 1.4 MHz, wrap cycle and count.
   * - ``test-frontend_jitter``
     - Jitter at the limit on every beat, then one cycle beyond it, at every
       bandwidth. Beyond the limit every bandwidth but 20 MHz gives gaps and
       overruns. At 20 MHz the period of 11 cycles leaves one more cycle on
       each side of the mid-period cycle.
   * - ``test-frontend_faults``
     - Random gaps, extra beats and overflow flags, early antenna 1 beats.
   * - ``test-frontend_pps``
     - A PPS edge at every cycle phase of the period at 15 MHz (all three
       periods of the pattern) and at 1.4 MHz, and edges around the first
       beat.
   * - ``test-frontend_wrap``
     - Preload just below 2^48, PPS edges on both sides of the wrap.
   * - ``test-frontend_reset``
     - Reset in mid-traffic and a beat offered in the first cycle after it.
   * - ``test-frontend_soft_reset``
     - Soft reset of each carrier in turn while the other runs.
   * - ``test-frontend_capture``
     - Pair, cp and stride-3 reads and reads of the newest sample during
       writes, over more than one lap of the store.
   * - ``test-top_seed_before_start``
     - Cells seeded so that their first reference windows lie 200 samples
       before the carriers' first sample at 1.4 MHz. The windows are read as
       invalid, no unknown word reaches the transform and the cells stay in
       TRACK.

Counter saturation is not reached by any test, because it needs 2^32 events.

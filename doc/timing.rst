Timing
======

Each shipped build is synthesized and timed as one design at the slow ASAP7
corner (RVT cells, slow NLDM libraries, RAM macros from their own Liberty
files) against the 2,959 ps clock of 337.92 MHz. ``make synth`` runs every
shipped build from its file list (``rtl/hoh_scanner.f`` for
``hoh_scanner_top``, ``rtl/hoh_receiver.f`` for ``hoh_receiver_top``) and
fails if the worst setup slack is negative. Because make stops at the first
build that fails, ``make -k synth`` is needed to get both results while a
build misses the clock. ``make synth-unit UNIT=<module>``
runs one unit alone with the same constraints. The hierarchy is kept for the
figures by unit, but logic is optimized across unit borders before the cells
are grouped, so the figures by unit add up to the whole.

Constraints
-----------

The constraints are in ``syn/hoh_ofdmrx.sdc`` and serve the whole design and
every unit alone.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,959 ps
   * - Input delay, every input but ``clk`` (``rst_n`` included)
     - 739.75 ps maximum (a quarter period), 20 ps minimum
   * - Output delay, every output
     - 739.75 ps maximum, 20 ps minimum
   * - Slew limit on the design
     - 320 ps, the library's own limit
   * - Exception
     - recovery at the asynchronous reset pins is not timed

A path from a port to a port has half the period left. The recovery checks
at the asynchronous reset pins are cut because the reset net is not buffered
before placement, so its timing means nothing until the reset tree is built.
The reset synchronizer's data pins and every other data pin stay timed. The
slew limit makes synthesis buffer wide nets itself instead of leaving them to
layout, so most nets are timed as they will be driven. Nets to many macro
pins are still left to layout.

Slack is read from the static timing report of the synthesized netlist, with
ideal clocks and wire loads estimated from fan-out and die area. Synthesis
also gives its own estimate of the placed design, which includes a clock tree
and the buffers that layout will add. Both are quoted below.

Results
-------

The figures below come from ``make -k synth SYNTH_EFFORT=medium`` (run as
``make synth-build-scanner`` and ``make synth-build-receiver`` side by side,
one thread each, 25 to 45 minutes on a loaded machine). The default effort
``high`` builds at medium effort as well and keeps the better netlist, in
several times the run time, and was not run on a whole build. The run includes
every change described under "Paths mended in the RTL" below.

Paths that end within about 100 ps of the clock move by that much from one run
to the next, even in units that did not change, because the wire loads are
estimated from fan-out and die area and the optimizer's choices elsewhere
change the die. The CP correlator's pair product, for example, met the clock
by 22.7 ps in one whole-scanner run and missed by 93.9 ps in the next, with no
change to the correlator.

The table gives each unit's worst setup slack at its own endpoints (register
and macro inputs, and the output ports for the top), its cells and area, its
RAM macros and the bits they hold. A unit with several copies is counted once
with all its copies. Cells and area include the macros. Register arrays that
synthesis builds from flip-flops count as cells, not as memory bits. The own
logic of the core, its wrappers and the carrier wrapper ends at other units,
so it has no endpoints of its own.

Scanner
~~~~~~~

The whole scanner misses the clock. Its worst setup slack in the static timing
report is -304.8 ps and its total negative slack -88,255 ps, in four units.
Synthesis' own estimate of the placed design meets the clock with 23 ps to
spare. The design has 1,055,111 cells, 241,653 of them registers, on an area
of 385,200 um2. Of that, 567 RAM macros holding 5,639,488 bits take 219,377
um2.

.. list-table:: Whole scanner by unit, ``make synth-build-scanner SYNTH_EFFORT=medium``
   :header-rows: 1
   :widths: 34 12 11 11 9 13

   * - Unit
     - Slack (ps)
     - Cells
     - Area (um2)
     - Macros
     - Memory bits
   * - ``hoh_capture_ram`` x 4
     - +1,896.9
     - 5,294
     - 54,431
     - 16
     - 1,277,952
   * - ``hoh_cell_ctrl``
     - +5.1
     - 80,613
     - 14,187
     - 0
     - 0
   * - ``hoh_chan_est``
     - -304.8
     - 158,532
     - 95,301
     - 240
     - 1,966,080
   * - ``hoh_core_carrier`` (its own logic) x 2
     - not timed
     - 4,930
     - 305
     - 0
     - 0
   * - ``hoh_core_control`` (its own logic)
     - not timed
     - 2,089
     - 196
     - 0
     - 0
   * - ``hoh_core_measure`` (its own logic)
     - not timed
     - 48
     - 3
     - 0
     - 0
   * - ``hoh_core_windows`` (its own logic)
     - not timed
     - 179
     - 8
     - 0
     - 0
   * - ``hoh_cp_corr``
     - +58.7
     - 75,511
     - 31,757
     - 60
     - 491,520
   * - ``hoh_fft``
     - +237.0
     - 106,547
     - 35,866
     - 74
     - 589,824
   * - ``hoh_fft_in_mux``
     - +2,570.6
     - 574
     - 112
     - 0
     - 0
   * - ``hoh_ingress`` x 4
     - +542.4
     - 3,450
     - 616
     - 0
     - 0
   * - ``hoh_ofdmrx_core`` (its own logic)
     - not timed
     - 5,115
     - 532
     - 0
     - 0
   * - ``hoh_post_fft``
     - +352.6
     - 31,878
     - 5,260
     - 0
     - 0
   * - ``hoh_pss_gen``
     - +1,333.8
     - 25,702
     - 3,818
     - 0
     - 0
   * - ``hoh_pss_search`` x 2
     - +287.8
     - 141,454
     - 74,011
     - 150
     - 1,228,800
   * - ``hoh_regs``
     - +218.5
     - 19,881
     - 3,351
     - 0
     - 0
   * - ``hoh_report_dma``
     - +468.2
     - 11,035
     - 2,756
     - 12
     - 17,664
   * - ``hoh_reset_sync``
     - +2,816.7
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_scanner_top`` (ports and top level)
     - +1,146.1
     - 702
     - 84
     - 0
     - 0
   * - ``hoh_search_decim`` x 4
     - +195.4
     - 62,188
     - 11,906
     - 0
     - 0
   * - ``hoh_sss_detect``
     - -62.8
     - 192,317
     - 29,314
     - 6
     - 49,152
   * - ``hoh_sync_2ff`` (PPS)
     - +2,189.3
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_timebase`` x 2
     - +1,666.0
     - 2,332
     - 424
     - 0
     - 0
   * - ``hoh_track_loop``
     - +201.6
     - 16,334
     - 3,126
     - 7
     - 10,304
   * - ``hoh_window_reader``
     - -261.3
     - 22,010
     - 3,596
     - 0
     - 0
   * - ``hoh_window_sched``
     - -41.0
     - 86,390
     - 14,238
     - 2
     - 8,192

Receiver
~~~~~~~~

The whole receiver misses the clock. Its worst setup slack in the static
timing report is -229.4 ps and its total negative slack -21,191 ps, in two
units. Synthesis' own estimate of the placed design meets the clock with 38 ps
to spare. The design has 901,132 cells, 200,437 of them registers, on an area
of 313,515 um2. Of that, 519 RAM macros holding 4,719,872 bits take 174,426
um2.

.. list-table:: Whole receiver by unit, ``make synth-build-receiver SYNTH_EFFORT=medium``
   :header-rows: 1
   :widths: 34 12 11 11 9 13

   * - Unit
     - Slack (ps)
     - Cells
     - Area (um2)
     - Macros
     - Memory bits
   * - ``hoh_capture_ram`` x 2
     - +2,127.1
     - 2,614
     - 27,215
     - 8
     - 638,976
   * - ``hoh_cell_ctrl``
     - +236.2
     - 32,498
     - 5,991
     - 0
     - 0
   * - ``hoh_chan_est``
     - -229.4
     - 115,841
     - 48,856
     - 108
     - 884,736
   * - ``hoh_core_carrier`` (its own logic)
     - not timed
     - 161
     - 9
     - 0
     - 0
   * - ``hoh_core_control`` (its own logic)
     - not timed
     - 857
     - 84
     - 0
     - 0
   * - ``hoh_core_measure`` (its own logic)
     - not timed
     - 81
     - 5
     - 0
     - 0
   * - ``hoh_core_windows`` (its own logic)
     - not timed
     - 308
     - 14
     - 0
     - 0
   * - ``hoh_cp_corr``
     - +141.1
     - 73,862
     - 31,712
     - 60
     - 491,520
   * - ``hoh_equalizer``
     - -112.6
     - 91,052
     - 61,228
     - 174
     - 1,425,408
   * - ``hoh_fft``
     - +73.6
     - 106,408
     - 35,847
     - 74
     - 589,824
   * - ``hoh_fft_in_mux``
     - +2,472.7
     - 572
     - 112
     - 0
     - 0
   * - ``hoh_ingress`` x 2
     - +1,072.3
     - 1,925
     - 326
     - 0
     - 0
   * - ``hoh_ofdmrx_core`` (its own logic)
     - not timed
     - 4,598
     - 422
     - 0
     - 0
   * - ``hoh_post_fft``
     - +408.2
     - 31,957
     - 5,237
     - 0
     - 0
   * - ``hoh_pss_gen``
     - +1,166.3
     - 22,868
     - 3,420
     - 0
     - 0
   * - ``hoh_pss_search``
     - +335.7
     - 71,744
     - 37,075
     - 75
     - 614,400
   * - ``hoh_receiver_top`` (ports and top level)
     - +1,248.9
     - 704
     - 72
     - 0
     - 0
   * - ``hoh_regs``
     - +284.9
     - 9,677
     - 1,636
     - 0
     - 0
   * - ``hoh_report_dma``
     - +679.7
     - 11,186
     - 2,746
     - 12
     - 17,664
   * - ``hoh_reset_sync``
     - +2,816.7
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_search_decim`` x 2
     - +210.0
     - 31,566
     - 5,957
     - 0
     - 0
   * - ``hoh_sss_detect``
     - +111.8
     - 191,731
     - 29,290
     - 6
     - 49,152
   * - ``hoh_sync_2ff`` (PPS)
     - +2,189.3
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_timebase``
     - +1,283.2
     - 1,149
     - 210
     - 0
     - 0
   * - ``hoh_track_loop``
     - +387.1
     - 15,034
     - 2,426
     - 0
     - 0
   * - ``hoh_window_reader``
     - +134.1
     - 21,860
     - 3,558
     - 0
     - 0
   * - ``hoh_window_sched``
     - +9.5
     - 60,873
     - 10,066
     - 2
     - 8,192

Paths mended in the RTL
-----------------------

The CP correlator took the magnitude and angle of its 32-bit correlation from
``hoh_cordic`` with ``IN_W`` of 32. That CORDIC works on 42-bit words, so each
micro-rotation held a 42-bit add behind a select, and the unit missed the
clock by 518 ps. ``hoh_cp_accum`` now does its own vectoring rotation, with
every micro-rotation split over two stages of 21-bit adds and the gain removed
by 16 x 16 partial products (the CP correlator manual gives the format). The
unit keeps its result latency of 69 cycles after the last pair.

The EDF queue counted its queued, grid, confirm and per-cell capture jobs with
one running sum over the 64 slots, and the per-cell sums were indexed by each
slot's cell. That chain made ``hoh_window_sched`` miss the clock by 1,794 ps.
Each count is now an adder tree over per-slot flags. The counts are still
registered one cycle behind the slots, so nothing that reads them changes.

The frame-base normalizer of the record assembler (``hoh_frame_base``) formed
the 48-bit distance from the frame start and added the frame multiple 2^32 F
to a negative distance in the same cycle, a 24-bit subtract followed by a
52-bit add. The add now has a cycle of its own and covers only the upper 20
bits, because the low 32 bits of the multiple are zero. A normalization takes
one cycle longer, which the record assembler's handshake absorbs.

The normalization of the PSS hypotheses (``hoh_pss_hyp``) formed the rounding
bit, added it to the 32-bit product, shifted the sum right and limited it to
the metric width in one cycle. The rounding add now has a stage of its own, so
a metric leaves one cycle later. The accumulation write and the peak list
are one cycle later as well (182 and 204 cycles, as the search manual gives
them). The searcher takes each metric by its valid, and search samples arrive
at least 129 cycles apart, so the extra stage never holds two windows.

The FFT reorder buffer formed each job's read row and due time with an add and
a wrap modulo 2,560 in the cycle that drove the main-bank macro selects, which
missed the clock by 417.7 ps in the whole scanner. Both are now computed ahead
and held in registers, the due time once per job slot. The CP correlator now
evaluates only the positions that the PSS position leaves open, and its
accumulators shrank from 252 macros to 60, which removed the address net of 60
macro pins that missed by 128.0 ps.

The SSS detector's PSS check formed the exponent difference of the two
antennas, shifted all 36 check sums by it and found the leading one of their
OR in the cycle that wrote the chosen shift. That path missed by 212.4 ps in
the whole scanner. The alignment and the OR of the sums now have a register
each and run freely ahead of the shift pass. The sums and exponents are still
from the cycle before the pass starts (an assertion of the detector's checker
holds this), so the chosen shift and the result latency are unchanged.

The EDF tree picked the winner of each group of four with two pairwise
compares of 32-bit keys in series. Each group now compares all six pairs side
by side and selects the winner one-hot, with the same winner and tie rule and
the same three stages. The removal of overdue and stale jobs no longer waits
for the start decision of the cycle. A started job can be neither overdue nor
stale in stage a, because a start needs a tree key above four cycles, and
that key is only three cycles older than the stage-a key, and because a
generation never returns within a cycle. An assertion of the queue's checker
holds that the two never pick one slot. Before these changes
the queue met the clock by 38.0 ps in the scanner and missed by 76.9 ps in the
receiver, at the drop report behind the start decision.

Wide products missed at the whole-design wire loads, where the select nets of
a product fan out to about 30 loads each. The FFT's complex multiplier (-65.1
ps in the receiver, -54.2 ps in the scanner's radix-3 stage) now registers
three partial products of each 21 x 18 product, of a 7-bit signed part and two
7-bit unsigned parts of the data, instead of two of 11 and 10 bits, and adds
them exactly in the next stage. The CP correlator's pair products (-93.9 ps in
the scanner) are registered as the two partial products of the first operand's
high and low byte, and the sum stage adds the four partials of each sum in one
tree. Both give bit-exact results, and the unit tests print the same figures
as before.

The loops' initial rotator word left the cell load (``hoh_cell_load``)
unregistered. It was formed from the cell table read through the split of the
entry frequency and a 48-bit constant product for 15 MHz, and was the worst
path of the scanner (-288.2 ps at the record assembler, -264.0 ps at the
loop's command queue). The split, the product and the word are now each
registered in the load states. The confirmation sequencer registers its chosen
entry before it decodes the entry's phase, and a job's window offset before
the anchor add. Alone (``make synth-unit UNIT=hoh_cell_ctrl
SYNTH_EFFORT=medium``) the cell control meets the clock by 762.2 ps, but in
the whole design the registered product still missed until it was split
(below).

The replica generator (``hoh_pss_gen``) registers the post-FFT element beat at
its input, ahead of the tap scaling, because the beat reaches it through nets
of 74 and 83 loads. It missed by 24.5 ps in the receiver and meets by 1,084.8
ps alone, but the tap scaling behind the new register still missed in the
whole design until it was given a stage of its own (below).

The channel store of the receiver drove the read enables of 26 macros from one
net, which took 4.2 ns and missed by 3,958.3 ps. It now has one RAM per cell
with registered requests per bank. Each symbol buffer of the equalizer has its
own RAM with its own enable and address registers, which took the equalizer
from -294.4 ps to +845.1 ps alone (``make synth-unit UNIT=hoh_equalizer
SYNTH_EFFORT=medium``).

The first-path fraction of the channel estimator has a module of its own with
the bias correction over eight register stages. The snapshot read address is
registered ahead of the store macros, and the tracking loop writes a loop load
to its state memory and command queue from registers, one cycle after the
load is taken. Alone, the channel estimator meets the clock by 212.3 ps and
the tracking loop by 1,234.0 ps.

Whole-design runs at medium effort build logic differently from a unit run.
They built the 390-entry first-path bias and leading-edge tables of the
channel estimator as a chain of more than 70 gates, where the same table
alone takes about 500 ps, and the shared rate adder of the tracking loop as a
32-bit ripple-carry chain behind the step decode of its sequencer. The
changes below split such paths so that they meet whichever way synthesis
builds them.

Each of the two tables is now read as a row of eight neighbouring entries,
from the bandwidth held in the reading module for the job and a registered
index, and the entry is picked from the registered row in the next stage.
The leading-edge and SINR interpolation picks it ahead of the slope multiply
and keeps its result latency of four cycles. The bias correction of the
fraction takes eight stages, within the twelve cycles that pass before the
measurement is reported.

The tracking loop forms its rate and step sums from fixed operands outside
the sequencer, so the step decode selects only a finished sum. Each rate sum
is registered a step after its integral product and written to the loop
state in the following step, before it is read, so an update takes the same
number of cycles as before.

The slot bookkeeping of the channel estimator read the sums of an event's
context through a select over every context and added them, aligned to the
larger exponent, in one cycle. It now reads the sums when the event is
chosen, a cycle ahead of the add. An event whose context is being written in
that cycle waits one cycle, so it reads the new sums. This still missed in
the run above (below), so the operands are now also aligned to the larger
exponent in the choice stage, and the apply stage holds the add alone. That
last change came after the run and is not in its figures.

The cell load and the confirmation sequencer form the 15 MHz rotator word
from the constant product 43,691 FFO. Both now register the products of the
upper and lower 16 bits of the fraction and add them, shifted, in the word
stage. The first-path limit registers the product of the peak's lower half
in the step before the limit sum.

The replica generator shifts each tap by its exponent in one stage and
rounds and saturates it in the next. A right shift by s is taken as a shift
by s - 1 followed by an increment and a halving, so no add precedes the
shifter. The replicas are unchanged for every shift below 32 bits and are
ready one cycle later.

The 2x2 solver of the equalizer registers its element input, which fans out
to 24 multipliers. Every product of the solve is registered as the partial
products of the upper and lower ten bits of its second operand. The terms of
each determinant and numerator are added as upper and lower partial sums, and
the two are joined in the next stage. The Newton step of the reciprocal
multiplies the seed by the upper and lower bits of the correction in one
stage and adds them in the next, and the dB conversions are held a cycle to
stay in step with it. The solver takes three cycles more, which nothing
downstream depends on, and its results are bit-exact.

With all of these changes each touched unit meets the clock alone
(``make synth-unit UNIT=<module> SYNTH_EFFORT=medium``): the channel
estimator by 222.9 ps, the replica generator by 223.9 ps, the cell control by
810.5 ps, the equalizer by 832.8 ps and the tracking loop by 1,282.0 ps.

Paths still failing
-------------------

The paths below miss the clock in the run above. Each is a single stage that
holds more logic than a cycle at the whole-design wire loads, and each needs
a register stage or a split in the RTL. The estimate of the placed design
meets the clock in both builds, so layout's buffering would close some of
them, but none is waived.

.. list-table:: Failing paths, ``make -k synth SYNTH_EFFORT=medium``
   :header-rows: 1
   :widths: 16 10 10 64

   * - Unit
     - Scanner (ps)
     - Receiver (ps)
     - Path
   * - ``hoh_chan_est``
     - -304.8
     - -7.6
     - Slot hand-over, from the cell table's generation through the choice
       of the completed or stale context to the slot output
   * - ``hoh_chan_est``
     - -278.7
     - -229.4
     - Slot bookkeeping, from the registered event through the exponent
       difference and the alignment shift to the 32-bit add of the frequency
       statistic (the power and difference sums follow at -197.8 and
       -140.8 ps in the scanner and -14.2 ps in the receiver)
   * - ``hoh_window_reader``
     - -261.3
     -
     - Rotator start phase, from the index register of the first partial
       product to the low half of the next
   * - ``hoh_equalizer``
     -
     - -112.6
     - Pilot power sum of the capture, from the registered reference value
       to the power accumulator
   * - ``hoh_equalizer``
     -
     - -88.7
     - Output product of the reciprocal, from the reciprocal register to the
       quotient
   * - ``hoh_sss_detect``
     - -62.8
     -
     - A product of the SSS products stage, from the position pipeline
   * - ``hoh_window_sched``
     - -41.0
     -
     - From the channel estimator's CIR job queue through the enqueue choice
       to the old-window mark of the place that the enqueue fills
   * - ``hoh_chan_est``
     -
     - -8.2
     - A micro-rotation of the frequency angle's CORDIC

In the run above the slot bookkeeping read its operands a cycle ahead of the
add, but the alignment shift and the add, which this flow builds as a
ripple-carry chain, still took more than a cycle. The aligned operands are
now registered in the choice stage, which no whole-design run has timed yet.
The choice of the hand-over context still needs a register ahead of the slot
output.

Other paths move by up to a few hundred picoseconds between whole-design
runs. The window reader's rotator met the clock by 217.9 ps in a run earlier
in this round and missed by 261.3 ps in the run above, with no change to the
rotator, and the reciprocal's output product met the clock before the Newton
step was split. The tracking loop, the cell load, the confirmation sequencer,
the replica generator, the first-path tables and the 2x2 solve, which missed
in the earlier runs, meet the clock in both builds.

What was not run
----------------

These figures come from synthesis alone, with the wire and clock-tree
estimates of the synthesis tool. No layout was run, so there is no routed
timing. Hold was not checked at the fast corner or anywhere else, because
synthesis times setup only. No equivalence check of the netlist against the
RTL and no gate-level simulation of the netlist were run. The reset tree and
its recovery timing are not covered.

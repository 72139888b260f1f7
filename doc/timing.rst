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
one thread each, about 25 minutes on a loaded machine). The default effort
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
report is -227.2 ps and its total negative slack -127,173 ps, in five units.
Synthesis' own estimate of the placed design meets the clock with 109 ps to
spare. The design has 1,052,612 cells, 238,866 of them registers, on an area
of 384,260 um2. Of that, 567 RAM macros holding 5,639,488 bits take 219,377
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
     - +2,032.9
     - 5,292
     - 54,432
     - 16
     - 1,277,952
   * - ``hoh_cell_ctrl``
     - -129.2
     - 79,648
     - 14,112
     - 0
     - 0
   * - ``hoh_chan_est``
     - -227.2
     - 161,474
     - 95,336
     - 240
     - 1,966,080
   * - ``hoh_core_carrier`` (its own logic) x 2
     - not timed
     - 4,932
     - 304
     - 0
     - 0
   * - ``hoh_core_control`` (its own logic)
     - not timed
     - 2,097
     - 197
     - 0
     - 0
   * - ``hoh_core_measure`` (its own logic)
     - not timed
     - 51
     - 3
     - 0
     - 0
   * - ``hoh_core_windows`` (its own logic)
     - not timed
     - 194
     - 9
     - 0
     - 0
   * - ``hoh_cp_corr``
     - +152.7
     - 75,518
     - 31,758
     - 60
     - 491,520
   * - ``hoh_fft``
     - +219.1
     - 107,734
     - 35,990
     - 74
     - 589,824
   * - ``hoh_fft_in_mux``
     - +2,525.9
     - 574
     - 112
     - 0
     - 0
   * - ``hoh_ingress`` x 4
     - +540.3
     - 3,446
     - 616
     - 0
     - 0
   * - ``hoh_ofdmrx_core`` (its own logic)
     - not timed
     - 6,121
     - 586
     - 0
     - 0
   * - ``hoh_post_fft``
     - +414.9
     - 32,059
     - 5,255
     - 0
     - 0
   * - ``hoh_pss_gen``
     - -72.3
     - 25,178
     - 3,754
     - 0
     - 0
   * - ``hoh_pss_search`` x 2
     - +338.8
     - 141,512
     - 74,016
     - 150
     - 1,228,800
   * - ``hoh_regs``
     - +344.8
     - 20,161
     - 3,363
     - 0
     - 0
   * - ``hoh_report_dma``
     - +693.1
     - 11,344
     - 2,781
     - 12
     - 17,664
   * - ``hoh_reset_sync``
     - +2,816.7
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_scanner_top`` (ports and top level)
     - +1,262.3
     - 706
     - 83
     - 0
     - 0
   * - ``hoh_search_decim`` x 4
     - +186.3
     - 62,208
     - 11,905
     - 0
     - 0
   * - ``hoh_sss_detect``
     - +17.0
     - 190,660
     - 29,113
     - 6
     - 49,152
   * - ``hoh_sync_2ff`` (PPS)
     - +2,189.3
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_timebase`` x 2
     - +1,648.2
     - 2,330
     - 424
     - 0
     - 0
   * - ``hoh_track_loop``
     - -34.2
     - 15,828
     - 3,102
     - 7
     - 10,304
   * - ``hoh_window_reader``
     - +193.4
     - 22,224
     - 3,608
     - 0
     - 0
   * - ``hoh_window_sched``
     - -28.4
     - 81,315
     - 13,401
     - 2
     - 8,192

Receiver
~~~~~~~~

The whole receiver misses the clock. Its worst setup slack in the static
timing report is -238.4 ps and its total negative slack -17,694 ps, in six
units. Synthesis' own estimate of the placed design misses the clock by 37 ps.
The design has 897,180 cells, 196,779 of them registers, on an area of 312,327
um2. Of that, 519 RAM macros holding 4,719,872 bits take 174,426 um2.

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
     - +2,139.4
     - 2,609
     - 27,213
     - 8
     - 638,976
   * - ``hoh_cell_ctrl``
     - -135.6
     - 32,358
     - 5,968
     - 0
     - 0
   * - ``hoh_chan_est``
     - -238.4
     - 119,053
     - 48,891
     - 108
     - 884,736
   * - ``hoh_core_carrier`` (its own logic)
     - not timed
     - 162
     - 10
     - 0
     - 0
   * - ``hoh_core_control`` (its own logic)
     - not timed
     - 1,152
     - 99
     - 0
     - 0
   * - ``hoh_core_measure`` (its own logic)
     - not timed
     - 103
     - 7
     - 0
     - 0
   * - ``hoh_core_windows`` (its own logic)
     - not timed
     - 285
     - 13
     - 0
     - 0
   * - ``hoh_cp_corr``
     - +21.4
     - 73,755
     - 31,709
     - 60
     - 491,520
   * - ``hoh_equalizer``
     - -200.2
     - 86,366
     - 60,531
     - 174
     - 1,425,408
   * - ``hoh_fft``
     - +129.3
     - 107,532
     - 35,962
     - 74
     - 589,824
   * - ``hoh_fft_in_mux``
     - +2,598.0
     - 572
     - 112
     - 0
     - 0
   * - ``hoh_ingress`` x 2
     - +1,055.3
     - 1,937
     - 325
     - 0
     - 0
   * - ``hoh_ofdmrx_core`` (its own logic)
     - not timed
     - 4,896
     - 439
     - 0
     - 0
   * - ``hoh_post_fft``
     - +397.2
     - 31,989
     - 5,256
     - 0
     - 0
   * - ``hoh_pss_gen``
     - -95.4
     - 22,421
     - 3,368
     - 0
     - 0
   * - ``hoh_pss_search``
     - +278.7
     - 71,342
     - 37,048
     - 75
     - 614,400
   * - ``hoh_receiver_top`` (ports and top level)
     - +1,336.2
     - 707
     - 70
     - 0
     - 0
   * - ``hoh_regs``
     - +281.2
     - 9,895
     - 1,649
     - 0
     - 0
   * - ``hoh_report_dma``
     - +820.4
     - 11,136
     - 2,743
     - 12
     - 17,664
   * - ``hoh_reset_sync``
     - +2,816.7
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_search_decim`` x 2
     - +87.4
     - 31,659
     - 5,963
     - 0
     - 0
   * - ``hoh_sss_detect``
     - -17.8
     - 191,049
     - 29,164
     - 6
     - 49,152
   * - ``hoh_sync_2ff`` (PPS)
     - +2,189.3
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_timebase``
     - +1,339.8
     - 1,155
     - 211
     - 0
     - 0
   * - ``hoh_track_loop``
     - -18.7
     - 14,987
     - 2,405
     - 0
     - 0
   * - ``hoh_window_reader``
     - +116.3
     - 21,875
     - 3,560
     - 0
     - 0
   * - ``hoh_window_sched``
     - +98.0
     - 58,179
     - 9,609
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
the whole design the registered product still misses (below).

The replica generator (``hoh_pss_gen``) registers the post-FFT element beat at
its input, ahead of the tap scaling, because the beat reaches it through nets
of 74 and 83 loads. It missed by 24.5 ps in the receiver and meets by 1,084.8
ps alone, but the tap scaling behind the new register still misses in the
whole design (below).

The channel store of the receiver drove the read enables of 26 macros from one
net, which took 4.2 ns and missed by 3,958.3 ps. It now has one RAM per cell
with registered requests per bank. Each symbol buffer of the equalizer has its
own RAM with its own enable and address registers, which took the equalizer
from -294.4 ps to +845.1 ps alone (``make synth-unit UNIT=hoh_equalizer
SYNTH_EFFORT=medium``).

The first-path fraction of the channel estimator has a module of its own with
the bias correction over six register stages. The snapshot read address is
registered ahead of the store macros, and the tracking loop writes a loop load
to its state memory and command queue from registers, one cycle after the
load is taken. Alone, the channel estimator meets the clock by 212.3 ps and
the tracking loop by 1,234.0 ps.

Paths still failing
-------------------

The paths below miss the clock in the run above. Every one is a single stage
that holds more logic than a cycle at the whole-design wire loads, and each
needs a register stage or a split in the RTL. The estimate of the placed
design meets the clock in the scanner and misses it by 37 ps in the receiver,
so layout's buffering would close some of them, but none is waived.

.. list-table:: Worst failing path of each unit, ``make -k synth SYNTH_EFFORT=medium``
   :header-rows: 1
   :widths: 16 10 10 64

   * - Unit
     - Scanner (ps)
     - Receiver (ps)
     - Path
   * - ``hoh_chan_est``
     - -227.2
     - -238.4
     - First-path interpolation, from the bandwidth register of the path
       finder to the table entry of the fraction (scanner, 73 cells) or of the
       interpolation (receiver, 79 cells), through the table index
   * - ``hoh_equalizer``
     -
     - -200.2
     - 2x2 solver, from the noise diagonal to the direct term, 53 cells
   * - ``hoh_cell_ctrl``
     - -129.2
     - -135.6
     - Cell load, from the registered frequency split to the registered
       15 MHz product, a 48-bit constant product in one stage (47 cells)
   * - ``hoh_pss_gen``
     - -72.3
     - -95.4
     - From the registered beat exponent through the tap scaling to the
       replica write data, 48 cells
   * - ``hoh_track_loop``
     - -34.2
     - -18.7
     - From the loop's step register to its state register, 42 cells
   * - ``hoh_window_sched``
     - -28.4
     - +98.0
     - From the EDF tree winner through the start decision, which other
       units answer in the same cycle with an enqueue, to the old-window mark
       of the place that the enqueue fills (44 cells)
   * - ``hoh_sss_detect``
     - +17.0
     - -17.8
     - A 16 x 16 product of the SSS products stage, 41 cells

A second run of ``make -k synth SYNTH_EFFORT=medium`` came after the SSS
products were registered as two byte partial products each, in the way of the
CP correlator's pair products, and after two further changes to the channel
estimator. The tracking loop did not change between the runs. In it the scanner misses by 181.1 ps in three
units (channel estimator -181.1 ps, cell control -109.2 ps, replica generator
-39.7 ps) and the receiver by 88.9 ps in three (channel estimator -88.9 ps,
cell control -83.7 ps, equalizer -62.6 ps). The SSS detector (+114.6 and
+105.4 ps), the scheduler (+58.6 and +121.1 ps), the tracking loop, the FFT and
the CP correlator meet the clock in both builds. The tables above are those of
the first run.

What was not run
----------------

These figures come from synthesis alone, with the wire and clock-tree
estimates of the synthesis tool. No layout was run, so there is no routed
timing. Hold was not checked at the fast corner or anywhere else, because
synthesis times setup only. No equivalence check of the netlist against the
RTL and no gate-level simulation of the netlist were run. The reset tree and
its recovery timing are not covered.

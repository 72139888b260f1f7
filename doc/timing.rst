Timing
======

Each shipped build is synthesized and timed as one design at the slow ASAP7
corner (RVT cells, slow NLDM libraries, RAM macros from their own Liberty
files) against the 2,959 ps clock of 337.92 MHz. ``make synth`` runs every
shipped build from its file list (``rtl/hoh_scanner.f`` for
``hoh_scanner_top``, ``rtl/hoh_receiver.f`` for ``hoh_receiver_top``) and
fails if the worst setup slack is negative. ``make -k synth`` gets both
results while a build misses the clock. The hierarchy is kept for the figures
by unit, but logic is optimized across unit borders before the cells are
grouped, so the figures by unit add up to the whole.

Every unit is also synthesized alone, with the same constraints, for a clock a
tenth shorter than the real one (2,659 ps). ``make synth-unit`` runs all units
one after another and prints one line a unit, and ``make synth-unit
UNIT=<module>`` runs one unit at the real clock. A unit alone has a small die
and short estimated wires, so it meets the clock far more easily than inside
a whole build. The shorter clock leaves room for the longer wires of a whole
build, and a path with less than 300 ps of slack at 2,959 ps alone is split
in the RTL.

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
     - 2,959 ps (2,659 ps for the units alone)
   * - Input delay, every input but ``clk`` (``rst_n`` included)
     - a quarter period maximum (739.75 ps), 20 ps minimum
   * - Output delay, every output
     - a quarter period maximum, 20 ps minimum
   * - Slew limit on the design
     - 320 ps, the library's own limit
   * - Exception
     - recovery at the asynchronous reset pins is not timed

A path from a port to a port has half the period left. A run can set the Tcl
variable ``clock_period`` before the constraints are read, and the port delays
scale with it. The recovery checks at the asynchronous reset pins are cut
because the reset net is not buffered before placement, so its timing means
nothing until the reset tree is built. The reset synchronizer's data pins and
every other data pin stay timed. The slew limit makes synthesis buffer wide
nets itself instead of leaving them to layout, so most nets are timed as they
will be driven. Nets to many register data pins or macro pins are still left
to layout, and their delay in the static report is that of an unbuffered net.

Slack is read from the static timing report of the synthesized netlist, with
ideal clocks and wire loads estimated from fan-out and die area. Synthesis
also gives its own estimate of the placed design, which includes a clock tree
and the buffers that layout will add. Both are quoted below.

Results
-------

All figures come from medium effort (``SYNTH_EFFORT=medium``) with four
threads. The default effort ``high`` builds at medium effort as well and keeps
the better netlist, in several times the run time, and was not run. A whole
build takes about 20 minutes, and the run over every unit about as long.
Synthesis gives the same netlist for the same inputs and options, so two runs
differ only where the RTL differs. A change in one unit still moves paths in
other units by up to a few hundred picoseconds, because it changes the die
area from which every wire is estimated.

The tables give each unit's worst setup slack at its own endpoints (register
and macro inputs, and the output ports for the top), its cells and area, its
RAM macros and the bits they hold. A unit with several copies is counted once
with all its copies. Cells and area include the macros. Register arrays that
synthesis builds from flip-flops count as cells, not as memory bits. The own
logic of the core, its wrappers and the carrier wrapper ends at other units,
so it has no endpoints of its own.

Units alone
~~~~~~~~~~~

The table comes from the run over every unit at the start of this round of
changes. Three units missed 2,659 ps alone: the channel estimator by 77.1 ps
(the band mask of its CIR staging reader), the CP correlator by 48.4 ps (the
prefix bias product) and the FFT by 24.9 ps (a partial product of the radix-3
multiplier). No other unit had less than 300 ps of slack at 2,959 ps alone.
The figures of the SSS detector, the window reader and the window scheduler
include their changes below. After the changes below, the same run over these
three units and the equalizer gives the channel estimator +773.0 ps at 2,659 ps and +998.0 ps at
2,959 ps, and the FFT +67.8 ps and +367.8 ps. The CP correlator misses
2,659 ps by 138.8 ps (+161.2 ps at 2,959 ps), because the join of the bias
partials now falls in the compare state ahead of the margin add. The
equalizer gives +570.6 ps and +870.6 ps after its changes.

.. list-table:: Units alone, ``make synth-unit SYNTH_EFFORT=medium``
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Unit
     - Slack at 2,659 ps (ps)
     - Slack at 2,959 ps (ps)
     - Cells
     - Area (um2)
   * - ``hoh_capture_ram``
     - +1,667.1
     - +1,892.1
     - 1,679
     - 13,640
   * - ``hoh_cell_ctrl``
     - +660.5
     - +810.5
     - 90,783
     - 15,094
   * - ``hoh_chan_est``
     - -77.1
     - +222.9
     - 177,646
     - 97,210
   * - ``hoh_cp_corr``
     - -48.4
     - +251.6
     - 74,873
     - 31,736
   * - ``hoh_equalizer``
     - +582.8
     - +882.8
     - 123,359
     - 64,545
   * - ``hoh_fft``
     - -24.9
     - +275.1
     - 119,458
     - 37,358
   * - ``hoh_fft_in_mux``
     - +1,787.1
     - +2,012.1
     - 573
     - 111
   * - ``hoh_ingress``
     - +1,257.9
     - +1,407.9
     - 1,394
     - 204
   * - ``hoh_post_fft``
     - +1,566.2
     - +1,791.2
     - 46,093
     - 6,248
   * - ``hoh_pss_gen``
     - +299.8
     - +599.8
     - 62,086
     - 9,024
   * - ``hoh_pss_search``
     - +1,215.5
     - +1,440.5
     - 96,988
     - 39,879
   * - ``hoh_regs``
     - +1,145.6
     - +1,295.6
     - 25,048
     - 3,910
   * - ``hoh_report_dma``
     - +1,118.4
     - +1,268.4
     - 12,369
     - 2,951
   * - ``hoh_reset_sync``
     - +1,902.1
     - +2,127.1
     - 5
     - 1
   * - ``hoh_search_decim``
     - +1,264.0
     - +1,489.0
     - 24,775
     - 3,789
   * - ``hoh_sss_detect``
     - +947.0
     - +1,172.0
     - 223,553
     - 32,218
   * - ``hoh_sync_2ff``
     - +1,902.1
     - +2,127.1
     - 5
     - 1
   * - ``hoh_timebase``
     - +1,291.2
     - +1,441.2
     - 1,570
     - 243
   * - ``hoh_track_loop``
     - +1,132.0
     - +1,282.0
     - 20,149
     - 3,533
   * - ``hoh_window_reader``
     - +1,510.4
     - +1,735.4
     - 31,680
     - 4,578
   * - ``hoh_window_sched``
     - +728.5
     - +878.5
     - 100,538
     - 16,119

Scanner
~~~~~~~

The whole scanner misses the clock. Its worst setup slack in the static timing
report is -99.9 ps and its total negative slack -392 ps, at 8 endpoints.
Synthesis' own estimate of the placed design meets the clock with 248 ps to
spare. The design has 1,070,284 cells, 247,369 of them registers, on an area
of 387,937 um2, with 567 RAM macros holding 5,639,488 bits.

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
     - +1,813.5
     - 5,286
     - 54,432
     - 16
     - 1,277,952
   * - ``hoh_cell_ctrl``
     - -99.9
     - 80,554
     - 14,201
     - 0
     - 0
   * - ``hoh_chan_est``
     - +98.8
     - 165,738
     - 96,731
     - 240
     - 1,966,080
   * - ``hoh_core_carrier`` (its own logic) x 2
     - not timed
     - 4,920
     - 304
     - 0
     - 0
   * - ``hoh_core_control`` (its own logic)
     - not timed
     - 2,201
     - 201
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
     - 202
     - 10
     - 0
     - 0
   * - ``hoh_cp_corr``
     - +84.9
     - 75,763
     - 31,789
     - 60
     - 491,520
   * - ``hoh_fft``
     - +165.1
     - 109,862
     - 36,523
     - 74
     - 589,824
   * - ``hoh_fft_in_mux``
     - +2,600.7
     - 573
     - 112
     - 0
     - 0
   * - ``hoh_ingress`` x 4
     - +618.8
     - 3,442
     - 615
     - 0
     - 0
   * - ``hoh_ofdmrx_core`` (its own logic)
     - not timed
     - 5,099
     - 541
     - 0
     - 0
   * - ``hoh_post_fft``
     - +445.8
     - 31,993
     - 5,250
     - 0
     - 0
   * - ``hoh_pss_gen``
     - +1,300.5
     - 25,606
     - 3,815
     - 0
     - 0
   * - ``hoh_pss_search`` x 2
     - +356.8
     - 141,430
     - 74,014
     - 150
     - 1,228,800
   * - ``hoh_regs``
     - +202.3
     - 20,213
     - 3,358
     - 0
     - 0
   * - ``hoh_report_dma``
     - +823.7
     - 11,058
     - 2,768
     - 12
     - 17,664
   * - ``hoh_reset_sync``
     - +2,816.7
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_scanner_top`` (ports and top level)
     - +1,271.7
     - 693
     - 84
     - 0
     - 0
   * - ``hoh_search_decim`` x 4
     - +194.8
     - 62,222
     - 11,907
     - 0
     - 0
   * - ``hoh_sss_detect``
     - +63.8
     - 191,544
     - 29,208
     - 6
     - 49,152
   * - ``hoh_sync_2ff`` (PPS)
     - +2,189.3
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_timebase`` x 2
     - +1,680.5
     - 2,318
     - 424
     - 0
     - 0
   * - ``hoh_track_loop``
     - +148.9
     - 16,193
     - 3,131
     - 7
     - 10,304
   * - ``hoh_window_reader``
     - +281.4
     - 22,597
     - 3,655
     - 0
     - 0
   * - ``hoh_window_sched``
     - +56.9
     - 90,720
     - 14,860
     - 2
     - 8,192

Receiver
~~~~~~~~

The whole receiver misses the clock. Its worst setup slack in the static
timing report is -86.2 ps and its total negative slack -86 ps, at one endpoint.
Synthesis' own estimate of the placed design meets the clock with 71 ps to
spare. The design has 924,132 cells, 209,876 of them registers, on an area of
318,000 um2, with 519 RAM macros holding 4,719,872 bits.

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
     - +2,121.1
     - 2,612
     - 27,215
     - 8
     - 638,976
   * - ``hoh_cell_ctrl``
     - +246.7
     - 32,457
     - 5,998
     - 0
     - 0
   * - ``hoh_chan_est``
     - +107.6
     - 123,503
     - 50,153
     - 108
     - 884,736
   * - ``hoh_core_carrier`` (its own logic)
     - not timed
     - 208
     - 14
     - 0
     - 0
   * - ``hoh_core_control`` (its own logic)
     - not timed
     - 967
     - 99
     - 0
     - 0
   * - ``hoh_core_measure`` (its own logic)
     - not timed
     - 98
     - 6
     - 0
     - 0
   * - ``hoh_core_windows`` (its own logic)
     - not timed
     - 339
     - 15
     - 0
     - 0
   * - ``hoh_cp_corr``
     - +115.4
     - 70,569
     - 31,664
     - 60
     - 491,520
   * - ``hoh_equalizer``
     - -86.2
     - 104,100
     - 63,350
     - 174
     - 1,425,408
   * - ``hoh_fft``
     - +351.4
     - 111,025
     - 36,634
     - 74
     - 589,824
   * - ``hoh_fft_in_mux``
     - +2,554.9
     - 572
     - 113
     - 0
     - 0
   * - ``hoh_ingress`` x 2
     - +1,244.6
     - 1,993
     - 329
     - 0
     - 0
   * - ``hoh_ofdmrx_core`` (its own logic)
     - not timed
     - 4,383
     - 414
     - 0
     - 0
   * - ``hoh_post_fft``
     - +377.6
     - 32,164
     - 5,293
     - 0
     - 0
   * - ``hoh_pss_gen``
     - +1,244.0
     - 22,816
     - 3,420
     - 0
     - 0
   * - ``hoh_pss_search``
     - +316.9
     - 71,566
     - 37,096
     - 75
     - 614,400
   * - ``hoh_receiver_top`` (ports and top level)
     - +1,281.0
     - 717
     - 71
     - 0
     - 0
   * - ``hoh_regs``
     - +403.1
     - 9,657
     - 1,640
     - 0
     - 0
   * - ``hoh_report_dma``
     - +553.6
     - 10,900
     - 2,764
     - 12
     - 17,664
   * - ``hoh_reset_sync``
     - +2,816.7
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_search_decim`` x 2
     - +40.8
     - 31,873
     - 5,965
     - 0
     - 0
   * - ``hoh_sss_detect``
     - +129.0
     - 191,850
     - 29,232
     - 6
     - 49,152
   * - ``hoh_sync_2ff`` (PPS)
     - +2,189.3
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_timebase``
     - +1,396.1
     - 1,206
     - 216
     - 0
     - 0
   * - ``hoh_track_loop``
     - +340.3
     - 14,775
     - 2,428
     - 0
     - 0
   * - ``hoh_window_reader``
     - +254.2
     - 22,024
     - 3,594
     - 0
     - 0
   * - ``hoh_window_sched``
     - +47.9
     - 61,752
     - 10,274
     - 2
     - 8,192

Unit outputs
------------

A unit's outputs to another unit are to leave a register, or a small
multiplexer of registers, so that a path that meets in the unit alone is not
lengthened by logic in the unit that reads it. The run over every unit lists
each output that arrives 300 ps or more after the clock edge in the unit
alone. Such an output is registered, or given here as an exception with its
reason.

The listing was added to the run over every unit after the run in the table
above, and the run has not been repeated since, so the unit outputs have not
been checked against this rule and no exception is listed yet.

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
to 24 multipliers, and registers each element product as the partials of its
second operand's two bytes, joined in the next stage. Every product of the
solve is registered as the four products of the halves of both operands,
joined into the partials of the second operand's upper and lower half in the
next stage. The terms of each determinant and numerator are added as upper
and lower partial sums, and the two are joined in the stage after. The Newton
step of the reciprocal multiplies the seed by the upper and lower bits of the
correction in one stage and adds them in the next, and the dB conversions
are held a cycle to stay in step with it. The output code takes the shift by
the exponent less one in one stage and the increment, halving and limit in
the next. The solver's results are bit-exact, and nothing downstream depends
on its latency.

The slot hand-over of the channel estimator chose the completed or stale
context from the cell table's generations, read that context through a select
over all 64 contexts and added its two symbols' aligned frequency sums, all in
the cycle that wrote the slot output. The choice now has a register of its
own, the context is read and its sums aligned in the next cycle, and the add
is made as the slot is written, two cycles later than before. A context that
an event writes is left out of that cycle's choice, and an event for the
chosen context waits until the context has been read.

The slot bookkeeping reads an event's context sums when the event is chosen,
aligns them to the larger exponent in the next stage and adds them in the
third. Only one event of a context is in flight, so each event reads the sums
that the one before it wrote.

The frequency angle of the channel estimator uses a CORDIC whose
micro-rotations have two stages each, the lower half of the 33-bit adds with
its carry and then the upper half. Synthesis builds these adds as
ripple-carry chains behind the direction select, which missed the clock by
127.0 ps in the whole scanner even with both directions formed side by side,
because synthesis merged the two adds again. The angle takes 26 cycles
longer. The other CORDICs keep one stage a micro-rotation.

The first-path search makes every compare of its two lanes side by side from
the registers, and each lane only picks its result, so the second lane's
compare with the centre no longer waits for the first lane's choice. The
staging reader of the CIR jobs takes its band mask from limits registered at
the job start, so a beat's mask is two compares behind the read-address
register, which fans out to every staging bank.

The window reader's rotator registers the start-phase products as partials of
the two bytes of the window's first index, and the next stage adds the six
partials. The SSS products stage selects each position's total shift a stage
ahead of the scaling. The CP correlator registers its prefix bias product as
the partials of the bias code's two bytes. The FFT multiplier splits the
twiddle into halves as well as the data, so each of the six partials of a
product is near 8 x 9 bits.

The equalizer's reciprocal looks up its seed in the normalization stage,
which frees a stage for the output product, now registered as the partials of
the reciprocal's upper and lower nine bits. A pilot's power is registered
before it is accumulated. The sum of both antennas' pilot power takes its
order and shift from the pilot buffer's exponents in one stage, aligns the
powers in the next and adds them in the third, so the power of a reference
symbol is ready two cycles later. The reader's time interpolation registers
the products of the weight's two bytes, joins and rounds them in the next
stage and adds them to the earlier channel value in the third. The reader
forms the noise term of a symbol in five set-up states instead of three: the
shift and the row of eight neighbouring entries of the exp2 table are
registered in one state, the entry is picked from the row in the next and the
mantissa shifted in the last, so each symbol's walk starts two cycles later.

The scheduler no longer adds a window that enters the queue to the cells that
a loop command waits for, because an old window comes from the generator's
pipeline or the hold register, whose cells are counted already. The enqueue
choice therefore no longer reaches the command's mark of old places. The old
flag of the entering job is chosen from marks looked up for each source side
by side.

Margins
-------

The last scanner run misses the clock by 99.9 ps, in the cell control, a
unit that no change of this round touched: the cell table's operation
register (-99.9 ps, four endpoints) and the confirmation sequencer's phase
(-13.4 ps, four endpoints). The run before it met the clock with +18.1 ps
(the channel estimator's moments product), and the only change to the
scanner between the two was the first-path search's side-by-side compares.
In that run the cell control met the clock by +170.4 ps. Both runs are
``make synth-build-scanner SYNTH_EFFORT=medium``. A path that meets by less
than about 100 ps in one run can fail in the next after a change elsewhere,
so the cell table's operation register and the confirmation sequencer's
phase need a register stage or a split, as do the other paths of the last
run that met by less than 150 ps: the window scheduler's old marks (+56.9
ps), the SSS detector's PSS check (+63.8 ps), the CP correlator's prefix
margin (+84.9 ps), the channel estimator's statistics (+98.8 ps) and the
tracking loop (+148.9 ps).

In the last receiver run the only failing endpoint is the equalizer reader's
noise term (-86.2 ps), where synthesis built the 256-entry exp2 table as a
chain of more than fifty gates. The table has since been read as a row of
eight neighbouring entries, with the entry picked in the next set-up state,
and that change has not been timed in a whole-design run. The best receiver
run (-62.9 ps) came before the noise term's shift had a state of its own, and
failed only at that shift. Both runs are ``make synth-build-receiver
SYNTH_EFFORT=medium``. The next smallest slacks of the last run are in the
search decimator (+40.8 ps, a halfband product), the window scheduler (+47.9
ps, the job generator's ramp), the channel estimator (+107.6 ps), the CP
correlator (+115.4 ps) and the SSS detector (+129.0 ps).

Layout
------

The layout is run unit by unit, because each build has about a million cells,
far past what one layout of the whole design can take. ``make pnr`` lays out
the units of ``PNR_UNITS`` one after another, largest first: the channel
estimator, the SSS detector, the search, the FFT, the CP correlator, the
window scheduler, the cell control and the equalizer. ``make pnr-unit
UNIT=<module>`` lays out one unit. Every unit is synthesized alone at 2,959 ps
and taken through floorplan, placement, clock tree, routing and the final
reports of the ASAP7 flow from one configuration (``syn/config.mk``, with the
unit as ``UNIT``) and the constraints above. A unit alone takes its default
parameters, which are the scanner's sizes (two carriers, eight cells each),
so the receiver's smaller copies of the shared units are not laid out apart.

Every array over 4,096 bits is a RAM macro behind the RAM wrappers, so the
configuration reads the macros from the unit's netlist and gives their LEF and
Liberty views to the flow. The macros have one Liberty view, which serves both
corners. The flow works at the slow corner (``WC``), and setup and hold are
then read at both the slow and the fast corner (``BC``) from the routed layout
with its extracted parasitics. The routed netlist is proved equal to the
unit's RTL, with the macros compared at their pins. The proof takes the
registers free of each other rather than paired by name, and shows that every
start state of the netlist acts as some start state of the RTL. Where the RTL
leaves a value unknown, the netlist may give any value there. The inner stages
of the unit's synthesis guide the proof and are not trusted by it.

Macro placement
~~~~~~~~~~~~~~~

Every macro pin of the ASAP7 RAM views lies on M4 along the macro's left edge,
under an obstruction that covers the whole macro on M1 to M4. The macros are therefore placed by the
layout's own script (``syn/macro_place.tcl``) rather than by the macro placer.
The script stacks the macros in name order into columns as tall as the core
and spreads the columns evenly across it, so that each pin edge faces a channel
of standard cells of equal width. Every macro keeps orientation R0, because a
mirror in y would put its pins half a track off the M4 grid, and each origin is
raised to the next track of the macro's lowest pin. The rows stay 4 um clear of
every macro for the pin escapes. The script stops the floorplan if a channel
would be narrower than 10 um.

Results
~~~~~~~

A unit passes when every net is routed, the router reports no DRC violation,
no setup or hold slack is negative at either corner and the netlist is proved
equal. ``make pnr`` prints one table over all units and fails if any unit
fails or any report is missing or cannot be read. ``make pnr-table`` prints the
table again from the last runs, with the RTL commit that each netlist was
synthesized from and the last stage that each run reached.

.. list-table:: ``make pnr-unit``, slack in ps at 2,959 ps
   :header-rows: 1

   * - Unit
     - RTL
     - Cells
     - Area (um2)
     - Macros
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Equivalence
   * - ``hoh_irq``
     - not recorded
     - 232
     - 23.4
     - 0
     - 1,966.6
     - 9.2
     - 2,098.5
     - 10.8
     - 0
     - proved
   * - ``hoh_report_dma``
     - not recorded
     - 21,624
     - 3,789.6
     - 12
     - 1,103.8
     - 55.1
     - 1,306.9
     - 1.3
     - 0
     - proved
   * - ``hoh_cp_corr``
     - f2cbed4
     - 158,120
     - 47,870.7
     - 84
     - 491.2
     - 58.5
     - 1,576.9
     - 14.2
     - 0
     - proved
   * - ``hoh_window_sched``
     - f2cbed4
     - 124,858
     - 17,986.0
     - 2
     - 631.5
     - 44.2
     - 1,074.1
     - 13.8
     - 0
     - proved
   * - ``hoh_cell_ctrl``
     - f2cbed4
     - 150,947
     - 20,803.1
     - 0
     - 294.0
     - 48.5
     - 903.0
     - 16.7
     - 0
     - proved

Cells are standard cells without fill (tap, tie, buffer and clock-tree cells
included), area includes the macros, and every net of the units above is
routed. The report DMA holds its record queue in twelve ``fakeregfile_32x46``
macros and was laid out with the macro placer, before the column placement.
The CP correlator (72 ``fakeram7_256x32`` and 12 ``fakeregfile_128x64``) is
placed in 12 columns with channels of 18.2 um in a core of 113,779 um2. Its
netlist misses the clock by 79.7 ps in synthesis (``make synth-unit
UNIT=hoh_cp_corr``, at the energy register of each of the three CP averages),
and the routed layout, after its own repair, meets it by 491.2 ps. Its proof
took about four minutes with the stages of synthesis as guides, and ran out of
its 30 minutes with four compare points open without them. With the macro
placer instead of the columns the router had left 1,018 violations on M4 at
the macros' pin edges, and 817 with a 5 um halo.

The window scheduler was laid out before the ports were allowed on every track
of the die edge. The window scheduler and the cell control were proved without
the stages of synthesis, in about 14 and 5 minutes. The cell control has about
8,800 ports, which need every track. After its clock tree the cell control
missed hold by 250 ps at 1,114 endpoints. The worst path runs straight from an
input port to a register of the peak list (``search_ctrl_peaks_i``), whose
minimum input delay of 20 ps is measured against the ideal clock at the port
while the register sees the clock after its tree. The hold repair after global
routing inserted 9,066 buffers (4.3 % of the area) and met hold.

The equalizer (``make pnr-unit UNIT=hoh_equalizer``, RTL of f2cbed4) does not
route. Its 174 ``fakeregfile_128x64`` macros, whose 210 pins lie 0.144 um apart
along one edge, stand in 15 columns with channels of 18.2 um. After global
routing it met setup by 54.7 ps and hold by 0.04 ps at the slow corner with
234,066 cells, but the router stopped with 4,425 violations, mostly cut
spacing on V4 and V5 and end-of-line rules on M4 and M5, and left nets
unrouted. The router names the wires over the macros as the cause. Wider
channels or fewer supply straps over the macros have not been tried. The FFT
(``make pnr-unit UNIT=hoh_fft``, RTL of f2cbed4, 70 ``fakeregfile_128x64`` and 4
``fakeregfile_64x64`` in 9 columns with channels of 23.5 um) met setup by
1,061.6 ps and hold by 10.7 ps after global routing with 166,227 cells, and
the router stopped with 6,487 violations, mostly spacing faults and shorts on
M4 at the macros' pin edges.

What was not run
----------------

The figures by build and by unit above come from synthesis alone, with the
wire and clock-tree estimates of the synthesis tool. Routed timing, hold at
both corners and the equivalence proof were run only on the units of the
layout table. The SSS detector, the search and the channel estimator have
not been laid out, and the equalizer and the FFT do not route.
No gate-level simulation of a synthesized netlist was run, neither the
top-level test nor the run from unknown values through reset. The reset tree
and its recovery timing are not covered.

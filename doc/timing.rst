Timing
======

The scanner is synthesized and timed as one design at the slow ASAP7 corner
(RVT cells, slow NLDM libraries, RAM macros from their own Liberty files)
against the 2,959 ps clock of 337.92 MHz. ``make synth`` runs every shipped
build from its file list (``rtl/hoh_scanner.f`` for ``hoh_scanner_top``) and
fails if the worst setup slack is negative. ``make synth-unit UNIT=<module>``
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

The figures below come from ``make synth SYNTH_EFFORT=medium``, which took
about 35 minutes with four threads on a shared machine. The default effort
``high`` builds at medium effort as well and keeps the better netlist, in
several times the run time, and was not run on the whole scanner. The run
includes the frame-base and hypothesis-metric changes described below.

The whole scanner misses the clock. Its worst setup slack in the static timing
report is -417.7 ps and its total negative slack -375,528 ps, in seven units.
Synthesis' own estimate of the placed design misses by 236 ps, on the
first-path interpolation of the channel estimator. The design has 1,000,993
cells, 228,955 of them registers, on an area of 450,378 um2. Of that, 786 RAM
macros holding 7,440,256 bits take 293,045 um2.

The table gives each unit's worst setup slack at its own endpoints (register
and macro inputs, and the output ports for the top), its cells and area, its
RAM macros and the bits they hold. A unit with several copies is counted once
with all its copies. Cells and area include the macros. Register arrays that
synthesis builds from flip-flops count as cells, not as memory bits. The own
logic of the core and of the carrier wrapper ends at other units, so it has no
endpoints of its own.

.. list-table:: Whole scanner by unit, ``make synth``
   :header-rows: 1
   :widths: 34 12 11 11 9 13

   * - Unit
     - Slack (ps)
     - Cells
     - Area (um2)
     - Macros
     - Memory bits
   * - ``hoh_scanner_top`` (ports and top level)
     - +1,249.1
     - 710
     - 87
     - 0
     - 0
   * - ``hoh_capture_ram`` x 4
     - +1,916.3
     - 5,314
     - 54,431
     - 16
     - 1,277,952
   * - ``hoh_cell_ctrl``
     - -141.6
     - 76,363
     - 13,545
     - 0
     - 0
   * - ``hoh_chan_est``
     - -278.7
     - 141,897
     - 88,946
     - 228
     - 1,867,776
   * - ``hoh_core_carrier`` (its own logic) x 2
     - not timed
     - 4,916
     - 306
     - 0
     - 0
   * - ``hoh_cp_corr``
     - -128.0
     - 77,163
     - 97,885
     - 252
     - 2,064,384
   * - ``hoh_fft``
     - -417.7
     - 101,847
     - 46,224
     - 114
     - 917,504
   * - ``hoh_fft_in_mux``
     - +2,512.6
     - 573
     - 112
     - 0
     - 0
   * - ``hoh_ingress`` x 4
     - +675.8
     - 3,472
     - 616
     - 0
     - 0
   * - ``hoh_ofdmrx_core`` (its own logic)
     - not timed
     - 8,481
     - 868
     - 0
     - 0
   * - ``hoh_post_fft``
     - +409.3
     - 31,891
     - 5,258
     - 0
     - 0
   * - ``hoh_pss_gen``
     - +193.4
     - 25,229
     - 3,748
     - 0
     - 0
   * - ``hoh_pss_search`` x 2
     - +309.0
     - 141,072
     - 73,976
     - 150
     - 1,228,800
   * - ``hoh_regs``
     - +269.5
     - 19,752
     - 3,324
     - 0
     - 0
   * - ``hoh_report_dma``
     - +465.5
     - 9,598
     - 2,496
     - 12
     - 17,664
   * - ``hoh_reset_sync``
     - +2,816.7
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_search_decim`` x 4
     - +86.8
     - 62,230
     - 11,912
     - 0
     - 0
   * - ``hoh_sss_detect``
     - -136.8
     - 173,403
     - 27,002
     - 6
     - 49,152
   * - ``hoh_sync_2ff`` (PPS)
     - +2,189.3
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_timebase`` x 2
     - +1,650.9
     - 2,334
     - 425
     - 0
     - 0
   * - ``hoh_track_loop``
     - -170.2
     - 15,025
     - 2,833
     - 6
     - 8,832
   * - ``hoh_window_reader``
     - +145.0
     - 22,277
     - 3,608
     - 0
     - 0
   * - ``hoh_window_sched``
     - -110.7
     - 77,440
     - 12,773
     - 2
     - 8,192

The channel estimator had not been synthesized before. Alone at the default
effort, before the slew limit was added to the constraints, it met the clock
with +65.2 ps of worst setup slack, at the hold register of a snapshot bank,
with 160,490 cells (30,263 registers) on 91,147 um2. With the slew limit at
medium effort (``make synth-unit UNIT=hoh_chan_est SYNTH_EFFORT=medium``) it
misses by 61.8 ps at a hold register of the same bank, behind a net of 11
loads that takes 1.4 ns, with 158,554 cells on 90,818 um2. It
has 228 RAM macros holding 1,867,776 bits.

Receiver
~~~~~~~~

The receiver (``hoh_receiver_top``) was synthesized in the same run of
``make synth SYNTH_EFFORT=medium``. It has 855,280 cells, 189,678 of them
registers, on 380,788 um2, with 742 RAM macros holding 6,546,688 bits on
249,002 um2. Synthesis' estimate of the placed design misses the clock by
43 ps. The static timing report gives a worst setup slack of -4,020.4 ps and a
total negative slack of -722,886 ps, in eight units.

.. list-table:: Receiver units that miss the clock, ``make synth SYNTH_EFFORT=medium``
   :header-rows: 1
   :widths: 30 14 56

   * - Unit
     - Slack (ps)
     - Worst endpoint
   * - ``hoh_chan_est``
     - -4,020.4
     - read enable of a channel-store macro, behind one unbuffered net of 26
       macro pins that takes 4.2 ns
   * - ``hoh_fft``
     - -705.8
     - read enable of a reorder main-bank macro
   * - ``hoh_equalizer``
     - -459.7
     - read enable of a symbol-buffer macro
   * - ``hoh_window_sched``
     - -333.9
     - EDF queue winner read register
   * - ``hoh_sss_detect``
     - -238.9
     - chosen shift of the PSS check
   * - ``hoh_cell_ctrl``
     - -163.4
     - confirmation sequencer word
   * - ``hoh_cp_corr``
     - -128.0
     - accumulator macro address
   * - ``hoh_track_loop``
     - -120.2
     - loop state register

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

Paths still failing
-------------------

In the whole design the wire loads grow with the die, and some paths cross
from one unit to another. The failing paths are of two kinds. In the
FFT and the CP correlator a net that synthesis leaves unbuffered drives many
macro pins, and the buffers that layout adds would remove most of the delay.
The others hold more logic than one cycle at the whole-design wire loads, and
need a register stage in the RTL.

.. list-table:: Worst failing path of each unit, ``make synth SYNTH_EFFORT=medium``
   :header-rows: 1
   :widths: 18 10 72

   * - Unit
     - Slack (ps)
     - Path
   * - ``hoh_fft``
     - -417.7
     - Reorder read row, through an inverter driving 40 loads and an adder
       whose sum drives 66, to the read enable of a main-bank macro
   * - ``hoh_chan_est``
     - -278.7
     - First-path interpolation, from the left tap to the path timing, 61
       cells deep
   * - ``hoh_track_loop``
     - -170.2
     - Cell table load request, through core logic with a 41-load net, to
       the write data of the loop state memory
   * - ``hoh_cell_ctrl``
     - -141.6
     - Confirmation sequencer, from its phase register to the effective index
       of a window, 57 cells deep
   * - ``hoh_sss_detect``
     - -136.8
     - PSS exponent register to the chosen shift of the PSS check
   * - ``hoh_cp_corr``
     - -128.0
     - Pipeline valid flag, through the bank select, to a macro address net
       with 60 pins
   * - ``hoh_window_sched``
     - -110.7
     - EDF queue slot keys to the first level of the comparator tree, two
       compares of 32-bit deadlines in one stage

The PSS searcher's hypothesis metric missed by 153.0 ps in the run before the
hypothesis-metric change and now meets the clock with +309.0 ps.

What was not run
----------------

These figures come from synthesis alone, with the wire and clock-tree
estimates of the synthesis tool. No layout was run, so there is no routed
timing. Hold was not checked at the fast corner or anywhere else, because
synthesis times setup only. No equivalence check of the netlist against the
RTL and no gate-level simulation of the netlist were run. The reset tree and
its recovery timing are not covered.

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

All figures come from medium effort (``SYNTH_EFFORT=medium``) with one thread
a run, which gives the same netlist as four. The default effort ``high``
builds at medium effort as well and keeps the better netlist, in several times
the run time, and was not run. A whole build takes about 15 to 20 minutes, and
the run over every unit about as long.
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

The table comes from the run over every unit on the RTL of this document but
for the ridge test of the cell control's peak walk, with the cell control, the
channel estimator and the equalizer synthesized once more after their own last
changes. Every unit meets 2,659 ps alone. The least slack is in the
CP correlator (+153.7 ps, a cross sum of its sliding window) and the FFT
(+156.1 ps, a read enable of the reorder buffer's macros), and no unit has less
than 300 ps of slack at 2,959 ps alone.
The search decimator's row includes its band stage, from ``make synth-unit
UNIT=hoh_search_decim`` at both periods after it was added.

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
     - +1,022.5
     - +1,172.5
     - 103,393
     - 16,904
   * - ``hoh_chan_est``
     - +902.3
     - +1,116.2
     - 191,636
     - 99,396
   * - ``hoh_cp_corr``
     - +153.7
     - +453.7
     - 102,549
     - 45,304
   * - ``hoh_equalizer``
     - +643.4
     - +943.4
     - 146,048
     - 67,601
   * - ``hoh_fft``
     - +156.1
     - +456.1
     - 125,880
     - 38,321
   * - ``hoh_fft_in_mux``
     - +1,785.7
     - +2,010.7
     - 592
     - 114
   * - ``hoh_ingress``
     - +1,257.9
     - +1,407.9
     - 1,394
     - 204
   * - ``hoh_post_fft``
     - +1,542.5
     - +1,767.5
     - 47,996
     - 6,441
   * - ``hoh_pss_gen``
     - +458.9
     - +758.9
     - 62,159
     - 9,036
   * - ``hoh_pss_search``
     - +1,204.6
     - +1,429.6
     - 103,076
     - 40,794
   * - ``hoh_regs``
     - +1,147.9
     - +1,297.9
     - 21,700
     - 3,372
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
     - +1,288.0
     - +1,513.0
     - 31,216
     - 4,785
   * - ``hoh_sss_detect``
     - +924.0
     - +1,149.0
     - 237,982
     - 33,798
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
     - +1,130.5
     - +1,280.5
     - 21,365
     - 3,766
   * - ``hoh_window_reader``
     - +1,369.8
     - +1,594.8
     - 32,525
     - 4,682
   * - ``hoh_window_sched``
     - +738.1
     - +931.2
     - 101,435
     - 16,290

Scanner
~~~~~~~

The whole scanner meets the clock. Its worst setup slack in the static timing
report is +59.7 ps, at a halfband product of the search decimator, and no
endpoint misses. Synthesis' own estimate of the placed design meets the clock
with 4 ps to spare. The design has 1,126,661 cells, 262,438 of them registers,
on an area of 406,302 um2, with 592 RAM macros holding 5,837,568 bits.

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
     - +1,900.3
     - 5,330
     - 54,432
     - 16
     - 1,277,952
   * - ``hoh_cell_ctrl``
     - +302.8
     - 88,621
     - 15,469
     - 0
     - 0
   * - ``hoh_chan_est``
     - +79.6
     - 171,267
     - 97,646
     - 240
     - 1,966,080
   * - ``hoh_core_carrier`` (its own logic) x 2
     - not timed
     - 4,906
     - 307
     - 0
     - 0
   * - ``hoh_core_control`` (its own logic)
     - not timed
     - 831
     - 58
     - 0
     - 0
   * - ``hoh_core_measure`` (its own logic)
     - not timed
     - 52
     - 3
     - 0
     - 0
   * - ``hoh_core_windows`` (its own logic)
     - not timed
     - 191
     - 9
     - 0
     - 0
   * - ``hoh_cp_corr``
     - +499.2
     - 101,185
     - 45,088
     - 84
     - 688,128
   * - ``hoh_fft``
     - +252.7
     - 111,130
     - 36,643
     - 74
     - 589,824
   * - ``hoh_fft_in_mux``
     - +2,563.2
     - 585
     - 115
     - 0
     - 0
   * - ``hoh_ingress`` x 4
     - +928.2
     - 3,384
     - 610
     - 0
     - 0
   * - ``hoh_ofdmrx_core`` (its own logic)
     - not timed
     - 5,240
     - 542
     - 0
     - 0
   * - ``hoh_post_fft``
     - +396.0
     - 32,021
     - 5,309
     - 0
     - 0
   * - ``hoh_pss_gen``
     - +1,179.6
     - 25,605
     - 3,826
     - 0
     - 0
   * - ``hoh_pss_search`` x 2
     - +177.8
     - 156,390
     - 76,361
     - 150
     - 1,228,800
   * - ``hoh_regs``
     - +234.5
     - 20,492
     - 3,384
     - 0
     - 0
   * - ``hoh_report_dma``
     - +606.4
     - 11,164
     - 2,754
     - 12
     - 17,664
   * - ``hoh_reset_sync``
     - +2,816.7
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_scanner_top`` (ports and top level)
     - +1,162.5
     - 692
     - 85
     - 0
     - 0
   * - ``hoh_search_decim`` x 4
     - +59.7
     - 61,564
     - 11,903
     - 0
     - 0
   * - ``hoh_sss_detect``
     - +137.4
     - 192,288
     - 29,281
     - 6
     - 49,152
   * - ``hoh_sync_2ff`` (PPS)
     - +2,189.3
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_timebase`` x 2
     - +1,436.6
     - 2,324
     - 424
     - 0
     - 0
   * - ``hoh_track_loop``
     - +147.6
     - 16,661
     - 3,341
     - 8
     - 11,776
   * - ``hoh_window_reader``
     - +200.4
     - 23,138
     - 3,728
     - 0
     - 0
   * - ``hoh_window_sched``
     - +179.2
     - 91,594
     - 14,984
     - 2
     - 8,192

Receiver
~~~~~~~~

The whole receiver meets the clock. Its worst setup slack in the static timing
report is +25.8 ps, at the loop parameters of the window scheduler, and no
endpoint misses. Synthesis' own estimate of the placed design meets the clock
with 226 ps to spare. The design has 968,690 cells, 222,640 of them registers,
on an area of 333,764 um2, with 543 RAM macros holding 4,916,480 bits.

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
     - +2,106.1
     - 2,610
     - 27,215
     - 8
     - 638,976
   * - ``hoh_cell_ctrl``
     - +264.1
     - 34,824
     - 6,372
     - 0
     - 0
   * - ``hoh_chan_est``
     - +133.1
     - 127,653
     - 50,847
     - 108
     - 884,736
   * - ``hoh_core_carrier`` (its own logic)
     - not timed
     - 166
     - 10
     - 0
     - 0
   * - ``hoh_core_control`` (its own logic)
     - not timed
     - 669
     - 57
     - 0
     - 0
   * - ``hoh_core_measure`` (its own logic)
     - not timed
     - 144
     - 8
     - 0
     - 0
   * - ``hoh_core_windows`` (its own logic)
     - not timed
     - 317
     - 14
     - 0
     - 0
   * - ``hoh_cp_corr``
     - +413.1
     - 100,977
     - 45,061
     - 84
     - 688,128
   * - ``hoh_equalizer``
     - +161.0
     - 104,189
     - 63,403
     - 174
     - 1,425,408
   * - ``hoh_fft``
     - +287.0
     - 110,083
     - 36,568
     - 74
     - 589,824
   * - ``hoh_fft_in_mux``
     - +2,521.5
     - 587
     - 116
     - 0
     - 0
   * - ``hoh_ingress`` x 2
     - +1,296.6
     - 1,978
     - 328
     - 0
     - 0
   * - ``hoh_ofdmrx_core`` (its own logic)
     - not timed
     - 4,659
     - 424
     - 0
     - 0
   * - ``hoh_post_fft``
     - +457.2
     - 32,070
     - 5,286
     - 0
     - 0
   * - ``hoh_pss_gen``
     - +1,203.2
     - 22,892
     - 3,425
     - 0
     - 0
   * - ``hoh_pss_search``
     - +254.2
     - 78,008
     - 38,153
     - 75
     - 614,400
   * - ``hoh_receiver_top`` (ports and top level)
     - +1,340.3
     - 694
     - 69
     - 0
     - 0
   * - ``hoh_regs``
     - +384.2
     - 9,776
     - 1,653
     - 0
     - 0
   * - ``hoh_report_dma``
     - +1,076.4
     - 11,084
     - 2,752
     - 12
     - 17,664
   * - ``hoh_reset_sync``
     - +2,816.7
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_search_decim`` x 2
     - +125.6
     - 31,940
     - 5,967
     - 0
     - 0
   * - ``hoh_sss_detect``
     - +46.5
     - 191,830
     - 29,256
     - 6
     - 49,152
   * - ``hoh_sync_2ff`` (PPS)
     - +2,189.3
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_timebase``
     - +1,293.3
     - 1,148
     - 211
     - 0
     - 0
   * - ``hoh_track_loop``
     - +256.8
     - 15,947
     - 2,597
     - 0
     - 0
   * - ``hoh_window_reader``
     - +234.8
     - 22,395
     - 3,652
     - 0
     - 0
   * - ``hoh_window_sched``
     - +25.8
     - 62,044
     - 10,319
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

The run over every unit in the table above lists outputs in ten of the 21
units. Most of them are handshakes that follow an input of the same cycle, a
ready that drops with the reset input or a valid that is gated by a carrier's
enable, and their arrival includes the quarter period of input delay. The
others are data outputs that leave a register through a select or a small
sum. The table gives the latest arrival of each kind in the unit alone.

.. list-table:: Outputs that arrive 300 ps or more after the clock edge, ``make synth-unit SYNTH_EFFORT=medium``
   :header-rows: 1
   :widths: 22 42 12 24

   * - Unit
     - Outputs listed
     - Latest (ps)
     - Latest path starts at
   * - ``hoh_window_sched``
     - ``loop_cmd_ready_o``, ``pssgen_job_ready_o``, ``chest_job_ready_o``,
       ``ctrl_job_ready_o``, ``ctrl_confirm_room_o``, ``fft_busy_o``
     - 1,288
     - input ``cell_cfg_i``
   * - ``hoh_pss_gen``
     - ``gen_sched_job_o``, ``gen_search_replica_o``
     - 1,135
     - input ``sched_now_i``
   * - ``hoh_chan_est``
     - ``chest_job_valid_o``, ``chest_ready_o``, ``chest_snap_capture_valid_o``,
       ``chest_job_o``, ``chest_grid_release_*``
     - 1,103
     - input ``cell_cfg_i``
   * - ``hoh_cell_ctrl``
     - ``table_cmd_ready_o``, ``asm_dma_rec_valid_o``, ``ctrl_load_valid_o``,
       ``ctrl_sss_req_*``, ``ctrl_load_*``, ``ctrl_loop_cmd_o``,
       ``ctrl_job_valid_o``
     - 1,047
     - input ``rst_n``
   * - ``hoh_sss_detect``
     - ``req_ready_o``, ``tbl_ready_o``
     - 990
     - input ``rst_n``
   * - ``hoh_report_dma``
     - ``m_axi_awvalid``, ``m_axi_awaddr``, ``m_axi_wdata``, interrupt and
       snapshot strobes, ``dma_regs_status_o``, ``chest_dma_snap_ready_o``
     - 951
     - input ``regs_dma_cfg_i``
   * - ``hoh_track_loop``
     - ``load_ready_o``, ``loop_cmd_o``
     - 939
     - input ``rst_n``
   * - ``hoh_regs``
     - ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
       ``regs_snap_cancel_o``, ``regs_dma_start_o``
     - 921
     - input ``rst_n``
   * - ``hoh_ingress``
     - ``ingress_beat_o``, ``s_axis_tready_o``
     - 811
     - input ``s_axis_tvalid_i``
   * - ``hoh_timebase``
     - ``timebase_start_o``
     - 778
     - input ``ingress_timebase_beat_i``

The data outputs that leave a register arrive at most 795 ps after the clock
edge (``ctrl_confirm_room_o`` of the window scheduler, then
``ctrl_sss_req_gen_o`` of the cell control at 608 ps). None of the listed
outputs has been registered or given an exception with its reason yet, so the
rule is not met (known issues, ``unit_outputs``).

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

The SSS products shifted each antenna's product by its scale, limited it,
added the two antennas, limited the sum and wrote it into one of the 124 z
registers in one stage. With the shift amount driving every bit of both
shifters and the sum driving all z registers, that stage missed the clock by
78.6 ps at 1,616 endpoints in the whole scanner. The scaling now has a stage of
its own and the sum is written in the next, so the products of a position take
67 cycles and a detection takes one cycle longer (SSS detector manual, Formats
and latency).

The register slave chose the access of a cycle from its engine state and the
channel flags, and that choice selected the address on which the decode and
the read multiplexer of every register block worked. In the receiver this
missed the clock by 128.1 ps at the read data. The direction and address of
the next access are now registered from the channels' next state. The engine
reads them only in its idle state, where they equal the former choice, so
register accesses keep their order and timing, and an assertion of the
slave's checker holds both registers to the channels.

The CP correlator joined the partials of its prefix bias product and added the
margin in one state. The partials are now taken in the cycle in which the last
average ends, from the energy registered with its done, so the join has the
weigh state to itself. Each accumulator registers its rho product a stage
early as the partials of rho's two bytes and joins them in the product stage.
The result latency stays 69 cycles.

The peak walk of the cell control matched a peak's position modulo the
half-frame against every entry of the carrier in the cycle of its take
request, and the request selected the cell table's operation register and the
confirmation engine's grant in the same cycle. The match is now registered in
a state of its own, and a take that has to wait compares again. The
confirmation engine forms the upper half of its plan check with and without
the borrow of the lower half in the lower-half state, from one sample index,
so the phase update only selects a sign. Before, the upper half used the index
of the following cycle. The identity and frequency of a report are registered
ahead of the request to the cell table.

Four more products or sums are split. The job generator registers the two
constant products of the 15 MHz window ramp in its decision stage and adds
them in the next. The channel statistics register each pilot product as the
partials of the second operand's two bytes. The slot hand-over of the channel
estimator registers each context's order and shift of its two frequency sums
from the context's exponents, so its context read only selects them. An event
that writes a context keeps the context out of that cycle's choice, so the
registered order and shift are current when the context is read. In the
equalizer each antenna's pilot power has its own add, and the first pilot is
selected after the add, so the 44-bit carry chain starts at the sum register.
None of these changes a result or a latency.

Margins
-------

The last run of each build meets the clock, the scanner by 59.7 ps and the
receiver by 25.8 ps, both on the RTL of this document. The two runs before,
which lacked the ridge test of the peak walk, met it as well: the scanner by
36.1 ps and the receiver by 53.8 ps and then 59.9 ps. The scanner run before
the changes to the peak walk and the slot hand-over missed by 73.0 ps at the
slot hand-over. At the start of this round the same targets gave -78.6 ps in
the scanner (the SSS products, 1,616 endpoints) and -128.1 ps in the receiver
(the register read data). All runs are ``make synth-build-scanner
SYNTH_EFFORT=medium`` and ``make synth-build-receiver SYNTH_EFFORT=medium``.

Slack in a whole build moves by up to a few hundred picoseconds when other
units change. The equalizer's pilot power went from +58.6 ps to -234.0 ps
between two receiver runs with no change of its own, and the window
scheduler's loop parameters from +279.3 ps to +25.8 ps between the last two
receiver runs, which differ only in the control logic. A path that meets by less than about 150 ps can therefore fail
in the next run, and these paths of the last runs have not been split:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Path
     - Scanner (ps)
     - Receiver (ps)
   * - Window scheduler, loop parameters
     - +179.2
     - +25.8
   * - SSS detector, PSS check accumulators
     - +137.4
     - +46.5
   * - Search decimator, halfband product
     - +59.7
     - +125.6
   * - Channel estimator, CIR grid timing (scanner) and moments (receiver)
     - +79.6
     - +133.1
   * - Tracking loop
     - +147.6
     - +256.8

Layout
------

The layout is run unit by unit, because each build has about a million cells,
far past what one layout of the whole design can take. ``make pnr`` lays out
the units of ``PNR_UNITS`` one after another, largest first: the channel
estimator, the SSS detector, the search, the FFT, the CP correlator, the
window scheduler, the cell control and the equalizer. ``make pnr-unit
UNIT=<module>`` lays out one unit. ``make pnr`` then runs the synthesized
netlist of each build through reset (Gate-level runs). Every unit is synthesized alone at 2,959 ps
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

Port timing
~~~~~~~~~~~

A unit alone has the port delays of the constraints, which are measured from
the ideal clock at the port. Its own registers see the clock after a tree of
up to 800 ps, so against the ideal clock every input path misses hold by about
the tree's delay. In a build the registers that drive and take a unit's ports
sit on the same tree. The layout therefore runs its timing repair after the
clock tree by its own hook (``syn/cts_io_budget.tcl``) rather than the flow's.
The hook picks the register whose clock arrival is nearest the mean over the
unit's registers, reads the constraints again with every port delay counted
from the clock at that register's clock pin (``-reference_pin``), and then
repairs setup and hold. Each corner thus gets its own clock arrival at the
ports. Synthesis times the ports against the ideal clock. The skew between
units in a build is not covered by this.

The second attempts of the equalizer and the FFT were made with an earlier
form of the hook, which moved every port delay by the mean clock arrival at
the slow corner and kept the same amount at the fast corner, where the clock
reaches the registers far earlier. At the fast corner that check wanted an
output to hold longer than a register of the next unit would, and let an
input hold for less.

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

The register files have a pin on every third M4 track (``fakeregfile_128x64``)
or every second one (``fakeregfile_64x64``). The equalizer's router
violations (cut spacing on V4 and V5, end-of-line rules on M4 and M5, given by
the router as wires over the macros) are read as vias dropped onto the pins
along one M5 track, where the vias of neighbouring pins break those rules.
The script therefore puts an M5
blockage over each column's pin edge, from 0.6 um in front of the pins to the
macro's own M4 obstruction, so that every pin is reached on M4 from the channel
and the vias are made in the channel where the router can stagger them. The
channel estimator, the equalizer and the FFT, whose macros are mostly register
files, are floorplanned at 30 % core utilization instead of 40 % for wider
channels. With both, the channel estimator, the equalizer and the FFT routed
with no violation.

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
     - 0a0e24b
     - 232
     - 23.3
     - 0
     - 2,000.9
     - 42.2
     - 2,104.2
     - 46.5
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
   * - ``hoh_sss_detect``
     - e02d2af
     - 294,224
     - 38,225.6
     - 6
     - 708.4
     - 50.8
     - 1,232.9
     - 19.8
     - 0
     - proved
   * - ``hoh_chan_est``
     - 6faef95
     - 311,733
     - 106,441.0
     - 240
     - 864.4
     - 36.7
     - 1,156.7
     - 15.5
     - 0
     - proved
   * - ``hoh_equalizer``
     - 6faef95
     - 214,939
     - 70,819.8
     - 174
     - 1,302.9
     - 37.1
     - 1,769.8
     - 16.6
     - 0
     - proved
   * - ``hoh_fft``
     - 6faef95
     - 170,443
     - 41,087.7
     - 74
     - 1,104.4
     - 44.9
     - 1,655.6
     - -3.9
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

The SSS detector (six ``fakeregfile_128x64`` in one column, core of 84,606
um2) was laid out before the port timing above, with the port delays measured
from the ideal clock. Its hold repair after the clock tree inserted 45,697
buffers (11 % of the area) against 20,816 endpoints that missed hold by up to
411.8 ps, and it met hold. The router cleared its last violations in its sixth
pass, and the proof took about ten minutes with the stages of synthesis as
guides.

The channel estimator (``make pnr-unit UNIT=hoh_chan_est``, RTL of 6faef95)
passes in its second attempt, with the port timing above. Its 64
``fakeram7_256x32`` and 176 ``fakeregfile_128x64`` stand in 16 columns with
channels of 26.3 um. The hold repair inserted 710 buffers after the clock tree
and 2,313 after global routing, against 60,098 and 14,372 in the first
attempt. The router cleared its last violations in its seventh pass, and the
proof took about 15 minutes with the stages of synthesis as guides.

Its first attempt, on the RTL of e02d2af, was made with the port delays
measured from the ideal clock. After its clock tree, whose insertion delay
reached 818 ps, 15,339 endpoints missed hold by up to 753.5 ps from the input
ports, and the hold repair stopped at its limit of 60,098 buffers. The router
left no violation, but on the routed wires the unit missed setup by 81.8 ps
at the slow corner, from the input port ``carrier_bw_i[0]``, and hold by
38.6 ps, from the read data of a ``fakeram7_256x32`` in the LS stage to the
hold register of its wrapper.

The equalizer (``make pnr-unit UNIT=hoh_equalizer``, RTL of 6faef95) passes in
its third attempt, with the pin edge blockage, 30 % core utilization and the
port timing above. Its 174 ``fakeregfile_128x64`` stand in 14 columns with
channels of 23.8 um. The hold repair inserted 245 buffers after the clock tree
and 1,950 after global routing, the router cleared its last violations in its
sixth pass, and the proof took about two minutes with the stages of synthesis
as guides.

The FFT (``make pnr-unit UNIT=hoh_fft``, RTL of 6faef95) does not pass in two
attempts. In the second, with the pin edge blockage, 30 % core utilization and
the earlier form of the port timing, its 70 ``fakeregfile_128x64`` and 4
``fakeregfile_64x64`` stand in 8 columns with channels of 32.5 um. It routes
with no violation and was proved equal in about four minutes, but misses hold
at the fast corner by 3.9 ps. The worst path runs from a register to an output
port (``out_q[180]`` to ``fft_out_o[180]``). The port delays had been moved by
the mean clock arrival at the slow corner (385.1 ps), so the check at the fast
corner asked the output to change no sooner than 365.1 ps after the edge,
while the register sees the clock at 191.9 ps there. The equalizer's second
attempt, made the same way, missed hold at the fast corner by 17.5 ps on the
same kind of path (``eq_drop_o``), and its third, with the port timing above,
meets it by 16.6 ps. The FFT has not been laid out with the port timing above.

Their first attempts, on the RTL of f2cbed4 at 40 % core utilization and
without the blockage, did not route. The equalizer's router stopped with 4,425
violations, mostly cut spacing on V4 and V5 and end-of-line rules on M4 and
M5, and the FFT's with 6,487, mostly spacing faults and shorts on M4 at the
macros' pin edges.

Gate-level runs
---------------

``make gate-reset-scanner`` and ``make gate-reset-receiver`` run the
synthesized netlist of each build (``make synth-build-<build>
SYNTH_EFFORT=medium``, on the RTL of e02d2af) from unknown
values in every register and macro, with the cell models of the ASAP7 kit and
no delays. Every input is held at a known idle value and reset is asserted for
32 cycles. Every control output (the ready, valid and interrupt outputs of
every port) is known at the end of reset and in each of the 512 cycles after
it, in both builds. The runs pass in 39 CPU seconds (scanner) and 27 CPU
seconds (receiver) with the build of the netlist. The same bench on the
scanner's netlist with reset never asserted fails, with the control outputs
unknown in every cycle.

A run of 20,000 cycles after reset took 266 CPU seconds more than the run of
512, so the idle netlist simulates about 75 cycles a CPU second. The shortest
top-level test of the scanner that writes records (``top_late_command``, in
the test plan's table of ``make test``) runs 869,507 cycles, which would take
more than three CPU hours at that rate and longer with traffic. No top-level
test has been run on a synthesized netlist of either build.

What was not run
----------------

The figures by build and by unit above come from synthesis alone, with the
wire and clock-tree estimates of the synthesis tool. Routed timing, hold at
both corners and the equivalence proof were run only on the units of the
layout table. The search has not been laid out, and the FFT misses hold at
the fast corner in its second attempt. Only the channel estimator's second
attempt and the equalizer's third have been laid out with the port timing
above.
``hoh_irq`` and the FFT were laid out with its earlier form, which raised the
worst hold slack of ``hoh_irq`` at the slow corner from 9.2 ps to 42.2 ps.
The reset tree and its recovery timing are not covered.

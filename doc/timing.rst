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
     - 0.35 of the period plus 40 ps maximum (1,075.65 ps), 0 ps minimum
   * - Output delay, every output
     - 0.65 of the period maximum (1,923.35 ps), -40 ps minimum
   * - Clock uncertainty, whole build only
     - 40 ps for setup
   * - Slew limit on the design
     - 320 ps, the library's own limit
   * - Exception, unit alone only
     - setup from an input to an output is not timed
   * - Exception, synthesis only
     - recovery and removal at the asynchronous reset pins are not timed

The port delays give every unit the same budget at its ports, with an
allowance of 40 ps for the clock skew between two units. A path from a
register to an output must arrive within 0.35 of the period, and a path from
an input to a register gets the remaining 0.65 of the period less the
allowance, so a path between two units has one period less 40 ps in all. For
hold, an output must not change sooner than 40 ps after its clock edge, and
an input is taken to change at the edge, so the two windows overlap by the
allowance. A run can set the Tcl variable ``clock_period`` before the
constraints are read, and the port delays scale with it. The constraints tell
a whole build from a unit alone by the name of the top (``hoh_scanner_top``
or ``hoh_receiver_top``).

A path from an input straight to an output, such as a ready that follows a
valid of the same cycle, cannot meet both budgets. A unit alone therefore does
not time its setup, and the whole build, which sees both ends, times it. Its
hold is covered in the unit alone, because the driving unit holds its output
for the allowance and the path adds no negative delay. The whole build has a
setup uncertainty of 40 ps for the skew between units.

Recovery and removal at the asynchronous reset pins are cut in synthesis,
because the reset net is not buffered there and its timing means nothing. The
layout buffers the reset net in its repair after placement, and times
recovery and removal at both corners from the clock tree on (Port timing). The reset
synchronizer's data pins and every other data pin are timed throughout. The
slew limit makes synthesis buffer wide nets itself instead of leaving them to
layout, so most nets are timed as they will be driven. Nets to many register
data pins or macro pins are still left to layout, and their delay in the
static report is that of an unbuffered net.

Slack is read from the static timing report of the synthesized netlist, with
ideal clocks and wire loads estimated from fan-out and die area. Synthesis
also gives its own estimate of the placed design, which includes a clock tree
and the buffers that layout will add. Both are quoted below.

Pipelining for the clock
------------------------

Every unit keeps the pipelining rules of the architecture manual (Timing). A
whole build adds wire loads that a unit alone does not see, and synthesis at
medium effort builds wide sums, compares and table reads as ripple-carry or
gate chains, so the long paths are built as below. A product split into
partials (of the bytes, nibbles or halves of one operand) is registered as
those partials and joined exactly in a later stage, so every split is
bit-exact. A split adds no cycle to a unit's latency unless its paragraph says
so, and the latencies themselves are given in the unit manuals.

Search and replica generator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hypothesis normalization (``hoh_pss_hyp``) adds its rounding bit in a
stage of its own, ahead of the shift and limit, and that stage is counted in
the latencies of the search manual. Search samples arrive at least 129 cycles
apart, so the stage never holds two windows. The replica generator
(``hoh_pss_gen``) registers the post-FFT element beat at its input, because
the beat arrives on nets of 74 and 83 loads. It shifts each tap by its
exponent in one stage and rounds and saturates it in the next. A right shift
by s is taken as a shift by s - 1 followed by an increment and a halving, so
no add precedes the shifter. The input register and the rounding stage each
add a cycle to a replica.

CP correlator
~~~~~~~~~~~~~

The accumulator (``hoh_cp_accum``) makes its own vectoring rotation, with
every micro-rotation over two stages of 21-bit adds and the gain removed by 16
x 16 partial products (CP correlator manual). Its rho products, the sliding
window's pair products (``hoh_cp_slide``) and the prefix bias product are
registered as byte partials. The sum stage of the window adds the four
partials of each sum in one tree. The bias partials are taken in the cycle in
which the last average ends, so the weigh state only joins them and adds the
margin. All of this fits the result latency of 69 cycles after the last pair.

Window scheduler and reader
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The EDF queue (``hoh_edf_queue``) counts its queued, grid, confirm and
per-cell capture jobs with adder trees over per-slot flags, registered one
cycle behind the slots. Each group of four in the EDF tree compares all six
pairs of keys side by side and selects its winner one-hot. The removal of
overdue and stale jobs does not wait for the start decision. A started job is
never overdue or stale in stage a, because a start needs a tree key above four
cycles, that key is three cycles older than the stage-a key, and a generation
never returns within a cycle. The queue's checker holds that the two never
pick one slot (``remove_not_started_a``). The old flag of an entering job is
chosen from marks looked up for each source side by side. The entering window
is not added to the cells that a loop command waits for, because an old
window's cells are already counted in the generator's pipeline or hold
register. The job generator registers the two constant products of the 15 MHz
window ramp and adds them in the next stage.

The parameter store (``hoh_loop_params``) registers four products of a loop
command's phase offset in its multiply state: the low halves of frequency
difference and index, as two partials of the index's low bytes, and the two
cross terms. The sum state joins all four. Its checker holds that the new word
takes over at its index with the phase that the old word reached there
(``phase_continues_a``).

The window reader's rotator (``hoh_rotator``) registers the start-phase
products as partials over the bytes of the window's first index and adds the
six in the next stage. Each of its four complex products of a sample is
registered as the partials of the sample's signed high byte and unsigned low
byte, which the sum stage joins. Its checker holds the exact phase on every
lane of every beat.

FFT
~~~

The reorder buffer (``hoh_fft_reorder``) computes each job's read row and due
time (modulo 2,560) ahead and holds them in registers, so the main-bank macro
selects are driven from registers. The complex multiplier (``hoh_fft_cmul``)
splits the data into a signed 7-bit high part and two unsigned 7-bit slices
and the twiddle into halves, so each of the six partials is near 8 x 9 bits.

SSS detector
~~~~~~~~~~~~

The PSS check (``hoh_sss_pss``) registers the 24 multiplies behind its six
complex products as the partials of the reference's two bytes. The exponent
difference of the antennas and the OR of the 36 check sums are registered
ahead of the shift pass, which reads a bound registered two cycles ahead, so
the sums must be still from the cycle before the pass starts
(``a_shift_settled``). A term stage registers the two lane terms of each shift
apart and summed, with each slot's group as a one-hot mask, so every check sum
adds at most one registered term. It follows the fall of the check's busy flag
and adds nothing to the detection latency, because no term may be added in the
start cycle of the shift pass (``a_sums_settled``).

The channel fit takes the first-of-group flag, the last-of-group flag and the
group index from registers decoded a stage ahead of its group sums. The slope
between adjacent groups registers each antenna's alignment shift and shifted
term, and adds them into the 36-bit slope sum in the next cycle. The slope
pass starts while the last group of the fit is still in the final stage,
because it reads the groups four stages after its issue, and that cycle makes
up for the slope's own stage. No slope term may be in flight in the cycle
before the angle unit starts (``a_slope_settled``).

The products (``hoh_sss_products``) are registered as the partials of the
channel part's two bytes. Each position's total shift is selected a stage
ahead of the scaling, and the scaling has a stage of its own before the sum is
written into the 124 z registers. These stages are part of the 67 cycles of a
position (SSS detector manual, Formats and latency).

Channel estimator
~~~~~~~~~~~~~~~~~

Every bandwidth figure of a job follows from the transform size in its tag
(channel estimator manual), so no path starts at a carrier's bandwidth
register. The grid expansion (``hoh_chan_expand``) registers the grid gain,
which is below 2^15, a stage ahead of its product, and multiplies each point
by the gain's low byte and upper seven bits as two registered partials, joined
in the write stage. The grid (``hoh_chan_grid``) subtracts only the low 16
bits of the window lag after the carrier index, which arrives late in the
cycle. The lag fits 16 bits when the upper bits of the index equal those of
the window's last sample, or exceed them by one where the low half borrows,
and both compares take values formed from the window alone.

The store (``hoh_chan_store``) has one RAM bank per cell, with the requests of
each bank registered before its macros. The snapshot read address is
registered ahead of the store macros. The CIR staging reader takes its band
mask from limits registered at the job start. The channel statistics
(``hoh_chan_stat``) register each pilot product as the partials of its second
operand's two bytes.

The window peak and the first-path search (``hoh_chan_first``) make all
compares of their two lanes side by side, and each lane only picks its result.
The first-path limit registers the product of the peak's lower half a step
ahead of the limit sum. The 390-entry bias and leading-edge tables are read as
a row of eight neighbouring entries from a registered index, and the entry is
picked from the registered row in the next stage. The bias correction of the
first-path fraction (``hoh_chan_fraction``) takes eight register stages within
the twelve cycles before the measurement is reported.

The frequency angle (``hoh_chan_angle``) shifts both parts into the CORDIC by
the leading one of the two magnitudes ORed, which is that of the larger, so no
compare precedes the shift. Its CORDIC gives each micro-rotation two stages,
the lower and then the upper half of the 33-bit adds, because synthesis joins
two adds formed side by side into one chain. This adds 26 cycles to the angle.
The other CORDICs keep one stage per micro-rotation.

The slot bookkeeping (``hoh_chan_slot``) reads an event's context sums, aligns
them and adds them in three stages, with only one event of a context in
flight. The hand-over also takes three stages: it registers its choice, reads
the chosen context in the next cycle and adds its two frequency sums as the
slot is written. Each context's order and shift of those sums are registered
from its exponents. A context that an event writes is left out of that cycle's
choice, and an event for the chosen context waits until the context has been
read.

Tracking loop
~~~~~~~~~~~~~

The tracking loop (``hoh_track_loop``) writes a loop load to its state memory
and command queue from registers, one cycle after the load is taken. The rate
and step sums are formed from fixed operands outside the sequencer, so the
step decode selects only finished sums. A rate sum is registered a step after
its integral product and written to the loop state in the step after. In that
step the rate that the loop delta needs is also copied beside the proportional
term, so the delta adder takes two registers with no select by loop.

Cell control and record assembler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cell load (``hoh_cell_load``) registers the split of the entry frequency,
the 15 MHz product and the initial rotator word in its load states. Both the
load and the confirmation sequencer (``hoh_confirm_seq``) form the 15 MHz
product 43,691 FFO as the products of the upper and lower 16 bits of the
fraction, added in the word stage. The sequencer registers its chosen entry
before the phase decode and a job's window offset before the anchor add. It
forms the upper half of its plan check with and without the lower half's
borrow, so the phase update only selects a sign. The identity and frequency of
a report are registered ahead of the request to the cell table.

The peak walk (``hoh_peak_match``) registers the match of a peak's position
against every entry of the carrier in a state of its own, and a waiting take
compares again. The frame-base normalizer (``hoh_frame_base``) adds the frame
multiple 2^32 F to a negative distance in a cycle of its own and over the
upper 20 bits only, which the record assembler's handshake absorbs.

Register block
~~~~~~~~~~~~~~

The register slave (``hoh_regs``) registers the direction and address of the
next access from the channels' next state, so every register block decodes
from registers. The engine reads them only while idle, where they equal the
choice from the channels, so accesses keep their order and timing
(``write_choice_a``, ``access_address_a``).

Equalizer
~~~~~~~~~

Each symbol buffer has its own RAM with its own enable and address registers.
The 2x2 solver (``hoh_eq_mimo``) registers its element input, which fans out
to 24 multipliers, each element product as the partials of its second
operand's two bytes, and each product of the solve as the four products of the
halves of both operands. The terms of each determinant and numerator are
summed as upper and lower partial sums, which are joined a stage later. The
reciprocal (``hoh_eq_recip``) looks up its seed in the normalization stage,
splits its Newton step over two stages and its output product into the
partials of the reciprocal's upper and lower nine bits, and takes the output
shift in two stages. Nothing downstream depends on the solver's latency.

The pilot power (``hoh_eq_pilots``) keeps each antenna's sum in 32 low bits,
the carry of their last add and the high bits, which take that carry with the
next pilot or when the sum is read. Each antenna has its own registered
enables. The sum of both antennas takes its order and shift from the
exponents, aligns the powers and adds them in two halves, the high half on its
way into the dB conversion, so no carry chain of the power exceeds 32 bits.
These three stages lie between the last pilot of a reference symbol and the dB
conversion. The reader (``hoh_eq_reader``) registers its frequency
interpolation product as the partials of the fraction's four nibbles, joined
with the left pilot in a stage of its own. Its time interpolation registers
the partials of the weight's two bytes, which the output stage adds to the
earlier estimate, so the splits add nothing to the reader's latency. The
reader forms a symbol's noise term in five set-up states, picking the exp2
entry from a registered row of eight.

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
UNIT=hoh_search_decim`` at both periods after it was added. The run was made
with the earlier port budgets, a quarter period at every port and 20 ps
minimum, and has not been repeated with the budgets above.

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

The whole scanner misses the clock by 341.9 ps, with the port budgets and the
40 ps setup uncertainty above, on the RTL of ead6a87. Its 25 failing
endpoints lie in two units. Nineteen lie in the SSS detector's PSS check,
most of them its ramp slope registers (``u_sss/u_pss/slope_re_q``,
``slope_im_q``), behind a carry chain of some 36 bits that starts at the PSS
alignment flags. Six are the expansion products of the channel estimator's
grid (``u_grid/g_expand[0].u_expand/p3_*``, -123.7 ps), whose path starts at
the bandwidth register of a carrier's timebase and fans out through the
bandwidth decode. Synthesis' own estimate of the placed design meets the clock
with 1 ps to spare. The design has 1,187,210 cells, 275,429 of them registers,
on an area of 414,785 um2, with 592 RAM macros holding 5,837,568 bits.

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
     - +1,673.0
     - 5,850
     - 54,536
     - 16
     - 1,277,952
   * - ``hoh_cell_ctrl``
     - +157.2
     - 89,241
     - 15,550
     - 0
     - 0
   * - ``hoh_chan_est``
     - -123.7
     - 173,622
     - 97,752
     - 240
     - 1,966,080
   * - ``hoh_core_carrier`` (its own logic) x 2
     - not timed
     - 4,958
     - 307
     - 0
     - 0
   * - ``hoh_core_control`` (its own logic)
     - not timed
     - 905
     - 60
     - 0
     - 0
   * - ``hoh_core_measure`` (its own logic)
     - not timed
     - 45
     - 3
     - 0
     - 0
   * - ``hoh_core_windows`` (its own logic)
     - not timed
     - 214
     - 10
     - 0
     - 0
   * - ``hoh_cp_corr``
     - +251.6
     - 108,547
     - 45,135
     - 84
     - 688,128
   * - ``hoh_fft``
     - +150.8
     - 110,346
     - 36,578
     - 74
     - 589,824
   * - ``hoh_fft_in_mux``
     - +2,492.4
     - 586
     - 116
     - 0
     - 0
   * - ``hoh_ingress`` x 4
     - +526.0
     - 3,800
     - 683
     - 0
     - 0
   * - ``hoh_ofdmrx_core`` (its own logic)
     - not timed
     - 5,309
     - 560
     - 0
     - 0
   * - ``hoh_post_fft``
     - +442.3
     - 32,379
     - 5,306
     - 0
     - 0
   * - ``hoh_pss_gen``
     - +1,329.3
     - 25,726
     - 3,842
     - 0
     - 0
   * - ``hoh_pss_search`` x 2
     - +242.0
     - 157,764
     - 76,322
     - 150
     - 1,228,800
   * - ``hoh_regs``
     - +422.7
     - 20,337
     - 3,374
     - 0
     - 0
   * - ``hoh_report_dma``
     - +728.4
     - 11,112
     - 2,764
     - 12
     - 17,664
   * - ``hoh_reset_sync``
     - +2,776.7
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_scanner_top`` (ports and top level)
     - +377.0
     - 655
     - 73
     - 0
     - 0
   * - ``hoh_search_decim`` x 4
     - +71.1
     - 82,808
     - 15,868
     - 0
     - 0
   * - ``hoh_sss_detect``
     - -341.9
     - 219,222
     - 33,351
     - 6
     - 49,152
   * - ``hoh_sync_2ff`` (PPS)
     - +1,813.4
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_timebase`` x 2
     - +1,435.1
     - 2,360
     - 425
     - 0
     - 0
   * - ``hoh_track_loop``
     - +54.1
     - 16,492
     - 3,334
     - 8
     - 11,776
   * - ``hoh_window_reader``
     - +3.7
     - 22,860
     - 3,703
     - 0
     - 0
   * - ``hoh_window_sched``
     - +69.2
     - 92,066
     - 15,130
     - 2
     - 8,192

Receiver
~~~~~~~~

The whole receiver misses the clock by 272.8 ps, with the same constraints and
RTL. Its 68 failing endpoints are 31 in the SSS detector's PSS check, the
same slope registers as in the scanner, 31 in the channel estimator's first
path (``u_path``, at most -14.3 ps) and six in the equalizer, its reader's
output product (``u_reader/c_product_q``, -49.1 ps) and its capture (-46.6
ps). Synthesis' own estimate of the placed design meets the clock with 49 ps
to spare. The design has 1,021,354 cells, 232,300 of them registers, on an
area of 340,582 um2, with 543 RAM macros holding 4,916,480 bits.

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
     - +1,469.3
     - 2,921
     - 27,268
     - 8
     - 638,976
   * - ``hoh_cell_ctrl``
     - +290.4
     - 35,383
     - 6,445
     - 0
     - 0
   * - ``hoh_chan_est``
     - -14.3
     - 128,334
     - 50,927
     - 108
     - 884,736
   * - ``hoh_core_carrier`` (its own logic)
     - not timed
     - 225
     - 14
     - 0
     - 0
   * - ``hoh_core_control`` (its own logic)
     - not timed
     - 527
     - 52
     - 0
     - 0
   * - ``hoh_core_measure`` (its own logic)
     - not timed
     - 128
     - 7
     - 0
     - 0
   * - ``hoh_core_windows`` (its own logic)
     - not timed
     - 251
     - 12
     - 0
     - 0
   * - ``hoh_cp_corr``
     - +370.2
     - 108,412
     - 45,111
     - 84
     - 688,128
   * - ``hoh_equalizer``
     - -49.1
     - 104,400
     - 63,420
     - 174
     - 1,425,408
   * - ``hoh_fft``
     - +244.1
     - 110,697
     - 36,599
     - 74
     - 589,824
   * - ``hoh_fft_in_mux``
     - +2,525.5
     - 585
     - 115
     - 0
     - 0
   * - ``hoh_ingress`` x 2
     - +1,104.4
     - 2,144
     - 361
     - 0
     - 0
   * - ``hoh_ofdmrx_core`` (its own logic)
     - not timed
     - 4,789
     - 449
     - 0
     - 0
   * - ``hoh_post_fft``
     - +373.6
     - 32,365
     - 5,306
     - 0
     - 0
   * - ``hoh_pss_gen``
     - +1,135.4
     - 23,118
     - 3,436
     - 0
     - 0
   * - ``hoh_pss_search``
     - +115.0
     - 79,076
     - 38,233
     - 75
     - 614,400
   * - ``hoh_receiver_top`` (ports and top level)
     - +387.3
     - 714
     - 71
     - 0
     - 0
   * - ``hoh_regs``
     - +258.2
     - 9,856
     - 1,656
     - 0
     - 0
   * - ``hoh_report_dma``
     - +1,001.7
     - 11,380
     - 2,764
     - 12
     - 17,664
   * - ``hoh_reset_sync``
     - +2,776.7
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_search_decim`` x 2
     - +40.0
     - 41,240
     - 7,930
     - 0
     - 0
   * - ``hoh_sss_detect``
     - -272.8
     - 220,634
     - 33,392
     - 6
     - 49,152
   * - ``hoh_sync_2ff`` (PPS)
     - +1,813.4
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_timebase``
     - +1,221.6
     - 1,163
     - 211
     - 0
     - 0
   * - ``hoh_track_loop``
     - +246.9
     - 15,744
     - 2,586
     - 0
     - 0
   * - ``hoh_window_reader``
     - +16.7
     - 23,028
     - 3,689
     - 0
     - 0
   * - ``hoh_window_sched``
     - +75.9
     - 64,234
     - 10,529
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

The run over every unit in the table above, made with the earlier port
budgets, lists outputs in ten of the 21 units. Most of them are handshakes
that follow an input of the same cycle, a ready that drops with the reset
input or a valid that is gated by a carrier's enable, and their arrival
includes the quarter period of input delay of that run. With the budgets
above a unit alone no longer times these paths, and only the whole build
does. The others are data outputs that leave a register through a select or
a small sum, which must now arrive within 0.35 of the period (1,035.65 ps).
The table gives the latest arrival of each kind in the unit alone.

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

Margins
-------

The last runs of both builds, ``make synth-build-scanner SYNTH_EFFORT=medium``
and ``make synth-build-receiver SYNTH_EFFORT=medium``, miss the clock by 341.9
ps and 272.8 ps. The runs before, on the RTL before the SSS detector's ramp
removal, the capture store and the channel estimator's bandwidth field, and
with a quarter period at every port and no clock uncertainty, met it by 59.7
ps and 25.8 ps. Without the 40 ps uncertainty each build would miss by 40 ps
less. The SSS detector's slope registers would still miss by about 300 ps and
must be split in the RTL. The channel estimator's grid expansion and the equalizer's paths
miss by less than the uncertainty in one build or the other.

Slack in a whole build moves by up to a few hundred picoseconds when other
units change. The equalizer's pilot power once went from +58.6 ps to -234.0
ps between two receiver runs with no change of its own. A path that meets by
less than about 150 ps can therefore fail in the next run. These paths of the
last runs meet by less than that, or miss:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Path
     - Scanner (ps)
     - Receiver (ps)
   * - SSS detector, PSS check slope
     - -341.9
     - -272.8
   * - Channel estimator, grid expansion (scanner) and first path (receiver)
     - -123.7
     - -14.3
   * - Equalizer, reader's output product
     - not in the build
     - -49.1
   * - Window reader, rotator
     - +3.7
     - +16.7
   * - Search decimator, halfband product
     - +71.1
     - +40.0
   * - Window scheduler, slot queue (scanner) and job generator (receiver)
     - +69.2
     - +75.9
   * - Tracking loop
     - +54.1
     - +246.9
   * - Search, hypothesis product
     - +242.0
     - +115.0

Layout
------

The layout is run unit by unit, because each build has about a million cells,
far past what one layout of the whole design can take. ``make pnr`` lays out
every unit of ``PNR_UNITS`` one after another, largest first by cells in
synthesis: the 21 units of synthesis and ``hoh_irq``, which is also laid out
on its own. ``make pnr-unit UNIT=<module>`` lays out one unit. ``make pnr``
then runs the synthesized netlist of each build through reset (Gate-level
runs). Every unit is synthesized alone at 2,959 ps and taken through
floorplan, placement, clock tree, routing and the final reports of the ASAP7
flow from one configuration (``syn/config.mk``, with the unit as ``UNIT``) and
the constraints above. A unit alone takes its default parameters, which are
the scanner's sizes (two carriers, eight cells each), so the receiver's
smaller copies of the shared units are not laid out apart. The two
synchronizers (``hoh_sync_2ff``, ``hoh_reset_sync``) have five cells, too few
for a core that holds one pitch of the power straps, so they get a fixed core
of 10 um.

Every array over 4,096 bits is a RAM macro behind the RAM wrappers, so the
configuration reads the macros from the unit's netlist and gives their LEF and
Liberty views to the flow. The macros have one Liberty view, which serves both
corners. The flow works at the slow corner (``WC``), and setup, hold, recovery
and removal are then read at both the slow and the fast corner (``BC``) from
the routed layout with its extracted parasitics. The routed netlist is proved
equal to the unit's RTL, with the macros compared at their pins. The proof
takes the registers free of each other rather than paired by name, and shows
that every start state of the netlist acts as some start state of the RTL.
Where the RTL leaves a value unknown, the netlist may give any value there.
The inner stages of the unit's synthesis guide the proof and are not trusted
by it.

Port timing
~~~~~~~~~~~

A unit's own registers see the clock after a tree of up to 800 ps, while the
port delays of the constraints are measured from the ideal clock at the port.
In a build the registers that drive and take a unit's ports sit on the same
tree. The layout therefore runs its timing repair after the clock tree by its
own hook (``syn/cts_io_budget.tcl``) rather than the flow's. The hook picks
the register whose clock arrival is nearest the mean over the unit's
registers, reads the constraints again with every port delay counted from the
clock at that register's clock pin (``-reference_pin``), and then repairs
setup and hold. Each corner thus gets its own clock arrival at the ports.
Synthesis times the ports against the ideal clock. The skew between the
reference registers of two units is covered by the 40 ps allowance of the
port budgets.

The reset input takes the input budget like any other input. Its net is
buffered by the repair after placement, as every net over the slew limit is.
Before it reads the constraints again, the hook lifts the cut at the
asynchronous reset pins (``unset_path_exceptions``), because reading the file
a second time does not remove an exception that is already in force. The
constraints that the later stages write therefore carry no such cut, and the
repair, the routing and the final reports time recovery and removal. The final
report (``syn/corners.tcl``) gives the worst recovery and removal slack at each
corner from the paths that end at the asynchronous pins, and writes ``none``
where no such path is timed, which the results table counts as a failure.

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
channels. With both, the equalizer and the FFT route with no violation, as
the channel estimator did in its earlier layout.

Results
~~~~~~~

A unit passes when every net is routed, the router reports no DRC violation,
no setup, hold, recovery or removal slack is negative at either corner and
the netlist is proved equal. ``make pnr`` prints one table over all units and
fails if any unit fails or any report is missing or cannot be read. ``make
pnr-table`` prints the table again from the last runs, with the RTL commit
that each netlist was synthesized from and the last stage that each run
reached.

The table gives every unit of both builds, each laid out with the constraints
above. The RTL column gives the commit that each run recorded. The channel
estimator, the cell control, the tracking loop and the report DMA were laid
out on the RTL with the masked-slot coasting, the record schedule and the
pilot-table read fixes, and the other units, whose RTL those changes leave
alone, on the RTL before them. The run time is the wall time of ``make
pnr-unit PNR_CORES=2``, with the unit's synthesis and the proof, while a
second layout ran beside it.

.. list-table:: ``make pnr-unit PNR_CORES=2``, slack in ps at 2,959 ps
   :header-rows: 1

   * - Unit
     - RTL
     - Cells
     - Area (um2)
     - Macros
     - WC setup
     - WC hold
     - WC recovery
     - WC removal
     - BC setup
     - BC hold
     - BC recovery
     - BC removal
     - DRC
     - Equivalence
     - Run time (min)
   * - ``hoh_chan_est``
     - 190f204
     - 303,047
     - 105,469.0
     - 240
     - 239.6
     - 21.4
     - 729.2
     - 221.1
     - 630.0
     - 15.2
     - 1,324.1
     - 108.9
     - 0
     - proved
     - 44
   * - ``hoh_cell_ctrl``
     - f648326
     - 132,839
     - 19,668.9
     - 0
     - 484.4
     - 22.5
     - 985.3
     - 71.4
     - 769.4
     - 7.2
     - 1,444.9
     - 38.4
     - 0
     - proved
     - 21
   * - ``hoh_track_loop``
     - f648326
     - 28,065
     - 4,546.3
     - 8
     - 636.5
     - 25.8
     - 1,393.2
     - 42.7
     - 841.4
     - 3.3
     - 1,642.8
     - 22.4
     - 0
     - proved
     - 8
   * - ``hoh_report_dma``
     - 190f204
     - 17,505
     - 3,474.0
     - 12
     - 545.5
     - 16.2
     - 1,406.4
     - 60.1
     - 798.7
     - 2.7
     - 1,657.3
     - 25.9
     - 0
     - proved
     - 6.5
   * - ``hoh_sss_detect``
     - ddd05ad
     - 270,571
     - 37,230.8
     - 6
     - 726.1
     - 28.3
     - 1,171.9
     - 79.6
     - 890.1
     - 16.8
     - 1,521.4
     - 46.2
     - 0
     - proved
     - 30
   * - ``hoh_equalizer``
     - ddd05ad
     - 212,799
     - 70,526.4
     - 174
     - 776.1
     - 19.4
     - 908.2
     - 74.4
     - 923.3
     - 13.4
     - 1,401.3
     - 48.1
     - 0
     - proved
     - 22
   * - ``hoh_fft``
     - ddd05ad
     - 167,397
     - 40,770.0
     - 74
     - 846.1
     - 41.9
     - 973.2
     - 243.3
     - 941.2
     - 10.5
     - 1,451.0
     - 110.0
     - 0
     - proved
     - 26
   * - ``hoh_pss_search``
     - ddd05ad
     - 123,191
     - 42,403.4
     - 75
     - 803.9
     - 13.7
     - 1,216.3
     - 58.3
     - 933.0
     - 11.6
     - 1,541.0
     - 30.4
     - 0
     - proved
     - 19
   * - ``hoh_cp_corr``
     - ddd05ad
     - 149,800
     - 47,529.9
     - 84
     - 794.9
     - 36.0
     - 1,015.2
     - 60.5
     - 925.7
     - 14.1
     - 1,457.4
     - 35.5
     - 0
     - proved
     - 17
   * - ``hoh_window_sched``
     - ddd05ad
     - 116,322
     - 17,118.0
     - 2
     - 12.6
     - 15.1
     - 586.4
     - 70.2
     - 540.8
     - 8.8
     - 1,246.0
     - 32.6
     - 0
     - proved
     - 24
   * - ``hoh_pss_gen``
     - ddd05ad
     - 67,778
     - 9,466.2
     - 0
     - 691.2
     - 33.4
     - 1,483.3
     - 54.9
     - 865.6
     - 8.2
     - 1,681.4
     - 25.6
     - 0
     - proved
     - 7
   * - ``hoh_post_fft``
     - ddd05ad
     - 46,014
     - 6,189.2
     - 0
     - 874.3
     - 40.1
     - 1,515.6
     - 46.6
     - 957.4
     - 14.0
     - 1,704.6
     - 21.4
     - 0
     - proved
     - 7
   * - ``hoh_window_reader``
     - ddd05ad
     - 33,009
     - 4,496.7
     - 0
     - 838.2
     - 22.4
     - 1,345.7
     - 90.7
     - 942.4
     - 5.0
     - 1,616.3
     - 44.5
     - 0
     - proved
     - 6
   * - ``hoh_search_decim``
     - a615726
     - 30,677
     - 4,777.4
     - 0
     - 882.6
     - 27.9
     - 1,125.1
     - 33.9
     - 964.0
     - 11.2
     - 1,519.8
     - 16.9
     - 0
     - proved
     - 6
   * - ``hoh_regs``
     - a615726
     - 29,754
     - 4,047.7
     - 0
     - 639.6
     - 9.3
     - 1,123.4
     - 47.1
     - 846.3
     - 3.8
     - 1,507.3
     - 27.2
     - 0
     - proved
     - 8
   * - ``hoh_capture_ram``
     - d099e35
     - 8,746
     - 14,012.5
     - 4
     - 894.8
     - 23.5
     - 1,594.7
     - 32.6
     - 967.5
     - 9.5
     - 1,738.8
     - 15.9
     - 0
     - proved
     - 3
   * - ``hoh_timebase``
     - d099e35
     - 1,960
     - 259.5
     - 0
     - 810.9
     - 8.8
     - 1,754.5
     - 45.0
     - 931.2
     - 3.3
     - 1,823.3
     - 20.9
     - 0
     - proved
     - 3
   * - ``hoh_ingress``
     - d099e35
     - 1,704
     - 215.9
     - 0
     - 859.8
     - 15.8
     - 1,769.5
     - 57.3
     - 955.6
     - 4.9
     - 1,827.4
     - 27.3
     - 0
     - proved
     - 4
   * - ``hoh_fft_in_mux``
     - d099e35
     - 2,390
     - 269.9
     - 0
     - 896.3
     - 44.0
     - 1,784.1
     - 48.2
     - 972.1
     - 13.7
     - 1,835.3
     - 21.1
     - 0
     - proved
     - 4
   * - ``hoh_irq``
     - a615726
     - 229
     - 22.7
     - 0
     - 790.5
     - 16.8
     - 1,808.2
     - 32.2
     - 919.1
     - 5.8
     - 1,849.5
     - 15.2
     - 0
     - proved
     - 4
   * - ``hoh_reset_sync``
     - d099e35
     - 83
     - 3.4
     - 0
     - 910.4
     - 12.5
     - 1,851.7
     - 12.5
     - 979.3
     - 5.1
     - 1,865.6
     - 5.1
     - 0
     - proved
     - 3
   * - ``hoh_sync_2ff``
     - d099e35
     - 84
     - 3.5
     - 0
     - 907.7
     - 14.0
     - 1,851.6
     - 14.0
     - 978.2
     - 5.8
     - 1,864.9
     - 5.8
     - 0
     - proved
     - 3

Cells are standard cells without fill (tap, tie, buffer and clock-tree cells
included), area includes the macros, and every net of the units above is
routed. Every unit has its least hold slack at the fast corner. The two
synchronizers have the same hold and removal slack, because their worst hold
path is the removal check from ``rst_n``.

The window scheduler misses the port budgets in its synthesis alone by 161.8
ps at seven endpoints. Its ``loop_cmd_ready_o`` arrives 1,197 ps after the
edge, from the queue level through the ready logic, against 1,035.65 ps, and
the input ``carrier_index_i`` feeds the job generator's lag subtract behind a
carry chain. The layout's repair after the clock tree meets both, and its
worst setup slack at the slow corner is +12.6 ps at ``loop_cmd_ready_o``. A
register at that output would give it the margin that the other units have.

In every unit the worst setup path at the slow corner now ends at an output
port, against the output share of the period. The channel estimator has the
least of them, +239.6 ps from its CIR job queue's read pointer to
``chest_job_valid_o``. Its 64 ``fakeram7_256x32`` and 176
``fakeregfile_128x64`` stand in 16 columns. The cell control needed 2,860 hold
buffers after the clock tree and 1,035 after global routing, where the
earlier port timing against the ideal clock had needed 9,066.

The CP correlator (72 ``fakeram7_256x32`` and 12 ``fakeregfile_128x64``) is
placed in 12 columns with channels of 18.2 um, the window scheduler's two
macros in one column and the capture store's four in four.

The SSS detector's six ``fakeregfile_128x64`` stand in one column, the
search's 75 macros in 6 columns with channels of 31.3 um, and the FFT's 70
``fakeregfile_128x64`` and 4 ``fakeregfile_64x64`` in 8 columns with
channels of 32.5 um. The equalizer's 174 ``fakeregfile_128x64`` stand in 14
columns with channels of 23.7 um. The SSS detector meets setup alone by
726.1 ps at the slow corner, while its PSS check slope misses by 341.9 ps in
the whole scanner (Margins), where synthesis builds that sum as a ripple-carry
chain.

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
wire and clock-tree estimates of the synthesis tool, except those of the
layout table. Routed timing at both corners, recovery and removal and the
equivalence proof were run with the current constraints on all 22 units of
the layout table. The paths between units are timed for setup only in the
whole-build synthesis, with ideal clocks. Hold between units rests on the port
budgets and has no run that sees both ends.

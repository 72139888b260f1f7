Timing
======

Each shipped build is synthesized and timed as one design at the slow ASAP7
corner (RVT cells, slow NLDM libraries, RAM macros from their own Liberty
files). ``make synth`` runs every shipped build from its file list
(``rtl/hoh_scanner.f`` for ``hoh_scanner_top``, ``rtl/hoh_receiver.f`` for
``hoh_receiver_top``) at medium effort. Each build is synthesized for a clock a
tenth shorter than the real one (2,659 ps), and the netlist is then timed
again with the same constraints at the 2,959 ps clock of 337.92 MHz. The
build passes when no setup slack at 2,959 ps is negative, and ``make synth``
fails otherwise. ``make -k synth`` gets both results while a build misses the
clock. The shorter target leaves room for the wires that the estimate from
fan-out and die area misses, and for the slack that a whole build loses when
another unit changes (Margins). The hierarchy is kept for the figures by unit,
but logic is optimized across unit borders before the cells are grouped, so
the figures by unit add up to the whole. Every slack below is at 2,959 ps
unless its column says otherwise.

Every unit is also synthesized alone, with the same constraints, for 2,659 ps
and timed at 2,959 ps. ``make synth-unit`` runs all units one after another
and prints one line a unit, and ``make synth-unit UNIT=<module>`` runs one
unit at the real clock. A unit alone has a small die and short estimated
wires, so it meets the clock far more easily than inside a whole build, and a
path with less than 300 ps of slack at 2,959 ps alone is split in the RTL.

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
     - 2,959 ps, synthesized for 2,659 ps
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

Ingress
~~~~~~~

The statistics counters of the ingress (``hoh_ingress``) are advanced by
events formed from the AXI4-Stream input, which arrives late in the cycle.
Each counter holds its incremented value and its full flag in registers formed
a cycle ahead, so an event only selects the held value. The held value is
reloaded from the count plus two and not from itself plus one, because
synthesis builds an increment behind an enable as a 32-stage carry chain that
starts at the enable. The counts keep their values and cycles at the ports.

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

Each stage of the search decimator (``hoh_search_decim_stage``) registers its
product as the four partials of the signed high and unsigned low bytes of the
pair sum and the coefficient. The accumulate stage adds all four to the sum
and shifts only the partial of the two low bytes, which is exact because both
operands split at the 8 bits by which the product is truncated.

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

The reorder buffer (``hoh_fft_reorder``) holds each job's due time (modulo
2,560) in a register. Its read row is held three times, once for the count and
once for each main bank. Each bank's 20 tiles thus load a register of their
own, and the increment of the count sees none of their address pins. The two
copies carry the attribute ``keep``, because synthesis would otherwise join
equal registers. A flag registered beside the row marks row 2,559, so the next
row is a plain increment or zero. The complex multiplier (``hoh_fft_cmul``)
splits the data into a signed 7-bit high part and two unsigned 7-bit slices
and the twiddle into halves, so each of the six partials is near 8 x 9 bits.

SSS detector
~~~~~~~~~~~~

The PSS check (``hoh_sss_pss``) registers the 24 multiplies behind its six
complex products as the partials of the reference's two bytes. The ramp of the
channel passes registers its four products of base and turn as the partials
of the turn's two bytes, and the operand stage joins them. Six times each
element's subcarrier is registered beside the issue counter, so the ramp step
is a single product of the angle. The exponent difference of the antennas,
with each antenna's alignment shift, and the OR of the 36 check sums are
registered ahead of the shift pass, which reads a bound registered two cycles
ahead, so the sums must be still from the cycle before the pass starts
(``a_shift_settled``). The pass uses only the leading one of the bound, so a
negative sum enters as its shifted ones' complement, raised by one bit only
where that complement is a run of ones, and the bound needs no carry chain.
The shift choice makes its three score comparisons side by side. A term stage
registers the two lane terms of each shift apart and summed, with each slot's
group as a one-hot mask, so every check sum adds at most one registered term. It follows the fall of the check's busy flag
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
in the write stage. It divides the subcarrier bounds by the 15 MHz tap step of
three without a product. A bound v is split as 64 h + l = 3 (21 h) + (h + l),
so only the small sum h + l is divided, by a table. The subcarrier of the
current point and the pilot position in half subcarriers are kept in registers
beside the point counter, so the weight stage only subtracts. The grid
(``hoh_chan_grid``) subtracts only the low 16 bits of the window lag after the
carrier index, which arrives late in the cycle. The lag fits 16 bits when the
upper bits of the index equal those of the window's last sample, or exceed
them by one where the low half borrows, and both compares take values formed
from the window alone. The cycles per sample of the job's bandwidth are
registered a stage ahead of the lag product.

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
the twelve cycles before the measurement is reported. The delay-spread moments
(``hoh_chan_moments``) register the first moment of each lane as the partials
of the weight's two 10-bit halves, joined in the sum of the lanes.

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
before the phase decode and a job's window offset before the anchor add. Each
lower half of its split index adds and compares takes its first operand, and
the choice of its second, from registers loaded in the state before, so no
state decode or operand select lies ahead of the carry chain. The upper half
of each add is formed beside the lower half for both carries, so the next
state only selects it by the lower half's carry. The plan check
and the job check form their upper half with and without the lower half's
borrow from the same index, so the next state only selects. The identity and frequency of
a report are registered ahead of the request to the cell table.

The peak walk (``hoh_peak_match``) registers the match of a peak's position
against every entry of the carrier in a state of its own, and a waiting take
compares again. The frame-base normalizer (``hoh_frame_base``) adds the frame
multiple 2^32 F to a negative distance in a cycle of its own and over the
upper 20 bits only, which the record assembler's handshake absorbs.

Register block
~~~~~~~~~~~~~~

The register slave (``hoh_regs``) registers the direction and address of the
next access from the channels' next state. Beside them it registers one-hot
decodes of the next address: the region and the pilot-table cell in the slave,
and the register (and cell) in each register block. Both channels' addresses
are decoded, and the direction picks one decode just before its register. Each
block's read data is an OR of its selected words and is zero for an unknown
register, so the read data register does not wait for the error, and a read
goes to a table on ``table_ok`` alone. The engine reads all of these only
while idle, where they equal the choice from the channels, so accesses keep
their order and timing (``write_choice_a``, ``access_address_a``,
``read_error_data_a``, ``read_table_a``).

Equalizer
~~~~~~~~~

Each symbol buffer has its own RAM with its own enable and address registers.
The 2x2 solver (``hoh_eq_mimo``) registers its element input, which fans out to
24 multipliers, each element product as the partials of its second operand's
two bytes, and each product of the solve as the four products of the halves of
both operands. The normalization stage registers the cross term and its
negative, and the second layer and the square of the cross term take the
negative, so that no register of the cross term feeds more than three products.
The terms of each determinant and numerator are summed as upper and lower
partial sums, which are joined a stage later. The reciprocal (``hoh_eq_recip``)
looks up its seed in the normalization stage, splits its Newton step over two
stages and its output product into the partials of the reciprocal's upper and
lower nine bits, and takes the output shift in two stages. Nothing downstream
depends on the solver's latency.

The pilot power (``hoh_eq_pilots``) registers each pilot at its input, so no
multiplier follows the input port, and then registers its square as three
partials of the bytes of both parts (the squares of the high bytes, the cross
products and the squares of the low bytes). The partials are joined in the add
into the sums. It keeps each antenna's sum in 32 low bits, the carry of their
last add and the high bits, which take that carry with the next pilot or when
the sum is read. Each antenna has its own registered enables. The sum of both
antennas takes its order and shift from the exponents while the last square is
joined. It then aligns the powers and sums their high halves with and without
a carry, so only the add of the low halves and the choice of the high sum lie
before the dB conversion. These three stages lie between the last pilot of a
reference symbol and the dB conversion. The reader (``hoh_eq_reader``)
registers its frequency interpolation product as the partials of the fraction's
four nibbles, joined with the left pilot in a stage of its own. Its time
interpolation registers the partials of the weight's two bytes, which the
output stage adds to the earlier estimate, so the splits add nothing to the
reader's latency. The weight's base-4 digits are registered one-hot a stage
ahead of the partials, together with three times each channel difference. Each
partial is then the sum of four selected multiples of the difference, and no
logic lies between the digit registers and the selects that every partial
reads. The reader forms a symbol's noise term in five set-up states, picking
the exp2 entry from a registered row of eight.

Results
-------

The figures of both builds come from one run of ``make synth`` on the RTL of
7d6195a, at its defaults: medium effort, four threads, synthesized for
2,659 ps and timed at 2,959 ps. The run took 10 minutes for both builds on eight cores shared
with other work. Synthesis gives the same netlist for the same inputs and
options, and one thread gives the same netlist as four, so two runs differ
only where the RTL differs. A change in one unit still moves paths in other
units by up to a few hundred picoseconds, because it changes the die area
from which every wire is estimated (Margins). The effort ``high`` builds at
medium effort as well and keeps the netlist that its own estimate of the
placed design rates better, in several times the run time. It is not used
for the figures.

The tables give each unit's worst setup slack at 2,959 ps at its own
endpoints (register and macro inputs, and the output ports for the top), its
cells and area, its RAM macros and the bits they hold. A unit with several
copies is counted once with all its copies. Cells and area include the
macros. Register arrays that synthesis builds from flip-flops count as cells,
not as memory bits. The wrappers (``hoh_ofdmrx_core`` and the ``hoh_core_*``
modules) hold no logic in the RTL. Their rows count the gates, mostly
inverters, that synthesis forms across unit borders and leaves at the
wrapper's level. They have no registers, so they have no endpoints of their
own.

Scanner
~~~~~~~

The whole scanner meets the clock by 191.2 ps, with the port budgets and the
40 ps setup uncertainty above, and no endpoint fails. Its worst path ends at
the loop parameter store of the window scheduler
(``u_sched/u_loop_params/params_q``). No endpoint has less than 150 ps. At the
2,659 ps that it was synthesized for, the worst slack is -108.8 ps. Synthesis'
own estimate of the placed design misses the 2,659 ps that it was synthesized
for by 38 ps, which leaves 262 ps at 2,959 ps. The design has 1,212,182 cells,
281,751 of them registers, on an area of 419,602.8 um2, with 593 RAM macros
holding 5,841,664 bits. The measurement link keeps no cells of its own in the
scanner, because its registers feed only the equalizer, and its few gates are
grouped with their neighbours.

.. list-table:: Whole scanner by unit, ``make synth``, RTL of 7d6195a
   :header-rows: 1
   :widths: 34 12 11 11 9 13

   * - Unit
     - Slack (ps)
     - Cells
     - Area (um2)
     - Macros
     - Memory bits
   * - ``hoh_capture_ram`` x 4
     - +1,659.6
     - 5,820
     - 54,534
     - 16
     - 1,277,952
   * - ``hoh_carrier_state`` x 2
     - +2,006.4
     - 241
     - 52
     - 0
     - 0
   * - ``hoh_cell_ctrl``
     - +285.7
     - 102,068
     - 17,500
     - 0
     - 0
   * - ``hoh_chan_est``
     - +211.5
     - 174,514
     - 97,980
     - 240
     - 1,966,080
   * - ``hoh_core_carrier`` (its own cells) x 2
     - untimed
     - 4,954
     - 323
     - 0
     - 0
   * - ``hoh_core_control`` (its own cells)
     - untimed
     - 622
     - 50
     - 0
     - 0
   * - ``hoh_core_measure`` (its own cells)
     - untimed
     - 45
     - 2
     - 0
     - 0
   * - ``hoh_core_windows`` (its own cells)
     - untimed
     - 217
     - 10
     - 0
     - 0
   * - ``hoh_cp_corr``
     - +221.6
     - 105,917
     - 45,214
     - 84
     - 688,128
   * - ``hoh_cycle_count``
     - +1,750.4
     - 94
     - 19
     - 0
     - 0
   * - ``hoh_fft``
     - +389.5
     - 111,321
     - 36,881
     - 75
     - 593,920
   * - ``hoh_fft_in_mux``
     - +2,458.2
     - 595
     - 117
     - 0
     - 0
   * - ``hoh_ingress`` x 4
     - +552.2
     - 5,662
     - 996
     - 0
     - 0
   * - ``hoh_ofdmrx_core`` (its own cells)
     - untimed
     - 5,479
     - 525
     - 0
     - 0
   * - ``hoh_post_fft``
     - +444.9
     - 32,197
     - 5,308
     - 0
     - 0
   * - ``hoh_pss_gen``
     - +1,037.3
     - 25,583
     - 3,830
     - 0
     - 0
   * - ``hoh_pss_search`` x 2
     - +195.0
     - 157,598
     - 76,338
     - 150
     - 1,228,800
   * - ``hoh_regs``
     - +360.3
     - 19,171
     - 3,224
     - 0
     - 0
   * - ``hoh_report_dma``
     - +943.7
     - 11,175
     - 2,760
     - 12
     - 17,664
   * - ``hoh_reset_sync``
     - +2,776.7
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_scanner_top`` (ports and top level)
     - +393.7
     - 675
     - 78
     - 0
     - 0
   * - ``hoh_scheduler_link``
     - +1,072.3
     - 4
     - 1
     - 0
     - 0
   * - ``hoh_search_decim`` x 4
     - +579.1
     - 89,416
     - 16,872
     - 0
     - 0
   * - ``hoh_sss_detect``
     - +218.8
     - 220,911
     - 33,683
     - 6
     - 49,152
   * - ``hoh_sync_2ff`` (PPS)
     - +1,813.4
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_timebase`` x 2
     - +1,456.2
     - 2,328
     - 425
     - 0
     - 0
   * - ``hoh_track_loop``
     - +283.6
     - 20,154
     - 3,895
     - 8
     - 11,776
   * - ``hoh_window_reader``
     - +220.5
     - 23,356
     - 3,815
     - 0
     - 0
   * - ``hoh_window_sched``
     - +191.2
     - 92,059
     - 15,168
     - 2
     - 8,192

Receiver
~~~~~~~~

The whole receiver meets the clock by 78.1 ps with the same constraints and
RTL, and no endpoint fails. Its worst paths end at the sum of the PSS check in
the SSS detector (``u_sss/u_pss/combined_q``), which holds the 20 endpoints
under 150 ps. At 2,659 ps the worst slack is -221.9 ps. Synthesis' own
estimate of the placed design meets the 2,659 ps that it was synthesized for
with 9 ps to spare, so 309 ps at 2,959 ps. The design has 1,028,070 cells,
236,412 of them registers, on an area of 343,092.8 um2, with 544 RAM macros
holding 4,920,576 bits.

.. list-table:: Whole receiver by unit, ``make synth``, RTL of 7d6195a
   :header-rows: 1
   :widths: 34 12 11 11 9 13

   * - Unit
     - Slack (ps)
     - Cells
     - Area (um2)
     - Macros
     - Memory bits
   * - ``hoh_capture_ram`` x 2
     - +1,477.0
     - 2,921
     - 27,267
     - 8
     - 638,976
   * - ``hoh_carrier_state``
     - +2,118.7
     - 119
     - 26
     - 0
     - 0
   * - ``hoh_cell_ctrl``
     - +196.3
     - 39,652
     - 7,102
     - 0
     - 0
   * - ``hoh_chan_est``
     - +229.2
     - 129,423
     - 51,183
     - 108
     - 884,736
   * - ``hoh_core_carrier`` (its own cells)
     - untimed
     - 223
     - 13
     - 0
     - 0
   * - ``hoh_core_control`` (its own cells)
     - untimed
     - 325
     - 21
     - 0
     - 0
   * - ``hoh_core_measure`` (its own cells)
     - untimed
     - 127
     - 6
     - 0
     - 0
   * - ``hoh_core_windows`` (its own cells)
     - untimed
     - 325
     - 15
     - 0
     - 0
   * - ``hoh_cp_corr``
     - +389.1
     - 105,792
     - 45,194
     - 84
     - 688,128
   * - ``hoh_cycle_count``
     - +1,594.8
     - 92
     - 19
     - 0
     - 0
   * - ``hoh_equalizer``
     - +154.5
     - 105,670
     - 63,682
     - 174
     - 1,425,408
   * - ``hoh_fft``
     - +378.1
     - 109,961
     - 36,822
     - 75
     - 593,920
   * - ``hoh_fft_in_mux``
     - +2,458.9
     - 598
     - 117
     - 0
     - 0
   * - ``hoh_ingress`` x 2
     - +699.6
     - 2,910
     - 502
     - 0
     - 0
   * - ``hoh_measure_link``
     - +2,300.6
     - 67
     - 25
     - 0
     - 0
   * - ``hoh_ofdmrx_core`` (its own cells)
     - untimed
     - 4,455
     - 380
     - 0
     - 0
   * - ``hoh_post_fft``
     - +443.9
     - 32,400
     - 5,297
     - 0
     - 0
   * - ``hoh_pss_gen``
     - +1,105.4
     - 22,919
     - 3,429
     - 0
     - 0
   * - ``hoh_pss_search``
     - +160.7
     - 78,961
     - 38,221
     - 75
     - 614,400
   * - ``hoh_receiver_top`` (ports and top level)
     - +478.5
     - 716
     - 71
     - 0
     - 0
   * - ``hoh_regs``
     - +498.8
     - 9,387
     - 1,586
     - 0
     - 0
   * - ``hoh_report_dma``
     - +1,007.7
     - 11,039
     - 2,766
     - 12
     - 17,664
   * - ``hoh_reset_sync``
     - +2,776.7
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_scheduler_link``
     - +814.6
     - 6
     - 1
     - 0
     - 0
   * - ``hoh_search_decim`` x 2
     - +551.4
     - 44,652
     - 8,437
     - 0
     - 0
   * - ``hoh_sss_detect``
     - +78.1
     - 220,204
     - 33,647
     - 6
     - 49,152
   * - ``hoh_sync_2ff`` (PPS)
     - +1,813.4
     - 3
     - 1
     - 0
     - 0
   * - ``hoh_timebase``
     - +1,292.2
     - 1,154
     - 211
     - 0
     - 0
   * - ``hoh_track_loop``
     - +369.2
     - 17,188
     - 2,775
     - 0
     - 0
   * - ``hoh_window_reader``
     - +420.1
     - 22,977
     - 3,762
     - 0
     - 0
   * - ``hoh_window_sched``
     - +201.4
     - 63,801
     - 10,517
     - 2
     - 8,192

Units alone
~~~~~~~~~~~

The run over every unit was last made on the RTL of 9cb3683 with the earlier
port budgets, a quarter period at every port and 20 ps minimum. The search
decimator's row comes from ``make synth-unit UNIT=hoh_search_decim`` at both
periods on the RTL of be38010, with its band stage. In that run every unit met
2,659 ps, the least slack was in the CP correlator (+153.7 ps, a cross sum of
its sliding window) and the FFT (+156.1 ps, a read enable of the reorder
buffer's macros), and no unit had less than 300 ps of slack at 2,959 ps. The
run has not been repeated on the current RTL or with the budgets above.

On the RTL of 60030b6 and with the budgets above, the window scheduler alone
(``make synth-unit UNIT=hoh_window_sched SYNTH_EFFORT=medium``) misses its
output budget by 146.9 ps at ``loop_cmd_ready_o``, which is formed in the
cycle of the EDF queue's start decision. The whole builds time that path to
the tracking loop and meet it (known issues, ``sched_ready_output``).

.. list-table:: Units alone, ``make synth-unit SYNTH_EFFORT=medium``, RTL of 9cb3683 (search decimator be38010)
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

The carrier state, cycle count, measurement link and scheduler link were synthesized
alone on the RTL of a4ba0f7 with the budgets above. Each meets 2,659 ps, and
none has an output that arrives 300 ps or more after the clock edge.

.. list-table:: Units alone, ``make synth-unit UNIT=<module> SYNTH_EFFORT=medium SYNTH_PERIOD=2659 SYNTH_CHECK_PERIOD=2959``, RTL of a4ba0f7
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Unit
     - Slack at 2,659 ps (ps)
     - Slack at 2,959 ps (ps)
     - Cells
     - Area (um2)
   * - ``hoh_carrier_state``
     - +817.3
     - +922.3
     - 161
     - 28.1
   * - ``hoh_cycle_count``
     - +817.6
     - +922.6
     - 156
     - 21.6
   * - ``hoh_measure_link``
     - +837.9
     - +942.9
     - 149
     - 28.9
   * - ``hoh_scheduler_link``
     - +673.8
     - +778.8
     - 309
     - 35.5

Unit outputs
------------

A unit's outputs to another unit are to leave a register, or a small
multiplexer of registers, so that a path that meets in the unit alone is not
lengthened by logic in the unit that reads it. The run over every unit lists
each output that arrives 300 ps or more after the clock edge in the unit
alone. Such an output is registered, or given here as an exception with its
reason.

The run over every unit of the table above (RTL of 9cb3683, earlier port
budgets) lists outputs in ten of the 21 units. Most of them are handshakes
that follow an input of the same cycle, a ready that drops with the reset
input or a valid that is gated by a carrier's enable, and their arrival
includes the quarter period of input delay of that run. With the budgets
above a unit alone no longer times these paths, and only the whole build
does. The others are data outputs that leave a register through a select or
a small sum, which must arrive within 0.35 of the period (1,035.65 ps).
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
outputs is registered or given an exception with its reason, so the rule is
not met (known issues, ``unit_outputs``).

Margins
-------

Slack in a whole build moves when another unit changes, because the die area
sets every estimated wire and synthesis builds a sum as a ripple chain where
it finds time for one. Between runs of builds that differ in one unit, paths
elsewhere have moved by up to about 150 ps. The builds are therefore
synthesized for a clock a tenth short, and the paths that came within 150 ps
at 2,959 ps in earlier runs of the builds were split or given registers of
their own (Pipelining for the clock). In the run above the scanner has no
endpoint within 150 ps. The receiver has 20, all in the sum of
the SSS detector's PSS check (``combined_q``, +78.1 ps at the worst). A path
within about 150 ps can still fail after an RTL change in another unit, so
both builds must be run again after every change (known issues,
``build_margins``).

.. list-table:: Least slack of the nearest units, ``make synth``, RTL of 7d6195a
   :header-rows: 1
   :widths: 50 25 25

   * - Unit, path (endpoint)
     - Scanner (ps)
     - Receiver (ps)
   * - SSS detector, PSS check sum (``combined_q``) in the receiver, ramp
       partials (``ramp_low_q``) in the scanner
     - +218.8
     - +78.1
   * - Equalizer, solver's matched element (``e_match_q``)
     - not in the build
     - +154.5
   * - Search, correlator products (``product_q``)
     - +195.0
     - +160.7
   * - Window scheduler, loop parameter store (``params_q``) in the scanner,
       job generator (``diff_lo_q``) in the receiver
     - +191.2
     - +201.4
   * - Cell control, peak walk (``rem_q``) in the scanner, confirmation
       sequencer (``effective_q``) in the receiver
     - +285.7
     - +196.3
   * - Channel estimator, grid expansion (``p3_re_high_q``)
     - +211.5
     - +229.2

Layout
------

The layout is run unit by unit, because each build has about a million cells,
far past what one layout of the whole design can take. ``make pnr`` lays out
every unit of ``PNR_UNITS`` one after another, largest first by cells in
synthesis: the 25 units of synthesis and ``hoh_irq``, which is also laid out
on its own. ``make pnr-unit UNIT=<module>`` lays out one unit. ``make pnr``
then runs the synthesized netlist of each build through reset and the
scanner's netlist through ``top_smoke`` (Gate-level runs). Every unit is
synthesized alone at 2,959 ps and taken through floorplan, placement, clock
tree, routing and the final reports of the ASAP7 flow from one configuration
(``syn/config.mk``, with the unit as ``UNIT``) and
the constraints above. A unit alone takes its default parameters, which are
the scanner's sizes (two carriers, eight cells each), so the receiver's
smaller copies of the shared units are not laid out apart. The two
synchronizers (``hoh_sync_2ff``, ``hoh_reset_sync``) have five cells, too few
for a core that holds one pitch of the power straps, so they get a fixed core
of 10 um. The buffers of the 673 ports of the scheduler link take more room
than its own cells, so it is floorplanned at 20 % core utilization.

The two tops, the core and its four groups (``hoh_core_carrier``,
``hoh_core_windows``, ``hoh_core_measure`` and ``hoh_core_control``) hold
instances, the nets between them, slices, joins and constant ties, and no logic
of their own, so every gate of a build lies in a unit of the table. The small
functions between the groups sit in four units: the carrier state (the stop
lines of a carrier's units and its last published index with its wraps), the
cycle count, the scheduler link (backoff limit, serving flag outside TRACK,
deadline drops by carrier and the turn of the loop-command port) and the
measurement link (the serving cell's SINR from the record stream, SSS
smoothing, pilot and snapshot requests). Each unit holds registers of its own,
because a unit alone does not time setup from an input to an output and must
still report a setup and a recovery path, so the combinational parts share a
unit with the registers nearest their data. Their paths from port to port are
timed for setup in the whole builds only, and for hold, routing and
equivalence in the unit's layout. A field that would only pass through a unit
is joined in the core instead, because a path of no delay from port to port
cannot meet the 40 ps output hold within the layout's limit on hold buffers.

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
channels. With both, every unit routes with no violation (Results).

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
above. The RTL column gives the commit whose RTL each netlist was synthesized
from. ``make pnr-rtl-check`` writes the reference that each row's proof read
again, from the RTL of the row's commit and from the tree, with every package
and library module that the unit uses, and fails where the two differ or where
the constraints or layout scripts have changed since that commit. Every row
passes it on the current tree, so each row stands for the current RTL of its
unit. Every row is a complete layout, with no engineering change order or
metal fix. The run time is the wall time of ``make pnr-unit
PNR_CORES=2``, with the unit's synthesis and the proof, while one to four
other layouts and other runs shared the machine. The channel estimator's row
was laid out again from the netlist of the synthesis before it
(``PNR_SYNTH=no``), so its run time adds the 3.7 minutes of that synthesis.

.. list-table:: ``make pnr-unit PNR_CORES=2``, slack in ps at 2,959 ps, RTL as given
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
     - 0492efc
     - 369,290
     - 111,243.0
     - 240
     - 154.9
     - 93.7
     - 593.3
     - 137.0
     - 604.9
     - 42.7
     - 1,242.3
     - 69.6
     - 0
     - proved
     - 49
   * - ``hoh_cell_ctrl``
     - 1659cdf
     - 133,117
     - 19,708.1
     - 0
     - 480.2
     - 22.2
     - 1,069.2
     - 65.7
     - 768.8
     - 6.9
     - 1,482.1
     - 33.9
     - 0
     - proved
     - 12
   * - ``hoh_track_loop``
     - 60030b6
     - 28,083
     - 4,565.8
     - 8
     - 667.9
     - 21.2
     - 1,410.7
     - 66.5
     - 853.2
     - 4.4
     - 1,661.2
     - 32.1
     - 0
     - proved
     - 10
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
     - b50f1f9
     - 263,101
     - 37,198.3
     - 6
     - 765.6
     - 36.8
     - 1,151.4
     - 248.9
     - 901.8
     - 14.1
     - 1,512.8
     - 116.4
     - 0
     - proved
     - 21
   * - ``hoh_equalizer``
     - 61f8697
     - 213,254
     - 70,725.8
     - 174
     - 792.7
     - 36.7
     - 1,150.3
     - 91.1
     - 915.1
     - 17.5
     - 1,500.3
     - 50.0
     - 0
     - proved
     - 16
   * - ``hoh_fft``
     - 2dc709c
     - 166,565
     - 41,013.7
     - 75
     - 834.6
     - 42.4
     - 1,170.7
     - 42.4
     - 941.5
     - 10.6
     - 1,530.1
     - 28.4
     - 0
     - proved
     - 13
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
     - 5cad459
     - 149,538
     - 47,521.2
     - 84
     - 820.8
     - 8.7
     - 978.8
     - 85.1
     - 936.8
     - 9.8
     - 1,430.2
     - 45.1
     - 0
     - proved
     - 9
   * - ``hoh_window_sched``
     - 38ecc33
     - 115,881
     - 17,097.8
     - 2
     - 28.3
     - 17.0
     - 998.9
     - 76.2
     - 538.9
     - 10.1
     - 1,446.9
     - 39.6
     - 0
     - proved
     - 27
   * - ``hoh_pss_gen``
     - 548decd
     - 68,088
     - 9,481.8
     - 0
     - 705.7
     - 53.2
     - 1,457.9
     - 92.5
     - 866.8
     - 19.0
     - 1,676.0
     - 37.8
     - 0
     - proved
     - 4
   * - ``hoh_post_fft``
     - 548decd
     - 45,744
     - 6,170.9
     - 0
     - 862.9
     - 28.8
     - 1,415.9
     - 46.0
     - 955.0
     - 6.5
     - 1,654.1
     - 22.2
     - 0
     - proved
     - 6
   * - ``hoh_window_reader``
     - 60030b6
     - 32,887
     - 4,526.6
     - 0
     - 868.0
     - 25.8
     - 1,198.6
     - 38.3
     - 958.0
     - 7.4
     - 1,555.4
     - 20.2
     - 0
     - proved
     - 4
   * - ``hoh_search_decim``
     - cddd270
     - 32,542
     - 4,922.0
     - 0
     - 881.1
     - 20.5
     - 1,141.1
     - 39.8
     - 965.7
     - 6.7
     - 1,521.3
     - 20.2
     - 0
     - proved
     - 3
   * - ``hoh_regs``
     - 131c00e
     - 29,173
     - 3,891.9
     - 0
     - 618.8
     - 38.8
     - 1,202.5
     - 39.9
     - 842.3
     - 17.3
     - 1,559.4
     - 17.6
     - 0
     - proved
     - 9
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
     - 9f41b7b
     - 2,333
     - 303.2
     - 0
     - 837.9
     - 14.2
     - 1,586.9
     - 44.4
     - 944.2
     - 4.7
     - 1,740.2
     - 25.4
     - 0
     - proved
     - 2
   * - ``hoh_fft_in_mux``
     - 548decd
     - 2,418
     - 274.2
     - 0
     - 894.0
     - 38.2
     - 1,711.7
     - 38.2
     - 971.0
     - 13.0
     - 1,798.5
     - 21.0
     - 0
     - proved
     - 2
   * - ``hoh_scheduler_link``
     - cef5869
     - 1,297
     - 103.1
     - 0
     - 699.6
     - 15.2
     - 1,854.6
     - 15.2
     - 872.3
     - 4.8
     - 1,868.5
     - 4.8
     - 0
     - proved
     - 2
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
   * - ``hoh_carrier_state``
     - a4ba0f7
     - 341
     - 38.4
     - 0
     - 883.0
     - 22.8
     - 1,733.8
     - 22.8
     - 965.8
     - 9.0
     - 1,816.3
     - 12.4
     - 0
     - proved
     - 3
   * - ``hoh_cycle_count``
     - a4ba0f7
     - 233
     - 25.2
     - 0
     - 868.9
     - 30.4
     - 1,815.9
     - 30.4
     - 959.5
     - 16.0
     - 1,851.3
     - 16.0
     - 0
     - proved
     - 4
   * - ``hoh_measure_link``
     - a4ba0f7
     - 467
     - 50.3
     - 0
     - 896.2
     - 13.0
     - 1,777.0
     - 37.2
     - 972.5
     - 4.4
     - 1,836.0
     - 21.7
     - 0
     - proved
     - 3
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
routed. The CP correlator has its least hold slack at the slow corner, and
every other unit at the fast corner. The two synchronizers and the scheduler
link have the same hold and removal slack, because their worst hold path is
the removal check from ``rst_n``.

A run of ``make synth`` and then ``make pnr`` on the RTL of 7d6195a laid out
the SSS detector and the channel estimator again with the figures of their
rows, and proved the SSS detector equal. The channel estimator's proof ran out
of its wall budget of 1,800 s while the machine also ran the CI tests, so the
unit failed in that run, and the run stopped at the next units because the
disk was full. That run has not been repeated, so ``make pnr`` has not passed
whole on the current tree, and each row above comes from its own ``make
pnr-unit`` (known issues, ``pnr_whole_run``).

Over the 26 units the least slack is +28.3 ps for setup (window scheduler,
slow corner), +2.7 ps for hold (report DMA, fast corner), +593.3 ps for
recovery (channel estimator, slow corner) and +4.8 ps for removal (scheduler
link, fast corner).

The window scheduler forms ``loop_cmd_ready_o`` in the cycle of the EDF
queue's start decision, and its synthesis alone misses the output budget there
(Units alone). Its layout therefore sets the repair after the clock tree to aim
60 ps past the clock (``SETUP_SLACK_MARGIN`` in ``syn/config.mk``, for that
unit alone), because routing takes back what that repair gains at this output.
Without that margin a layout on the RTL of 60030b6 (``make pnr-unit
UNIT=hoh_window_sched``) missed by 25.1 ps at the output.

The register block takes status inputs such as the PPS captures straight into
its capture registers, so its worst hold paths start at a port. Its layout sets
the hold repair after the clock tree to aim 20 ps past hold
(``HOLD_SLACK_MARGIN`` in ``syn/config.mk``, for that unit alone). Without that
margin a layout on the RTL of 12e74f4 (``make pnr-unit UNIT=hoh_regs``) missed
hold at the fast corner by 1.2 ps, from ``timebase_pps_index_i`` into a PPS
capture register.

The channel estimator's RAM macros take the clock early on the tree and the
registers of their read data late, by up to about 400 ps. Detailed routing
took about 30 ps back from the hold that the repair after global routing left
on those paths, so a layout on the RTL of 0492efc missed hold at the slow
corner by 10.1 ps with no margin and by 0.1 ps with a margin of 30 ps, each
time at a read register of the LS tables. Its repairs therefore aim 70 ps past
the hold check (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``, for that unit
alone).

The channel estimator's 64 ``fakeram7_256x32`` and 176 ``fakeregfile_128x64``
stand in 16 columns. The CP correlator (72 ``fakeram7_256x32`` and 12
``fakeregfile_128x64``) is placed in 12 columns with channels of 18.2 um, the
search's 75 macros in 6 columns with channels of 31.3 um, the window
scheduler's two macros in one column and the capture store's four in four.
The SSS detector's six ``fakeregfile_128x64`` stand in one column, and the
equalizer's 174 ``fakeregfile_128x64`` in 14 columns. The SSS detector meets
setup by 765.6 ps in its layout and by 78.1 ps in the whole receiver
(Margins), whose wires are estimated from the area of the whole design.

Gate-level runs
---------------

``make gate-reset-scanner`` and ``make gate-reset-receiver`` run the
synthesized netlist of each build (``make synth``) from unknown values in every register and macro, with
the cell models of the ASAP7 kit and no delays. Every input is held at a known
idle value and reset is asserted for 32 cycles. On the netlists of the RTL of
60030b6, every control output (the ready, valid and interrupt outputs of every
port) is known at the end of reset and in each of the 512 cycles after it, in
both builds. The simulation takes 22.5 CPU seconds (scanner) and 32.4 CPU
seconds (receiver). On the scanner's netlist of the RTL of e02d2af, the same
bench with reset never asserted fails, with the control outputs unknown in
every cycle.

``make gate-smoke-scanner`` runs the directed test ``top_smoke`` (test plan,
Top-level testbench) on the scanner's netlist in the same way, from unknown
values and without delays. The monitors that read RTL signals are left out,
and the carrier is fed for 429 beats instead of 5,000. On the scanner's
netlist of the RTL of 60030b6 it passed in 95,480 cycles and 971 CPU
seconds, about 100 cycles a CPU second. The run covers the outputs in
reset, the first access after it, reset values and slave errors, the PSS
replicas and their interrupt, carrier 0 at 1.4 MHz with its ``tready``, a PPS
capture past the carry of the sample index, the index and stream counters,
and the stop of the carrier.

No PSS reaches the searcher in that run, so it takes no search, confirmation,
tracking, record or DMA write through the netlist, and carrier 1 and the other
bandwidths stay idle. The shortest top-level test of the scanner that writes
records (``top_late_command``, in the test plan's table of ``make test``) runs
869,507 cycles, which would take about 2.4 CPU hours at the rate above.
The receiver's netlist runs no top-level test. The netlist runs were made on
the RTL of 60030b6 and have not been repeated on a synthesis of the current
tree, whose RTL has changed since in several units.

What was not run
----------------

The figures by build and by unit above come from synthesis alone, with the
wire and clock-tree estimates of the synthesis tool, except those of the
layout table. Routed timing at both corners, recovery and removal and the
equivalence proof were run with the current constraints on all 26 units of the
layout table. The run over every unit alone has not been repeated on the
current RTL or with the current port budgets (Units alone). The paths between
units are timed for setup only in the whole-build synthesis, with ideal
clocks. Hold between units rests on the port budgets and has no run that sees
both ends.

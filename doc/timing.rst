Timing
======

Every unit top is synthesized on its own at the slow ASAP7 corner (RVT cells,
slow NLDM libraries, RAM macros from their own Liberty files) against the
2,959 ps clock of 337.92 MHz. The constraints in ``syn/hoh_unit.sdc`` give
every data port an input and an output delay of a quarter period, so a path
from a port to a port has half the period left. The reset is cut from these
runs, because it is not buffered before placement. ``make synth-unit
UNIT=<module>`` runs one unit and prints its worst setup slack, its cell count
and its area.

Results
-------

Area is in square micrometres and includes the RAM macros, whose share is
given in the last column. The cell count includes the macros too. The FFT
engine has its own figures in the FFT manual.

.. list-table:: Worst setup slack at the slow corner, 2,959 ps clock
   :header-rows: 1
   :widths: 20 12 11 11 11 11 24

   * - Unit
     - Slack (ps)
     - Cells
     - Registers
     - Area
     - Of it macros
     - Measured by
   * - ``hoh_timebase``
     - +1,444.8
     - 1,483
     - 347
     - 235
     - 0
     - ``make synth-unit UNIT=hoh_timebase``
   * - ``hoh_ingress``
     - +1,408.8
     - 1,295
     - 294
     - 196
     - 0
     - ``make synth-unit UNIT=hoh_ingress``
   * - ``hoh_capture_ram``
     - +1,907.3
     - 1,807
     - 325
     - 13,660
     - 13,415
     - ``make synth-unit UNIT=hoh_capture_ram``
   * - ``hoh_search_decim``
     - +1,545.5
     - 22,001
     - 4,548
     - 3,652
     - 0
     - ``make synth-unit UNIT=hoh_search_decim``
   * - ``hoh_pss_gen``
     - +1,239.1
     - 35,871
     - 8,606
     - 5,345
     - 0
     - ``make synth-unit UNIT=hoh_pss_gen``
   * - ``hoh_pss_search``
     - +1,440.0
     - 88,777
     - 17,219
     - 39,153
     - 25,799
     - ``make synth-unit UNIT=hoh_pss_search``
   * - ``hoh_window_sched``
     - +864.9
     - 91,077
     - 17,831
     - 14,584
     - 459
     - ``make synth-unit UNIT=hoh_window_sched``
   * - ``hoh_window_reader``
     - +1,927.6
     - 30,381
     - 4,124
     - 4,494
     - 0
     - ``make synth-unit UNIT=hoh_window_reader``
   * - ``hoh_post_fft``
     - +1,776.6
     - 44,707
     - 8,758
     - 6,383
     - 0
     - ``make synth-unit UNIT=hoh_post_fft``
   * - ``hoh_cp_corr``
     - +352.4
     - 96,233
     - 18,483
     - 99,980
     - 85,859
     - ``make synth-unit UNIT=hoh_cp_corr``
   * - ``hoh_sss_detect``
     - +1,094.4
     - 192,969
     - 36,282
     - 29,766
     - 1,651
     - ``make synth-unit UNIT=hoh_sss_detect``
   * - ``hoh_track_loop``
     - +1,582.3
     - 18,551
     - 3,763
     - 3,176
     - 495
     - ``make synth-unit UNIT=hoh_track_loop``
   * - ``hoh_cell_ctrl``
     - +674.9
     - 84,776
     - 21,110
     - 14,298
     - 0
     - ``make synth-unit UNIT=hoh_cell_ctrl``
   * - ``hoh_regs``
     - +1,346.8
     - 22,299
     - 4,997
     - 3,571
     - 0
     - ``make synth-unit UNIT=hoh_regs``
   * - ``hoh_report_dma``
     - +1,252.6
     - 10,208
     - 2,919
     - 2,627
     - 989
     - ``make synth-unit UNIT=hoh_report_dma``
   * - ``hoh_irq``
     - +2,042.9
     - 108
     - 24
     - 16
     - 0
     - ``make synth-unit UNIT=hoh_irq``

In every unit but the CP correlator the worst path begins or ends at a port,
where the quarter-period port delay takes its share. In ``hoh_cp_corr`` it runs
from the vectoring pipeline's valid flags to an accumulator RAM address.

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

What was not run
----------------

These figures come from synthesis alone, with the wire and clock-tree
estimates of the synthesis tool. No layout was run, so there is no routed
timing, and no hold or fast-corner check was made. The units were timed one
at a time, so no path that crosses from one unit to another has been timed,
and there has been no run of the whole chip. The reset tree and its recovery
timing are not covered.

package hoh_tb_pkg;
  import hoh_pkg::*;
  import hoh_tb_regs_pkg::*;

  // one clock period in simulation time units, read as picoseconds
  localparam int unsigned CLOCK_PERIOD = 2960;
  localparam longint unsigned INDEX_MASK = (64'd1 << INDEX_W) - 1;
  localparam int unsigned RESET_SYNC_EDGES = 2;
  localparam int unsigned PPS_SYNC_DELAY = 2;

  // scoreboard tolerances against the model, in record units
  localparam longint TOL_FRAME_Q8 = 16;
  localparam longint TOL_FREQ_Q16 = 656;
  localparam longint TOL_FREQ_WORD = 1 << 20;
  localparam longint TOL_RS_POWER = 256;
  localparam longint TOL_NOISE = 384;
  localparam longint TOL_SINR = 384;
  localparam longint TOL_DELAY_SPREAD = 64;
  // Below 5 dB the spread moves by more than its tolerance for a 1 % change of its threshold.
  localparam longint SPREAD_MIN_SINR = 5 * 256;
  localparam longint TOL_TIMING_ERROR = 16;
  localparam longint TOL_FREQ_ERROR = 656;
  localparam longint TOL_LATENCY_CYCLES = 0;

  // A record without a measurement must move on from the cell's previous record by the loop rates.
  // The design's and the model's rates can part only by the integral gain times the difference of
  // the errors each reported, so the step is held to that bound plus the rounding of both records.
  localparam longint TOL_COAST_STEP = 2;
  localparam real LOOP_KI_MAX = real'((HOH_DLL_ACQ_RESET >> 16) > (HOH_FLL_ACQ_RESET >> 16)
                                      ? (HOH_DLL_ACQ_RESET >> 16) : (HOH_FLL_ACQ_RESET >> 16)) / 65536.0;

  // scoreboard tolerances against the planted truth, per record after lock
  localparam real TRUTH_FRAME_Q8 = 256.0;
  localparam real TRUTH_FREQ_Q16 = 3277.0;

  // reset values of LOCK_WINDOWS, LOCK_ERRORS and LOCK_SINR
  localparam int LOCK_SLOTS = (HOH_LOCK_WINDOWS_RESET >> HOH_LOCK_SLOTS_SHIFT) & HOH_LOCK_SLOTS_MASK;
  localparam int UNLOCK_SLOTS = (HOH_LOCK_WINDOWS_RESET >> HOH_UNLOCK_SLOTS_SHIFT) & HOH_UNLOCK_SLOTS_MASK;
  localparam int LOCK_TIMING_Q8 = (HOH_LOCK_ERRORS_RESET >> HOH_LOCK_TIMING_SHIFT) & HOH_LOCK_TIMING_MASK;
  localparam int LOCK_FREQ_Q16 = (HOH_LOCK_ERRORS_RESET >> HOH_LOCK_FREQ_SHIFT) & HOH_LOCK_FREQ_MASK;
  localparam int LOCK_SINR_Q8 = 0;

  // requirement targets, RMS over the records after lock
  localparam real TARGET_TIMING_RMS_SINGLE = 1.0 / 16.0;
  localparam real TARGET_TIMING_RMS_MULTIPATH = 1.0 / 4.0;
  localparam real TARGET_FREQ_RMS = 0.01;

  `include "hoh_tb_log.svh"
  `include "hoh_tick_grid.svh"
  `include "hoh_sample_file.svh"
  `include "hoh_sample_driver.svh"
  `include "hoh_pps_driver.svh"
  `include "hoh_reset_driver.svh"
  `include "hoh_axil_master.svh"
  `include "hoh_axi_memory.svh"
  `include "hoh_eq_sink.svh"
  `include "hoh_record.svh"
  `include "hoh_snapshot.svh"
  `include "hoh_truth.svh"
  `include "hoh_scenario.svh"
  `include "hoh_scoreboard.svh"
  `include "hoh_firmware.svh"
  `include "hoh_env.svh"
  `include "hoh_top_tests.svh"
  `include "hoh_top_tests_sized.svh"
  `include "hoh_top_tests_basic.svh"
  `include "hoh_top_tests_receiver.svh"
  `include "hoh_top_tests_dma.svh"
  `include "hoh_top_tests_eq.svh"
  `include "hoh_top_tests_bw.svh"
  `include "hoh_top_tests_corner.svh"
  `include "hoh_top_tests_load.svh"
  `include "hoh_top_tests_sectors.svh"
  `include "hoh_top_tests_targets.svh"
  `include "hoh_top_tests_aligned.svh"
  `include "hoh_top_tests_cover.svh"
  `include "hoh_top_tests_restart.svh"
  `include "hoh_top_tests_drop.svh"
  `include "hoh_top_tests_start.svh"
  `include "hoh_top_tests_release.svh"
  `include "hoh_top_tests_reseed.svh"
endpackage

// only the lock fields of the cell state are read here
/* verilator lint_off UNUSEDSIGNAL */
module hoh_track_lock
  import hoh_pkg::*;
  import hoh_track_pkg::*;
(
    input hoh_track_state_t               state_i,
    input logic                           measured_i,
    input logic                           masked_i,
    input logic                           freq_use_i,
    input logic signed      [ERROR_W-1:0] timing_error_i,
    input logic signed      [ERROR_W-1:0] freq_error_i,
    input logic signed      [   DB_W-1:0] sinr_i,
    input logic             [       15:0] lock_windows_i,
    input logic             [       31:0] lock_errors_i,
    input logic signed      [   DB_W-1:0] lock_sinr_i,

    output logic signed [SETTLED_W-1:0] settled_timing_o,
    output logic signed [SETTLED_W-1:0] settled_freq_o,
    output logic                        timing_seen_o,
    output logic                        freq_seen_o,

    output hoh_lock_e             lock_o,
    output logic      [RUN_W-1:0] good_run_o,
    output logic      [RUN_W-1:0] fail_run_o
);

  localparam logic signed [SETTLED_W:0] SETTLED_MAX = (SETTLED_W + 1)'(2 ** (SETTLED_W - 1) - 1);
  localparam logic signed [SETTLED_W:0] SETTLED_MIN = -(SETTLED_W + 1)'(2 ** (SETTLED_W - 1));

  // leaky sum, eight times the mean error; the first error after a load fills it
  function automatic logic signed [SETTLED_W-1:0] settle(
      logic signed [SETTLED_W-1:0] sum, logic seen, logic signed [ERROR_W-1:0] error);
    logic signed [SETTLED_W:0] next;
    if (seen) begin
      next = (SETTLED_W + 1)'(sum) - (SETTLED_W + 1)'(sum >>> SETTLE_SHIFT) +
          (SETTLED_W + 1)'(error);
    end else begin
      next = (SETTLED_W + 1)'(error) <<< SETTLE_SHIFT;
    end
    if (next > SETTLED_MAX) return SETTLED_MAX[SETTLED_W-1:0];
    if (next < SETTLED_MIN) return SETTLED_MIN[SETTLED_W-1:0];
    return next[SETTLED_W-1:0];
  endfunction

  always_comb begin
    settled_timing_o = state_i.settled_timing;
    settled_freq_o = state_i.settled_freq;
    timing_seen_o = state_i.timing_seen;
    freq_seen_o = state_i.freq_seen;
    if (measured_i) begin
      settled_timing_o = settle(state_i.settled_timing, state_i.timing_seen, timing_error_i);
      timing_seen_o = 1'b1;
    end
    if (freq_use_i) begin
      settled_freq_o = settle(state_i.settled_freq, state_i.freq_seen, freq_error_i);
      freq_seen_o = 1'b1;
    end
  end

  // lock test on the settled sums already written
  logic [SETTLED_W-1:0] timing_magnitude;
  logic [SETTLED_W-1:0] freq_magnitude;
  logic [SETTLED_W-1:0] timing_limit;
  logic [SETTLED_W-1:0] freq_limit;
  logic                 good;

  always_comb begin
    timing_magnitude = state_i.settled_timing < 0 ? -state_i.settled_timing :
        state_i.settled_timing;
    freq_magnitude = state_i.settled_freq < 0 ? -state_i.settled_freq : state_i.settled_freq;
    timing_limit = SETTLED_W'(lock_errors_i[15:0]) << SETTLE_SHIFT;
    freq_limit = SETTLED_W'(lock_errors_i[31:16]) << SETTLE_SHIFT;
    good = measured_i && timing_magnitude <= timing_limit && freq_magnitude <= freq_limit &&
        sinr_i >= lock_sinr_i;
  end

  // run counters and the next lock state
  always_comb begin
    logic [RUN_W-1:0] lock_slots;
    logic [RUN_W-1:0] unlock_slots;
    lock_slots = lock_windows_i[7:0];
    unlock_slots = lock_windows_i[15:8];
    lock_o = state_i.lock;
    good_run_o = state_i.good_run;
    fail_run_o = state_i.fail_run;
    // A masked slot leaves both runs as they are, and a locked cell reports it in holdover.
    if (masked_i) begin
      if (state_i.lock == LOCK_LOCKED) lock_o = LOCK_HOLDOVER;
    end else if (state_i.lock == LOCK_ACQUIRING || state_i.lock == LOCK_LOST) begin
      good_run_o = !good ? '0 : good_run_o == '1 ? good_run_o : good_run_o + 1'b1;
      if (good_run_o >= lock_slots) begin
        lock_o = LOCK_LOCKED;
        fail_run_o = '0;
      end
    end else begin
      fail_run_o = good ? '0 : fail_run_o == '1 ? fail_run_o : fail_run_o + 1'b1;
      good_run_o = '0;
      if (fail_run_o >= unlock_slots) lock_o = LOCK_LOST;
      else lock_o = measured_i ? LOCK_LOCKED : LOCK_HOLDOVER;
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

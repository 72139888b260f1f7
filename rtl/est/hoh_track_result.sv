module hoh_track_result
  import hoh_pkg::*;
  import hoh_track_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             push_i,
    input logic                             accept_i,
    input logic        [     CARRIER_W-1:0] carrier_i,
    input logic        [       ENTRY_W-1:0] entry_i,
    input logic        [         GEN_W-1:0] gen_i,
    input logic        [        SLOT_W-1:0] slot_i,
    input logic        [INDEX_W+FRAC_W-1:0] rounded_i,
    input logic signed [        FREQ_W-1:0] freq_offset_i,
    input logic        [       PHASE_W-1:0] freq_word_i,
    input hoh_lock_e                        lock_i,
    input logic                             measured_i,
    input logic                             freq_use_i,
    input logic signed [       ERROR_W-1:0] timing_error_i,
    input logic signed [       ERROR_W-1:0] freq_error_i,
    input logic                             earlier_set_i,

    output logic                        track_valid_o,
    output logic        [CARRIER_W-1:0] track_carrier_o,
    output logic        [  ENTRY_W-1:0] track_entry_o,
    output logic        [    GEN_W-1:0] track_gen_o,
    output logic        [   SLOT_W-1:0] track_slot_o,
    output logic        [  INDEX_W-1:0] track_frame_start_o,
    output logic        [   FRAC_W-1:0] track_frame_frac_o,
    output logic signed [   FREQ_W-1:0] track_freq_offset_o,
    output logic        [  PHASE_W-1:0] track_freq_word_o,
    output hoh_lock_e                   track_lock_o,
    output logic                        track_timing_valid_o,
    output logic                        track_freq_valid_o,
    output logic signed [  ERROR_W-1:0] track_timing_error_o,
    output logic signed [  ERROR_W-1:0] track_freq_error_o,
    output logic                        track_earlier_set_o
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_o <= 1'b0;
      track_carrier_o <= '0;
      track_entry_o <= '0;
      track_gen_o <= '0;
      track_slot_o <= '0;
      track_frame_start_o <= '0;
      track_frame_frac_o <= '0;
      track_freq_offset_o <= '0;
      track_freq_word_o <= '0;
      track_lock_o <= LOCK_ACQUIRING;
      track_timing_valid_o <= 1'b0;
      track_freq_valid_o <= 1'b0;
      track_timing_error_o <= '0;
      track_freq_error_o <= '0;
      track_earlier_set_o <= 1'b0;
    end else begin
      track_valid_o <= accept_i;
      if (push_i) begin
        track_carrier_o <= carrier_i;
        track_entry_o <= entry_i;
        track_gen_o <= gen_i;
        track_slot_o <= slot_i;
        track_frame_start_o <= rounded_i[INDEX_W+FRAC_W-1:FRAC_W];
        track_frame_frac_o <= rounded_i[FRAC_W-1:0];
        track_freq_offset_o <= freq_offset_i;
        track_freq_word_o <= freq_word_i;
        track_lock_o <= lock_i;
        track_timing_valid_o <= measured_i;
        track_freq_valid_o <= freq_use_i;
        track_timing_error_o <= measured_i ? timing_error_i : '0;
        track_freq_error_o <= freq_use_i ? freq_error_i : '0;
        track_earlier_set_o <= earlier_set_i;
      end
    end
  end

endmodule

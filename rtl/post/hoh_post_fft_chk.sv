// the checker reads only the framing and extraction fields of the beats
// verilator lint_off UNUSEDSIGNAL
module hoh_post_fft_chk
  import hoh_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           fft_post_valid_i,
    input hoh_fft_out_t   fft_post_beat_i,
    input logic           post_elem_valid_o,
    input hoh_elem_beat_t post_elem_beat_o
);

  function automatic int unsigned expected_elements(hoh_tag_t tag);
    int unsigned blocks;
    blocks = (tag.size == FFT_128) ? 6 : (tag.size == FFT_256) ? 15 : (tag.size == FFT_512) ? 25 :
        (tag.size == FFT_1024) ? 50 : (tag.size == FFT_1536) ? 75 : 100;
    if (tag.inverse) return fft_size_points(tag.size);
    case (tag.job_type)
      JOB_PSS:  return 62;
      JOB_SSS:  return 64;
      JOB_DATA: return 12 * blocks;
      JOB_TRACK: begin
        if (tag.symbol == 0 || tag.symbol == (tag.extended_cp ? 3 : 4)) return 4 * blocks;
        return 0;
      end
      default:  return 0;
    endcase
  endfunction

  // input beats
  logic in_job_q;
  int unsigned in_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_job_q   <= 1'b0;
      in_beats_q <= 0;
    end else if (fft_post_valid_i) begin
      in_job_q   <= !fft_post_beat_i.last;
      in_beats_q <= fft_post_beat_i.first ? 1 : in_beats_q + 1;
    end
  end

  a_in_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(fft_post_valid_i));

  a_in_first_opens :
  assert property (@(posedge clk) rst_n && fft_post_valid_i |-> fft_post_beat_i.first == !in_job_q);

  a_in_no_gap :
  assert property (@(posedge clk) rst_n && fft_post_valid_i && !fft_post_beat_i.last |=>
      !rst_n || fft_post_valid_i);

  a_in_length :
  assert property (@(posedge clk) rst_n && fft_post_valid_i && fft_post_beat_i.last |->
      (fft_post_beat_i.first ? 1 : in_beats_q + 1) == fft_size_points(
      fft_post_beat_i.tag.size
  ) / 2);

  a_in_exponent_room :
  assert property (@(posedge clk) rst_n && fft_post_valid_i && !fft_post_beat_i.tag.inverse |->
      fft_post_beat_i.exponent != EXP_W'(2 ** (EXP_W - 1) - 1));

  // element bus
  logic out_job_q;
  int unsigned out_beats_q;
  int unsigned out_elements_q;
  int unsigned beat_elements;

  assign beat_elements = 32'(post_elem_beat_o.lane_valid[0]) + 32'(post_elem_beat_o.lane_valid[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_job_q <= 1'b0;
      out_beats_q <= 0;
      out_elements_q <= 0;
    end else if (post_elem_valid_o) begin
      out_job_q <= !post_elem_beat_o.last;
      out_beats_q <= post_elem_beat_o.first ? 1 : out_beats_q + 1;
      out_elements_q <= (post_elem_beat_o.first ? 0 : out_elements_q) + beat_elements;
    end
  end

  a_out_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(post_elem_valid_o));

  a_out_lanes_idle :
  assert property (@(posedge clk) rst_n && !post_elem_valid_o |->
      post_elem_beat_o.lane_valid == '0);

  a_out_first_opens :
  assert property (@(posedge clk) rst_n && post_elem_valid_o |->
      post_elem_beat_o.first == !out_job_q);

  a_out_no_gap :
  assert property (@(posedge clk) rst_n && post_elem_valid_o && !post_elem_beat_o.last |=>
      !rst_n || post_elem_valid_o);

  a_out_length :
  assert property (@(posedge clk) rst_n && post_elem_valid_o && post_elem_beat_o.last |->
      (post_elem_beat_o.first ? 1 : out_beats_q + 1) == fft_size_points(
      post_elem_beat_o.tag.size
  ) / 2);

  a_out_element_count :
  assert property (@(posedge clk) rst_n && post_elem_valid_o && post_elem_beat_o.last |->
      (post_elem_beat_o.first ? 0 : out_elements_q) + beat_elements == expected_elements(
      post_elem_beat_o.tag
  ));

  a_out_kind_matches_job :
  assert property (@(posedge clk) rst_n && post_elem_valid_o && post_elem_beat_o.lane_valid[0] |->
      (post_elem_beat_o.tag.inverse ? post_elem_beat_o.elem0.kind == ELEM_TAP
                                    : post_elem_beat_o.elem0.kind != ELEM_TAP));

endmodule
// verilator lint_on UNUSEDSIGNAL

bind hoh_post_fft hoh_post_fft_chk u_hoh_post_fft_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fft_post_valid_i (fft_post_valid_i),
    .fft_post_beat_i  (fft_post_beat_i),
    .post_elem_valid_o(post_elem_valid_o),
    .post_elem_beat_o (post_elem_beat_o)
);

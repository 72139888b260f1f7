// the shared tag, job and element structs are read only in part here
/* verilator lint_off UNUSEDSIGNAL */
module hoh_chan_pdp
  import hoh_pkg::*;
  import hoh_sched_pkg::hoh_owner_t;
  import hoh_chan_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] soft_reset_i,
    input hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg_i,

    input logic           post_elem_valid_i,
    input hoh_elem_beat_t post_elem_beat_i,

    // exponent of each cir as it entered the transform
    input logic                  grid_cir_valid_i,
    input logic      [PDP_W-1:0] grid_cir_pdp_i,
    input logic      [      1:0] grid_cir_index_i,
    input hoh_xexp_t             grid_cir_exponent_i,

    // buffer freed by the measurement stage, with the slot that held it
    input logic                   pdp_clear_valid_i,
    input logic       [PDP_W-1:0] pdp_clear_pdp_i,
    input hoh_owner_t             pdp_clear_owner_i,

    output logic               pdp_done_valid_o,
    output hoh_chan_cir_done_t pdp_done_o,

    // read port of the measurement stage, data one cycle after the request
    input  logic                                        path_read_valid_i,
    input  logic      [      PDP_W-1:0]                 path_read_pdp_i,
    input  logic      [BANK_ADDR_W-1:0]                 path_read_address_i,
    output logic      [            1:0][PDP_WORD_W-1:0] pdp_read_data_o,
    output hoh_xexp_t [    NUM_PDP-1:0]                 pdp_exponent_o,
    output logic      [    NUM_PDP-1:0][           2:0] pdp_count_o
);

  localparam int unsigned POWER_SHIFT = 3;

  // result beats of inverse cir jobs
  logic accept;
  logic unused_fields;

  assign unused_fields = ^{post_elem_beat_i.lane_valid, post_elem_beat_i.elem0.kind,
                           post_elem_beat_i.elem0.port, post_elem_beat_i.elem0.k,
                           post_elem_beat_i.elem1.kind, post_elem_beat_i.elem1.port,
                           post_elem_beat_i.elem1.k, post_elem_beat_i.tag.symbol,
                           post_elem_beat_i.tag.position, post_elem_beat_i.tag.start_index,
                           post_elem_beat_i.tag.size, post_elem_beat_i.tag.extended_cp,
                           post_elem_beat_i.tag.ifo, post_elem_beat_i.tag.ramp_step,
                           post_elem_beat_i.tag.grid_valid, post_elem_beat_i.tag.grid[GRID_W-1:1]};

  // results of a stale generation never touch a buffer, which may have a new owner by now
  assign accept = post_elem_valid_i && post_elem_beat_i.tag.job_type == JOB_CIR &&
      post_elem_beat_i.tag.inverse && post_elem_beat_i.tag.pdp_valid &&
      post_elem_beat_i.tag.gen == cell_cfg_i[post_elem_beat_i.tag.carrier * NUM_ENTRIES +
                                             32'(post_elem_beat_i.tag.entry)].gen &&
      !soft_reset_i[post_elem_beat_i.tag.carrier];

  // per-buffer state
  hoh_xexp_t          [NUM_PDP-1:0]      exponent_q;
  logic               [NUM_PDP-1:0][2:0] count_q;
  hoh_chan_cir_done_t [NUM_PDP-1:0]      owner_q;
  hoh_xexp_t          [NUM_PDP-1:0][3:0] cir_exponent_q;

  logic                                  clear_owned;

  assign clear_owned = owner_q[pdp_clear_pdp_i].carrier == pdp_clear_owner_i.carrier &&
      owner_q[pdp_clear_pdp_i].entry == pdp_clear_owner_i.entry &&
      owner_q[pdp_clear_pdp_i].gen == pdp_clear_owner_i.gen &&
      owner_q[pdp_clear_pdp_i].slot == pdp_clear_owner_i.slot;

  // job being accumulated
  logic               [            4:0] shift_old_q;
  logic               [            4:0] shift_new_q;
  logic                                 overwrite_q;

  logic                                 a_valid_q;
  logic                                 a_last_q;
  logic               [      PDP_W-1:0] a_pdp_q;
  logic               [BANK_ADDR_W-1:0] a_beat_q;
  hoh_cplx_t          [            1:0] a_tap_q;
  hoh_chan_cir_done_t                   a_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exponent_q <= '0;
      count_q <= '0;
      owner_q <= '0;
      cir_exponent_q <= '0;
      shift_old_q <= '0;
      shift_new_q <= '0;
      overwrite_q <= 1'b0;
      a_valid_q <= 1'b0;
      a_last_q <= 1'b0;
      a_pdp_q <= '0;
      a_beat_q <= '0;
      a_tap_q <= '0;
      a_done_q <= '0;
    end else begin
      if (grid_cir_valid_i) begin
        cir_exponent_q[grid_cir_pdp_i][grid_cir_index_i] <= grid_cir_exponent_i;
      end

      // The scheduler frees the buffer of a stale slot before the estimator discards the slot, so
      // the clear of a discarded slot can come after a CIR of the buffer's next owner. Only a clear
      // naming the slot whose CIRs the buffer holds is applied, and a first beat of the next owner
      // in the same cycle is written after it.
      if (pdp_clear_valid_i && clear_owned) count_q[pdp_clear_pdp_i] <= '0;

      a_valid_q <= accept;
      a_last_q  <= accept && post_elem_beat_i.last;
      if (accept) begin
        hoh_tag_t tag;
        tag = post_elem_beat_i.tag;
        a_pdp_q <= tag.pdp;
        a_beat_q <= post_elem_beat_i.first ? '0 : a_beat_q + 1'b1;
        a_tap_q <= {post_elem_beat_i.elem1.value, post_elem_beat_i.elem0.value};
        a_done_q.carrier <= tag.carrier;
        a_done_q.entry <= tag.entry;
        a_done_q.gen <= tag.gen;
        a_done_q.slot <= tag.slot;
        a_done_q.bad <= tag.invalid;
        a_done_q.dropped <= 1'b0;
        if (post_elem_beat_i.first) begin
          hoh_xexp_t incoming;
          hoh_xexp_t current;
          incoming = ((XEXP_W'(post_elem_beat_i.exponent) +
                       cir_exponent_q[tag.pdp][{tag.antenna, tag.grid[0]}]) <<< 1) +
              XEXP_W'(POWER_SHIFT);
          current = exponent_q[tag.pdp];
          owner_q[tag.pdp].carrier <= tag.carrier;
          owner_q[tag.pdp].entry <= tag.entry;
          owner_q[tag.pdp].gen <= tag.gen;
          owner_q[tag.pdp].slot <= tag.slot;
          if (count_q[tag.pdp] == '0 || owner_q[tag.pdp].carrier != tag.carrier ||
              owner_q[tag.pdp].entry != tag.entry || owner_q[tag.pdp].gen != tag.gen ||
              owner_q[tag.pdp].slot != tag.slot) begin
            overwrite_q <= 1'b1;
            shift_old_q <= '0;
            shift_new_q <= '0;
            exponent_q[tag.pdp] <= incoming;
          end else if (incoming > current) begin
            overwrite_q <= 1'b0;
            shift_old_q <= incoming - current > 8'sd31 ? 5'd31 : 5'(incoming - current);
            shift_new_q <= '0;
            exponent_q[tag.pdp] <= incoming;
          end else begin
            overwrite_q <= 1'b0;
            shift_old_q <= '0;
            shift_new_q <= current - incoming > 8'sd31 ? 5'd31 : 5'(current - incoming);
          end
          if (count_q[tag.pdp] == '0 || owner_q[tag.pdp].carrier != tag.carrier ||
              owner_q[tag.pdp].entry != tag.entry || owner_q[tag.pdp].gen != tag.gen ||
              owner_q[tag.pdp].slot != tag.slot) begin
            count_q[tag.pdp] <= 3'd1;
          end else begin
            count_q[tag.pdp] <= count_q[tag.pdp] + 3'd1;
          end
        end
      end
    end
  end

  // squares, while the stored sums are read
  logic                                                 b_valid_q;
  logic                                                 b_last_q;
  logic                                                 b_overwrite_q;
  logic               [            4:0]                 b_shift_old_q;
  logic               [            4:0]                 b_shift_new_q;
  logic               [      PDP_W-1:0]                 b_pdp_q;
  logic               [BANK_ADDR_W-1:0]                 b_beat_q;
  logic               [            1:0][2*SAMPLE_W-1:0] b_re2_q;
  logic               [            1:0][2*SAMPLE_W-1:0] b_im2_q;
  hoh_chan_cir_done_t                                   b_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_last_q <= 1'b0;
      b_overwrite_q <= 1'b0;
      b_shift_old_q <= '0;
      b_shift_new_q <= '0;
      b_pdp_q <= '0;
      b_beat_q <= '0;
      b_re2_q <= '0;
      b_im2_q <= '0;
      b_done_q <= '0;
    end else begin
      b_valid_q <= a_valid_q;
      b_last_q  <= a_last_q;
      if (a_valid_q) begin
        b_overwrite_q <= overwrite_q;
        b_shift_old_q <= shift_old_q;
        b_shift_new_q <= shift_new_q;
        b_pdp_q <= a_pdp_q;
        b_beat_q <= a_beat_q;
        b_done_q <= a_done_q;
        for (int lane = 0; lane < 2; lane++) begin
          b_re2_q[lane] <= (2 * SAMPLE_W)'(a_tap_q[lane].re * a_tap_q[lane].re);
          b_im2_q[lane] <= (2 * SAMPLE_W)'(a_tap_q[lane].im * a_tap_q[lane].im);
        end
      end
    end
  end

  // buffers, even and odd taps in separate banks
  logic [    NUM_PDP-1:0][           1:0][PDP_WORD_W-1:0] bank_data;
  logic                                                   write_valid;
  logic [      PDP_W-1:0]                                 write_pdp;
  logic [BANK_ADDR_W-1:0]                                 write_beat;
  logic [            1:0][PDP_WORD_W-1:0]                 write_data;
  logic [      PDP_W-1:0]                                 read_pdp_q;

  for (genvar pdp = 0; pdp < NUM_PDP; pdp++) begin : g_buffer
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic read;
      logic [BANK_ADDR_W-1:0] address;
      always_comb begin
        read = (a_valid_q && a_pdp_q == PDP_W'(pdp)) ||
            (path_read_valid_i && path_read_pdp_i == PDP_W'(pdp));
        address = (path_read_valid_i && path_read_pdp_i == PDP_W'(pdp)) ? path_read_address_i :
            a_beat_q;
      end

      hoh_ram_1r1w #(
          .DEPTH(CIR_MAX / 2),
          .WIDTH(PDP_WORD_W)
      ) u_bank (
          .clk      (clk),
          .wr_en_i  (write_valid && write_pdp == PDP_W'(pdp)),
          .wr_addr_i(write_beat),
          .wr_data_i(write_data[bank]),
          .rd_en_i  (read),
          .rd_addr_i(address),
          .rd_data_o(bank_data[pdp][bank])
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pdp_q <= '0;
    end else begin
      if (path_read_valid_i) read_pdp_q <= path_read_pdp_i;
    end
  end

  assign pdp_read_data_o = bank_data[read_pdp_q];
  assign pdp_exponent_o = exponent_q;
  assign pdp_count_o = count_q;

  // power and stored sum, registered
  logic                                                 c_valid_q;
  logic                                                 c_last_q;
  logic               [            4:0]                 c_shift_old_q;
  logic               [            4:0]                 c_shift_new_q;
  logic               [      PDP_W-1:0]                 c_pdp_q;
  logic               [BANK_ADDR_W-1:0]                 c_beat_q;
  logic               [            1:0][PDP_WORD_W-1:0] c_power_q;
  logic               [            1:0][PDP_WORD_W-1:0] c_stored_q;
  hoh_chan_cir_done_t                                   c_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
      c_last_q <= 1'b0;
      c_shift_old_q <= '0;
      c_shift_new_q <= '0;
      c_pdp_q <= '0;
      c_beat_q <= '0;
      c_power_q <= '0;
      c_stored_q <= '0;
      c_done_q <= '0;
    end else begin
      c_valid_q <= b_valid_q;
      c_last_q  <= b_last_q;
      if (b_valid_q) begin
        c_shift_old_q <= b_shift_old_q;
        c_shift_new_q <= b_shift_new_q;
        c_pdp_q <= b_pdp_q;
        c_beat_q <= b_beat_q;
        c_done_q <= b_done_q;
        for (int lane = 0; lane < 2; lane++) begin
          logic [2*SAMPLE_W:0] power;
          power = (2 * SAMPLE_W + 1)'(b_re2_q[lane]) + (2 * SAMPLE_W + 1)'(b_im2_q[lane]);
          c_power_q[lane]  <= PDP_WORD_W'(power >> POWER_SHIFT);
          c_stored_q[lane] <= b_overwrite_q ? '0 : bank_data[b_pdp_q][lane];
        end
      end
    end
  end

  // aligned sum written back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_pdp <= '0;
      write_beat <= '0;
      write_data <= '0;
      pdp_done_valid_o <= 1'b0;
      pdp_done_o <= '0;
    end else begin
      write_valid <= c_valid_q;
      pdp_done_valid_o <= c_last_q;
      if (c_valid_q) begin
        write_pdp  <= c_pdp_q;
        write_beat <= c_beat_q;
        for (int lane = 0; lane < 2; lane++) begin
          write_data[lane] <= (c_stored_q[lane] >> c_shift_old_q) + (c_power_q[lane] >> c_shift_new_q);
        end
        pdp_done_o <= c_done_q;
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

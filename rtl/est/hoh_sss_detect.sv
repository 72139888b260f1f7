module hoh_sss_detect
  import hoh_pkg::*;
  import hoh_sss_pkg::*;
  import hoh_sss_rom_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = NUM_CARRIERS_MAX,
    parameter int unsigned NUM_ENTRIES  = ENTRIES_PER_CARRIER_MAX
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic            [            NUM_CARRIERS-1:0]            soft_reset_i,
    input  logic            [NUM_CARRIERS*NUM_ENTRIES-1:0][GEN_W-1:0] entry_gen_i,
    input  logic                                                      cfg_smooth_i,
    // request from the cell control
    input  logic                                                      req_valid_i,
    output logic                                                      req_ready_o,
    input  logic            [               CARRIER_W-1:0]            req_carrier_i,
    input  logic            [                 ENTRY_W-1:0]            req_entry_i,
    input  logic            [                   GEN_W-1:0]            req_gen_i,
    input  logic            [                         1:0]            req_root_i,
    input  logic signed     [                   IFO_W-1:0]            req_ifo_i,
    input  logic            [               POSITIONS-1:0]            req_positions_i,
    output logic                                                      busy_o,
    // elements from the post-fft unit, whose first flag is not needed
    input  logic                                                      elem_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  hoh_elem_beat_t                                            elem_i,
    // verilator lint_on UNUSEDSIGNAL
    // result
    output logic                                                      sss_result_valid_o,
    output hoh_sss_result_t                                           sss_result_o,
    // table access from the register block
    input  logic                                                      tbl_valid_i,
    output logic                                                      tbl_ready_o,
    input  logic                                                      tbl_write_i,
    input  logic                                                      tbl_signs_i,
    input  logic            [             CAND_ADDR_W-1:0]            tbl_index_i,
    input  logic                                                      tbl_word_i,
    input  logic            [                        31:0]            tbl_wdata_i,
    output logic                                                      tbl_done_o,
    output logic            [                        31:0]            tbl_rdata_o
);

  localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES;
  localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS);
  localparam int unsigned Z_PIPE = 4;
  localparam int unsigned SHIFT_MAX = 40;
  localparam int unsigned SUM7_W = 19;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_CAPTURE,
    ST_SHIFT,
    ST_RUN,
    ST_CONFIDENCE,
    ST_RESULT
  } state_e;

  state_e state_q;

  // request
  logic [CARRIER_W-1:0] carrier_q;
  logic [ENTRY_W-1:0] entry_q;
  logic [GEN_W-1:0] gen_q;
  logic [1:0] root_q;
  logic signed [IFO_W-1:0] ifo_q;
  logic [POSITIONS-1:0] wanted_q;
  logic smooth_q;
  logic [CELL_IDX_W-1:0] cell_index;
  logic stale;

  assign cell_index = CELL_IDX_W'(carrier_q) * CELL_IDX_W'(NUM_ENTRIES) + CELL_IDX_W'(entry_q);
  assign stale = entry_gen_i[cell_index] != gen_q || soft_reset_i[carrier_q];
  assign busy_o = state_q != ST_IDLE;
  assign req_ready_o = rst_n && state_q == ST_IDLE && !tbl_valid_i;

  logic req_take;
  assign req_take = req_valid_i && req_ready_o;

  // capture
  logic beat_ours;
  logic beat_sss;
  logic beat_pss;
  logic [POSITIONS-1:0][1:0] sss_done_q;
  logic [POSITIONS-1:0] sss_invalid_q;
  logic [1:0] pss_done_q;
  logic pss_invalid_q;
  logic signed [EXP_W-1:0] sss_exponent_q[POSITIONS][2];
  logic signed [EXP_W-1:0] pss_exponent_q[2];
  logic [POSITIONS-1:0][1:0][15:0] sss_magnitude_q;

  assign beat_ours = elem_valid_i && state_q == ST_CAPTURE && !elem_i.tag.inverse &&
      elem_i.tag.carrier == carrier_q && elem_i.tag.entry == entry_q && elem_i.tag.gen == gen_q;
  assign beat_sss = beat_ours && elem_i.tag.job_type == JOB_SSS && wanted_q[elem_i.tag.position];
  assign beat_pss = beat_ours && elem_i.tag.job_type == JOB_PSS;

  function automatic logic [15:0] part_magnitude(hoh_cplx_t value);
    logic [15:0] re;
    logic [15:0] im;
    re = value.re < 0 ? -value.re : value.re;
    im = value.im < 0 ? -value.im : value.im;
    if (value.re == 16'sh8000) re = 16'h7fff;
    if (value.im == 16'sh8000) im = 16'h7fff;
    return re | im;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic lane_held(hoh_elem_t elem, logic sss);
    logic signed [SUBC_W-1:0] limit;
    limit = sss ? SUBC_W'(32) : SUBC_W'(31);
    return elem.k != 0 && elem.k <= limit && elem.k >= -limit &&
        elem.kind == (sss ? ELEM_SSS : ELEM_PSS);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // held sss elements, a bank per antenna and parity of k
  logic [1:0][1:0] bank_wr_en;
  logic [1:0][1:0][BANK_ADDR_W-1:0] bank_wr_addr;
  hoh_cplx_t [1:0][1:0] bank_wr_data;
  logic [1:0][1:0] bank_rd_en;
  logic [1:0][1:0][BANK_ADDR_W-1:0] bank_rd_addr;
  logic [1:0][1:0][31:0] bank_rd_data;

  always_comb begin
    bank_wr_en   = '0;
    bank_wr_addr = '0;
    bank_wr_data = '0;
    for (int lane = 0; lane < 2; lane++) begin
      hoh_elem_t elem;
      elem = lane == 0 ? elem_i.elem0 : elem_i.elem1;
      if (beat_sss && elem_i.lane_valid[lane] && lane_held(elem, 1'b1)) begin
        bank_wr_en[elem_i.tag.antenna][elem.k[0]] = 1'b1;
        bank_wr_addr[elem_i.tag.antenna][elem.k[0]] = {elem_i.tag.position, sss_bank_index(elem.k)};
        bank_wr_data[elem_i.tag.antenna][elem.k[0]] = elem.value;
      end
    end
  end

  for (genvar antenna = 0; antenna < 2; antenna++) begin : g_antenna
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      hoh_ram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(32)
      ) u_bank (
          .clk      (clk),
          .wr_en_i  (bank_wr_en[antenna][parity]),
          .wr_addr_i(bank_wr_addr[antenna][parity]),
          .wr_data_i(bank_wr_data[antenna][parity]),
          .rd_en_i  (bank_rd_en[antenna][parity]),
          .rd_addr_i(bank_rd_addr[antenna][parity]),
          .rd_data_o(bank_rd_data[antenna][parity])
      );
    end
  end

  // capture bookkeeping and held pss elements
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_done_q <= '0;
      sss_invalid_q <= '0;
      pss_done_q <= '0;
      pss_invalid_q <= 1'b0;
      sss_exponent_q <= '{default: '0};
      pss_exponent_q <= '{default: '0};
      sss_magnitude_q <= '0;
    end else if (req_take) begin
      sss_done_q <= '0;
      sss_invalid_q <= '0;
      pss_done_q <= '0;
      pss_invalid_q <= 1'b0;
      sss_magnitude_q <= '0;
    end else begin
      if (beat_sss) begin
        sss_exponent_q[elem_i.tag.position][elem_i.tag.antenna] <= elem_i.exponent;
        if (elem_i.tag.invalid) sss_invalid_q[elem_i.tag.position] <= 1'b1;
        if (elem_i.last) sss_done_q[elem_i.tag.position][elem_i.tag.antenna] <= 1'b1;
        for (int lane = 0; lane < 2; lane++) begin
          hoh_elem_t elem;
          elem = lane == 0 ? elem_i.elem0 : elem_i.elem1;
          if (elem_i.lane_valid[lane] && lane_held(elem, 1'b1)) begin
            sss_magnitude_q[elem_i.tag.position][elem_i.tag.antenna] <=
                sss_magnitude_q[elem_i.tag.position][elem_i.tag.antenna] |
                part_magnitude(elem.value);
          end
        end
      end
      if (beat_pss) begin
        pss_exponent_q[elem_i.tag.antenna] <= elem_i.exponent;
        if (elem_i.tag.invalid) pss_invalid_q <= 1'b1;
        if (elem_i.last) pss_done_q[elem_i.tag.antenna] <= 1'b1;
      end
    end
  end

  // positions to sweep, in order
  logic [POSITIONS-1:0] usable;
  logic capture_complete;

  always_comb begin
    capture_complete = pss_done_q == 2'b11;
    for (int p = 0; p < POSITIONS; p++) begin
      usable[p] = wanted_q[p] && !sss_invalid_q[p];
      if (wanted_q[p] && sss_done_q[p] != 2'b11) capture_complete = 1'b0;
    end
  end

  // pss check, shift choice and channel
  logic shift_entry_q;
  logic check_busy;
  logic shift_start;
  logic shift_valid;
  logic signed [1:0] shift_q;
  logic channel_start;
  logic issue_q;
  logic [5:0] issue_n_q;
  logic [1:0][15:0] pss_magnitude_q;
  hoh_cplx_t [HELD-1:0] channel0_q;
  hoh_cplx_t [HELD-1:0] channel1_q;

  assign shift_start   = state_q == ST_SHIFT && !shift_entry_q;
  assign channel_start = state_q == ST_SHIFT && shift_valid && !stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shift_entry_q <= 1'b0;
    else shift_entry_q <= state_q == ST_SHIFT;
  end

  hoh_sss_pss u_pss (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_i        (req_take),
      .abort_i        (state_q != ST_IDLE && stale),
      .root_i         (root_q),
      .beat_valid_i   (beat_pss),
      .elem_i         (elem_i),
      .exponent_i     (pss_exponent_q),
      .check_busy_o   (check_busy),
      .shift_start_i  (shift_start),
      .shift_valid_o  (shift_valid),
      .shift_o        (shift_q),
      .channel_start_i(channel_start),
      .channel_issue_o(issue_q),
      .channel_n_o    (issue_n_q),
      .channel0_o     (channel0_q),
      .channel1_o     (channel1_q),
      .magnitude_o    (pss_magnitude_q)
  );

  // scale of the products: exponent alignment and the bound on the largest sum, in three
  // passes over the eight position and antenna pairs while the shift is chosen
  logic scale_active_q;
  logic scale_done_q;
  logic [2:0] scale_index_q;
  logic [1:0] scale_pass_q;
  logic signed [EXP_W+1:0] exponent_max_q;
  logic signed [EXP_W+2:0] bound_max_q;
  logic [4:0] z_shift_q;
  logic [POSITIONS-1:0][1:0][5:0] total_shift_q;

  logic signed [EXP_W+1:0] scan_exponent;
  logic signed [EXP_W+2:0] scan_bound;
  logic [5:0] scan_align;
  logic scan_usable;

  always_comb begin
    logic [1:0] p;
    logic a;
    p = scale_index_q[2:1];
    a = scale_index_q[0];
    scan_usable = usable[p];
    scan_exponent = (EXP_W + 2)'(sss_exponent_q[p][a]) + (EXP_W + 2)'(pss_exponent_q[a]);
    scan_align = exponent_max_q - scan_exponent > (EXP_W + 2)'(SHIFT_MAX) ? 6'(SHIFT_MAX) :
        6'(exponent_max_q - scan_exponent);
    // the channel of an antenna is at most twice its largest pss part
    scan_bound = (EXP_W + 3)'(leading_one(sss_magnitude_q[p][a])) +
        (EXP_W + 3)'(leading_one(pss_magnitude_q[a])) + (EXP_W + 3)'(4) - (EXP_W + 3)'(scan_align);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_active_q <= 1'b0;
      scale_done_q <= 1'b0;
      scale_index_q <= '0;
      scale_pass_q <= '0;
      exponent_max_q <= '0;
      bound_max_q <= '0;
      z_shift_q <= '0;
      total_shift_q <= '0;
    end else if (state_q == ST_CAPTURE) begin
      scale_active_q <= capture_complete && !check_busy;
      scale_done_q <= 1'b0;
      scale_index_q <= '0;
      scale_pass_q <= '0;
      exponent_max_q <= {1'b1, (EXP_W + 1)'(0)};
      bound_max_q <= {1'b1, (EXP_W + 2)'(0)};
    end else if (scale_active_q) begin
      scale_index_q <= scale_index_q + 1'b1;
      if (scan_usable) begin
        if (scale_pass_q == 2'd0 && scan_exponent > exponent_max_q) exponent_max_q <= scan_exponent;
        if (scale_pass_q == 2'd1 && scan_bound > bound_max_q) bound_max_q <= scan_bound;
        if (scale_pass_q == 2'd2) begin
          total_shift_q[scale_index_q[2:1]][scale_index_q[0]] <=
              scan_align + 6'(z_shift_q) > 6'(SHIFT_MAX) ? 6'(SHIFT_MAX) :
              scan_align + 6'(z_shift_q);
        end
      end
      if (scale_index_q == 3'd7) begin
        scale_pass_q <= scale_pass_q + 1'b1;
        if (scale_pass_q == 2'd1) begin
          z_shift_q <= bound_max_q > (EXP_W + 3)'(14) ? 5'(bound_max_q - (EXP_W + 3)'(14)) : 5'd0;
        end
        if (scale_pass_q == 2'd2) begin
          scale_active_q <= 1'b0;
          scale_done_q   <= 1'b1;
        end
      end
    end
  end

  // z products for one position, both antennas
  logic z_issue_q;
  logic [5:0] z_n_q;
  logic [1:0] z_position_q;
  logic z_set_q;
  logic [Z_PIPE-1:0] z_valid_q;
  logic [Z_PIPE-1:0][5:0] z_pipe_n_q;
  logic [Z_PIPE-1:0] z_pipe_set_q;
  logic [Z_PIPE-1:0][1:0] z_pipe_position_q;
  logic [1:0] z_parity_q;
  logic [1:0] z_held_q;
  hoh_cplx_t [1:0] z_y_q;
  hoh_cplx_t [1:0] z_h_q;
  hoh_cplx_t [1:0] z_h_stage_q;
  logic signed [31:0] z_partial_q[2][4];
  logic signed [PRODUCT_W-1:0] z_product_re_q[2];
  logic signed [PRODUCT_W-1:0] z_product_im_q[2];
  hoh_sss_z_t [1:0][SSS_LEN-1:0] z_q;

  function automatic hoh_cplx_t channel_at(hoh_cplx_t [HELD-1:0] channel, logic [5:0] n,
                                           logic smooth);
    logic signed [SUM7_W-1:0] re;
    logic signed [SUM7_W-1:0] im;
    if (!smooth) return channel[n>6'(SSS_LEN-1)?6'(SSS_LEN-1) : n];
    re = '0;
    im = '0;
    for (int j = 0; j < SMOOTH_TAPS; j++) begin
      logic [6:0] place;
      place = {1'b0, n} + 7'(j);
      if (place >= 7'd3 && place < 7'(SSS_LEN + 3)) begin
        re = re + SUM7_W'(channel[6'(place-7'd3)].re);
        im = im + SUM7_W'(channel[6'(place-7'd3)].im);
      end
    end
    return {16'(im >>> 3), 16'(re >>> 3)};
  endfunction

  function automatic logic signed [16:0] scale_term(logic signed [PRODUCT_W-1:0] value,
                                                    logic [5:0] shift);
    logic signed [PRODUCT_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > PRODUCT_W'(65535)) return 17'sd65535;
    if (shifted < -PRODUCT_W'(65536)) return -17'sd65536;
    return 17'(shifted);
  endfunction

  function automatic logic signed [Z_W-1:0] saturate_z(logic signed [17:0] value);
    if (value > 18'sd32767) return 16'sd32767;
    if (value < -18'sd32768) return -16'sd32768;
    return 16'(value);
  endfunction

  always_comb begin
    logic signed [SUBC_W-1:0] label;
    label = sss_subcarrier(int'(z_n_q)) + SUBC_W'(shift_q);
    bank_rd_en = '0;
    bank_rd_addr = '0;
    for (int a = 0; a < 2; a++) begin
      bank_rd_en[a][label[0]]   = z_issue_q;
      bank_rd_addr[a][label[0]] = {z_position_q, sss_bank_index(label)};
    end
  end

  always_ff @(posedge clk) begin
    logic signed [SUBC_W-1:0] label;
    label = sss_subcarrier(int'(z_n_q)) + SUBC_W'(shift_q);
    if (z_issue_q) begin
      z_parity_q <= {label[0], label[0]};
      z_held_q <= {2{label != 0 && label <= SUBC_W'(32) && label >= -SUBC_W'(32)}};
      z_h_stage_q[0] <= channel_at(channel0_q, z_n_q, smooth_q);
      z_h_stage_q[1] <= channel_at(channel1_q, z_n_q, smooth_q);
    end
    if (z_valid_q[0]) begin
      for (int a = 0; a < 2; a++) begin
        z_y_q[a] <= z_held_q[a] ? hoh_cplx_t'(bank_rd_data[a][z_parity_q[a]]) : '0;
        z_h_q[a] <= z_h_stage_q[a];
      end
    end
    if (z_valid_q[1]) begin
      for (int a = 0; a < 2; a++) begin
        z_partial_q[a][0] <= z_y_q[a].re * z_h_q[a].re;
        z_partial_q[a][1] <= z_y_q[a].im * z_h_q[a].im;
        z_partial_q[a][2] <= z_y_q[a].im * z_h_q[a].re;
        z_partial_q[a][3] <= z_y_q[a].re * z_h_q[a].im;
      end
    end
    if (z_valid_q[2]) begin
      for (int a = 0; a < 2; a++) begin
        z_product_re_q[a] <= PRODUCT_W'(z_partial_q[a][0]) + PRODUCT_W'(z_partial_q[a][1]);
        z_product_im_q[a] <= PRODUCT_W'(z_partial_q[a][2]) - PRODUCT_W'(z_partial_q[a][3]);
      end
    end
    if (z_valid_q[3]) begin
      logic [1:0] p;
      p = z_pipe_position_q[3];
      z_q[z_pipe_set_q[3]][z_pipe_n_q[3]].re <= saturate_z(
          18'(scale_term(
              z_product_re_q[0], total_shift_q[p][0]
          )) + 18'(scale_term(
              z_product_re_q[1], total_shift_q[p][1]))
      );
      z_q[z_pipe_set_q[3]][z_pipe_n_q[3]].im <= saturate_z(
          18'(scale_term(
              z_product_im_q[0], total_shift_q[p][0]
          )) + 18'(scale_term(
              z_product_im_q[1], total_shift_q[p][1]))
      );
    end
  end

  // candidate table and root signs, each table word in a ram of its own
  logic [1:0] cand_wr_en;
  logic [CAND_ADDR_W-1:0] cand_wr_addr;
  logic [31:0] cand_wr_data;
  logic cand_rd_en;
  logic [CAND_ADDR_W-1:0] cand_rd_addr;
  logic [SSS_LEN-1:0] cand_rd_data;
  logic sweep_rd_en;
  logic [CAND_ADDR_W-1:0] sweep_rd_addr;
  logic [2:0][SSS_LEN-1:0] signs_q;

  hoh_ram_1r1w #(
      .DEPTH(CANDIDATES),
      .WIDTH(32)
  ) u_candidates_low (
      .clk      (clk),
      .wr_en_i  (cand_wr_en[0]),
      .wr_addr_i(cand_wr_addr),
      .wr_data_i(cand_wr_data),
      .rd_en_i  (cand_rd_en),
      .rd_addr_i(cand_rd_addr),
      .rd_data_o(cand_rd_data[31:0])
  );

  hoh_ram_1r1w #(
      .DEPTH(CANDIDATES),
      .WIDTH(SSS_LEN - 32)
  ) u_candidates_high (
      .clk      (clk),
      .wr_en_i  (cand_wr_en[1]),
      .wr_addr_i(cand_wr_addr),
      .wr_data_i(cand_wr_data[SSS_LEN-33:0]),
      .rd_en_i  (cand_rd_en),
      .rd_addr_i(cand_rd_addr),
      .rd_data_o(cand_rd_data[SSS_LEN-1:32])
  );

  function automatic logic [SSS_LEN-1:0] sign_row(logic [2:0][SSS_LEN-1:0] signs, logic [1:0] row);
    case (row)
      2'd0: return signs[0];
      2'd1: return signs[1];
      2'd2: return signs[2];
      default: return '0;
    endcase
  endfunction

  // table access, one word per request
  logic tbl_busy_q;
  logic tbl_write_q;
  logic tbl_signs_q;
  logic [1:0] tbl_row_q;
  logic tbl_word_q;
  logic tbl_take;
  logic [SSS_LEN-1:0] tbl_entry;

  assign tbl_ready_o = rst_n && state_q == ST_IDLE && !tbl_busy_q;
  assign tbl_take = tbl_valid_i && tbl_ready_o;
  assign tbl_entry = tbl_signs_q ? sign_row(signs_q, tbl_row_q) : cand_rd_data;

  always_comb begin
    cand_rd_en   = sweep_rd_en;
    cand_rd_addr = sweep_rd_addr;
    cand_wr_en   = '0;
    cand_wr_addr = tbl_index_i;
    cand_wr_data = tbl_wdata_i;
    if (tbl_take && !tbl_signs_i) begin
      cand_rd_en = !tbl_write_i;
      cand_rd_addr = tbl_index_i;
      cand_wr_en[tbl_word_i] = tbl_write_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_busy_q  <= 1'b0;
      tbl_write_q <= 1'b0;
      tbl_signs_q <= 1'b0;
      tbl_row_q   <= '0;
      tbl_word_q  <= 1'b0;
      tbl_done_o  <= 1'b0;
      tbl_rdata_o <= '0;
    end else begin
      tbl_done_o <= 1'b0;
      if (tbl_take) begin
        tbl_busy_q  <= 1'b1;
        tbl_write_q <= tbl_write_i;
        tbl_signs_q <= tbl_signs_i;
        tbl_row_q   <= tbl_index_i[1:0];
        tbl_word_q  <= tbl_word_i;
      end else if (tbl_busy_q) begin
        tbl_busy_q <= 1'b0;
        tbl_done_o <= 1'b1;
        tbl_rdata_o <= tbl_write_q ? '0 : tbl_word_q ? 32'(tbl_entry[SSS_LEN-1:32]) :
            tbl_entry[31:0];
      end
    end
  end

  // sign rows are flops and take no reset, like the table ram
  always_ff @(posedge clk) begin
    if (tbl_take && tbl_write_i && tbl_signs_i && tbl_index_i < 3) begin
      if (tbl_word_i) signs_q[tbl_index_i[1:0]][SSS_LEN-1:32] <= tbl_wdata_i[SSS_LEN-33:0];
      else signs_q[tbl_index_i[1:0]][31:0] <= tbl_wdata_i;
    end
  end

  // candidate sweep
  logic [2:0] sweep_count_q;
  logic sweep_clear;
  logic sweep_start;
  logic [1:0] sweep_position;
  logic sweep_issuing;
  logic sweep_drained;
  logic [SSS_METRIC_W-1:0] best_metric;
  logic [SSS_METRIC_W-1:0] second_metric;
  logic [CAND_ADDR_W-1:0] best_candidate;
  logic [1:0] best_position;

  hoh_sss_sweep u_sweep (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_i         (sweep_clear),
      .start_i         (sweep_start),
      .position_i      (sweep_position),
      .set_i           (sweep_count_q[0]),
      .root_signs_i    (sign_row(signs_q, root_q)),
      .z_i             (z_q),
      .cand_rd_en_o    (sweep_rd_en),
      .cand_rd_addr_o  (sweep_rd_addr),
      .cand_rd_data_i  (cand_rd_data),
      .issuing_o       (sweep_issuing),
      .drained_o       (sweep_drained),
      .best_metric_o   (best_metric),
      .second_metric_o (second_metric),
      .best_candidate_o(best_candidate),
      .best_position_o (best_position)
  );

  // confidence, 10 log10(best / second) in 1/256 dB
  logic db_in_valid;
  logic [39:0] db_in_value;
  logic db_out_valid;
  logic signed [15:0] db_out;
  logic [1:0] db_count_q;
  logic signed [15:0] db_best_q;
  logic [1:0] db_sent_q;

  hoh_db_conv #(
      .IN_W(40)
  ) u_db (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_i   (db_in_valid),
      .in_value_i   (db_in_value),
      .in_exponent_i(8'sd0),
      .out_valid_o  (db_out_valid),
      .out_db_o     (db_out)
  );

  assign db_in_valid = state_q == ST_CONFIDENCE && db_sent_q != 2'd2;
  assign db_in_value = db_sent_q == 2'd0 ? best_metric : second_metric;

  // sequencing of positions: z of position i into set i mod 2 while position i - 1 is swept
  logic [2:0] z_done_count_q;
  logic [2:0] z_started_count_q;
  logic [2:0] usable_count;
  logic [POSITIONS-1:0][1:0] order;

  always_comb begin
    logic [2:0] index;
    index = '0;
    order = '0;
    for (int p = 0; p < POSITIONS; p++) begin
      if (usable[p]) begin
        order[index[1:0]] = 2'(p);
        index = index + 1'b1;
      end
    end
    usable_count = index;
  end

  logic z_pending_q;
  logic sweep_start_q;
  logic z_start;
  logic z_busy;
  assign z_busy = z_issue_q || z_valid_q != '0;
  // the first products trail the channel pass by eight elements, so that the seven-element
  // sum never reads a channel value not yet written
  assign z_start = state_q == ST_RUN && scale_done_q && (!issue_q || issue_n_q >= 6'd8) &&
      !z_busy && z_started_count_q < usable_count && z_started_count_q <= sweep_count_q &&
      !z_pending_q;
  assign sweep_start = state_q == ST_RUN && !sweep_issuing && !sweep_start_q &&
      sweep_count_q < usable_count && z_done_count_q > sweep_count_q;
  assign sweep_position = order[sweep_count_q[1:0]];
  assign sweep_clear = req_take || (state_q != ST_IDLE && stale);

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      carrier_q <= '0;
      entry_q <= '0;
      gen_q <= '0;
      root_q <= '0;
      ifo_q <= '0;
      wanted_q <= '0;
      smooth_q <= 1'b0;
      z_issue_q <= 1'b0;
      z_n_q <= '0;
      z_position_q <= '0;
      z_set_q <= 1'b0;
      z_valid_q <= '0;
      z_pipe_n_q <= '0;
      z_pipe_set_q <= '0;
      z_pipe_position_q <= '0;
      z_done_count_q <= '0;
      z_started_count_q <= '0;
      z_pending_q <= 1'b0;
      sweep_count_q <= '0;
      sweep_start_q <= 1'b0;
      db_count_q <= '0;
      db_best_q <= '0;
      db_sent_q <= '0;
      sss_result_valid_o <= 1'b0;
      sss_result_o <= '0;
    end else begin
      sss_result_valid_o <= 1'b0;
      z_valid_q <= {z_valid_q[Z_PIPE-2:0], z_issue_q};
      z_pipe_n_q <= {z_pipe_n_q[Z_PIPE-2:0], z_n_q};
      z_pipe_set_q <= {z_pipe_set_q[Z_PIPE-2:0], z_set_q};
      z_pipe_position_q <= {z_pipe_position_q[Z_PIPE-2:0], z_position_q};
      sweep_start_q <= sweep_start;

      case (state_q)
        ST_IDLE: begin
          if (req_take) begin
            state_q <= ST_CAPTURE;
            carrier_q <= req_carrier_i;
            entry_q <= req_entry_i;
            gen_q <= req_gen_i;
            root_q <= req_root_i;
            ifo_q <= req_ifo_i;
            wanted_q <= req_positions_i;
            smooth_q <= cfg_smooth_i;
          end
        end

        ST_CAPTURE: begin
          if (capture_complete && !check_busy) begin
            state_q <= pss_invalid_q || usable == '0 || root_q == 2'd3 ? ST_RESULT : ST_SHIFT;
          end
        end

        ST_SHIFT: begin
          if (shift_valid) begin
            state_q <= ST_RUN;
            z_done_count_q <= '0;
            z_started_count_q <= '0;
            sweep_count_q <= '0;
            z_pending_q <= 1'b0;
          end
        end

        ST_RUN: begin
          if (z_start) begin
            z_issue_q <= 1'b1;
            z_n_q <= '0;
            z_position_q <= order[z_started_count_q[1:0]];
            z_set_q <= z_started_count_q[0];
            z_started_count_q <= z_started_count_q + 1'b1;
            z_pending_q <= 1'b1;
          end
          if (z_issue_q) begin
            z_n_q <= z_n_q + 1'b1;
            if (z_n_q == 6'(SSS_LEN - 1)) z_issue_q <= 1'b0;
          end
          if (z_pending_q && !z_issue_q && z_valid_q == '0 && !z_start) begin
            z_pending_q <= 1'b0;
            z_done_count_q <= z_done_count_q + 1'b1;
          end
          if (sweep_start) begin
            sweep_count_q <= sweep_count_q + 1'b1;
          end
          if (sweep_count_q == usable_count && !sweep_start_q && sweep_drained) begin
            state_q <= ST_CONFIDENCE;
            db_count_q <= '0;
            db_sent_q <= '0;
          end
        end

        ST_CONFIDENCE: begin
          if (db_in_valid) db_sent_q <= db_sent_q + 1'b1;
          if (db_out_valid) begin
            db_count_q <= db_count_q + 1'b1;
            if (db_count_q == 2'd0) begin
              db_best_q <= db_out;
            end else begin
              logic signed [17:0] difference;
              difference = 18'(db_best_q) - 18'(db_out);
              state_q <= ST_RESULT;
              sss_result_o.confidence <= best_metric == '0 ? '0 :
                  second_metric == '0 ? '1 : difference < 0 ? '0 : CONF_W'(difference);
            end
          end
        end

        ST_RESULT: begin
          state_q <= ST_IDLE;
          sss_result_valid_o <= 1'b1;
          sss_result_o.carrier <= carrier_q;
          sss_result_o.entry <= entry_q;
          sss_result_o.gen <= gen_q;
          sss_result_o.valid <= !pss_invalid_q && usable != '0 && root_q != 2'd3;
          sss_result_o.group <= GROUP_ID_W'(best_candidate >> 1);
          sss_result_o.half_frame <= best_candidate[0];
          sss_result_o.extended_cp <= best_position[0];
          sss_result_o.tdd <= best_position[1];
          sss_result_o.ifo <= ifo_q + IFO_W'(shift_q);
          if (pss_invalid_q || usable == '0 || root_q == 2'd3) sss_result_o.confidence <= '0;
        end

        default: state_q <= ST_IDLE;
      endcase

      // a stale entry or a soft reset ends the detection with no result
      if (state_q != ST_IDLE && state_q != ST_RESULT && stale) begin
        state_q   <= ST_IDLE;
        z_issue_q <= 1'b0;
        z_valid_q <= '0;
      end
    end
  end

endmodule

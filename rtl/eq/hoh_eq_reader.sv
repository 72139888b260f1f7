module hoh_eq_reader
  import hoh_pkg::*;
  import hoh_eq_pkg::*;
  import hoh_eq_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort_i,

    input hoh_bw_e                bw_i,
    input logic                   mode_i,

    input  logic        job_valid_i,
    output logic        job_ready_o,
    input  hoh_eq_job_t job_i,
    output logic        active_o,
    output hoh_eq_job_t active_job_o,
    output logic        done_o,

    input hoh_eq_exp_t [NUM_BUFS-1:0][1:0] data_exp_i,
    input hoh_eq_pbuf_t [NUM_PBUFS-1:0]    pbuf_i,

    // one enable and address per parity and symbol buffer, so that each drives one buffer
    output logic [1:0][NUM_BUFS-1:0]                  data_rd_en_o,
    output logic [1:0][NUM_BUFS-1:0][DATA_ADDR_W-1:0] data_rd_addr_o,
    input  hoh_cplx_t [1:0]             data_rd_data_i,

    // bank {antenna, port, parity}
    output logic                          pilot_rd_en_o,
    output logic [7:0][PILOT_ADDR_W-1:0]  pilot_rd_addr_o,
    input  hoh_cplx_t [7:0]               pilot_rd_data_i,

    output logic         elem_valid_o,
    output hoh_eq_elem_t elem_o
);

  localparam int unsigned READ_LATENCY = 2;
  localparam logic [31:0] LOG2_PER_CODE = 32'd21770;
  localparam logic signed [HEXP_W+1:0] SIGMA_SHIFT_MAX = (HEXP_W + 2)'(SIGMA_W - 16);
  localparam logic signed [HEXP_W+1:0] SIGMA_SHIFT_MIN = (HEXP_W + 2)'(16);

  typedef logic signed [15:0] value_t;
  typedef logic signed [16:0] difference_t;
  typedef logic signed [18:0] triple_t;
  typedef logic signed [25:0] weighted_t;
  typedef logic signed [20:0] partial_t;
  typedef logic signed [35:0] joined_t;
  typedef logic signed [26:0] interpolated_t;

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_SETUP0,
    READ_SETUP1,
    READ_SETUP2,
    READ_SETUP3,
    READ_SETUP4,
    READ_RUN
  } read_state_e;

  // frequency interpolation state of one reference role and port
  typedef struct packed {
    logic            active;
    logic [M_W-1:0]  m;
    logic [2:0]      w;
  } walk_t;

  // what a read carries to its data
  typedef struct packed {
    logic                 phase;
    logic [15:0]          weight;
    logic [1:0][15:0]     fraction;
    logic [1:0]           left_odd;
    logic                 re_odd;
    logic [4:0]           y_shift;
    logic [1:0][4:0]      h_shift;
    hoh_eq_meta_t         meta;
  } tag_t;

  read_state_e state_q;
  hoh_eq_job_t job_q;
  logic [RE_W-1:0] elements;
  logic [RE_W-1:0] half;
  logic [M_W-1:0] pilot_last;

  assign elements = bw_elements(bw_i);
  assign half = elements >> 1;
  assign pilot_last = bw_pilots(bw_i) - M_W'(1);

  // symbol setup
  hoh_eq_exp_t [1:0] y_exp_q;
  hoh_eq_exp_t [1:0][1:0] h_exp_q;
  hoh_eq_exp_t y_max_q;
  hoh_eq_exp_t h_max_q;
  hoh_eq_exp_t power_exp_q;
  logic signed [DB_W:0] sigma_db_q;
  logic signed [31:0] sigma_log_q;
  logic [1:0][4:0] y_shift_q;
  logic [1:0][1:0][4:0] h_shift_q;
  logic signed [HEXP_W+1:0] sigma_shift_q;
  logic [7:0][15:0] sigma_row_q;
  logic [2:0] sigma_pick_q;
  logic [SIGMA_W+16:0] sigma_mantissa_q;
  logic [SIGMA_W-1:0] sigma_q;
  logic mode_q;
  logic [1:0][1:0][2:0] offset_q;

  function automatic logic [4:0] clamp_shift(hoh_eq_exp_t difference);
    return difference > hoh_eq_exp_t'(31) ? 5'd31 : 5'(difference);
  endfunction

  function automatic hoh_eq_exp_t max2(hoh_eq_exp_t a, hoh_eq_exp_t b);
    return a > b ? a : b;
  endfunction

  always_ff @(posedge clk) begin
    logic signed [DB_W:0] difference;
    case (state_q)
      READ_SETUP0: begin
        y_exp_q <= data_exp_i[job_q.buffer];
        h_exp_q[0] <= pbuf_i[job_q.earlier].exponent;
        h_exp_q[1] <= pbuf_i[job_q.later].exponent;
        offset_q[0] <= pbuf_i[job_q.earlier].offset;
        offset_q[1] <= pbuf_i[job_q.later].offset;
        difference = (DB_W + 1)'(pbuf_i[job_q.later].power_db) - (DB_W + 1)'(pbuf_i[job_q.later].sinr_db);
        sigma_db_q <= difference;
        mode_q <= mode_i;
      end
      READ_SETUP1: begin
        y_max_q <= max2(y_exp_q[0], y_exp_q[1]);
        h_max_q <= max2(max2(h_exp_q[0][0], h_exp_q[0][1]), max2(h_exp_q[1][0], h_exp_q[1][1]));
        power_exp_q <= max2(h_exp_q[1][0], h_exp_q[1][1]);
        sigma_log_q <= 32'(sigma_db_q) * $signed({1'b0, LOG2_PER_CODE[30:0]});
      end
      READ_SETUP2: begin
        for (int antenna = 0; antenna < 2; antenna++) begin
          y_shift_q[antenna] <= clamp_shift(y_max_q - y_exp_q[antenna]);
          for (int role = 0; role < 2; role++)
            h_shift_q[role][antenna] <= clamp_shift(h_max_q - h_exp_q[role][antenna]);
        end
        // sigma^2 = 2^15 2^(f/256) 2^(i - 15) in the units of the later pilots, taken to the
        // units of the aligned channel, with fraction bits so that a weak channel still gets a
        // fine noise term
        sigma_shift_q <= (HEXP_W + 2)'(sigma_log_q >>> 24) - (HEXP_W + 2)'(15) +
            ((HEXP_W + 2)'(power_exp_q) <<< 1) - ((HEXP_W + 2)'(h_max_q) <<< 1) +
            (HEXP_W + 2)'(GRAM_FRAC);
        // the exp2 table is read as a row of eight neighbouring entries and the entry picked
        // from the registered row, because the whole table took more than a cycle
        for (int column = 0; column < 8; column++) begin
          sigma_row_q[column] <= eq_exp2({sigma_log_q[23:19], 3'(column)});
        end
        sigma_pick_q <= sigma_log_q[18:16];
      end
      READ_SETUP3: begin
        sigma_mantissa_q <= (SIGMA_W + 17)'(sigma_row_q[sigma_pick_q]);
      end
      READ_SETUP4: begin
        if (sigma_shift_q >= SIGMA_SHIFT_MAX) sigma_q <= '1;
        else if (sigma_shift_q >= 0) sigma_q <= SIGMA_W'(sigma_mantissa_q << sigma_shift_q);
        else if (sigma_shift_q > -SIGMA_SHIFT_MIN)
          sigma_q <= SIGMA_W'(sigma_mantissa_q >> (-sigma_shift_q)) | SIGMA_W'(1);
        else sigma_q <= SIGMA_W'(1);
      end
      default: ;
    endcase
  end

  // element walk, two cycles per element
  logic phase_q;
  logic [RE_W-1:0] count_q;
  walk_t [1:0][1:0] walk_q;
  logic last_element;

  assign last_element = count_q == elements - RE_W'(1);
  assign job_ready_o = state_q == READ_IDLE && !abort_i;
  assign active_o = state_q != READ_IDLE;
  assign active_job_o = job_q;

  function automatic walk_t walk_start(logic [2:0] offset);
    walk_t walk;
    walk.active = offset == '0;
    walk.m = '0;
    walk.w = '0;
    return walk;
  endfunction

  function automatic walk_t walk_step(walk_t walk, logic [2:0] offset, logic [RE_W-1:0] next_re);
    walk_t next;
    next = walk;
    if (walk.active) begin
      if (walk.w == 3'd5) begin
        next.w = '0;
        next.m = walk.m + 1'b1;
      end else begin
        next.w = walk.w + 1'b1;
      end
    end else if (next_re == RE_W'(offset)) begin
      next.active = 1'b1;
    end
    return next;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= READ_IDLE;
      job_q <= '0;
      phase_q <= 1'b0;
      count_q <= '0;
      walk_q <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      case (state_q)
        READ_IDLE: begin
          if (job_valid_i && !abort_i) begin
            job_q <= job_i;
            state_q <= READ_SETUP0;
          end
        end
        READ_SETUP0: state_q <= READ_SETUP1;
        READ_SETUP1: state_q <= READ_SETUP2;
        READ_SETUP2: state_q <= READ_SETUP3;
        READ_SETUP3: state_q <= READ_SETUP4;
        READ_SETUP4: begin
          state_q <= READ_RUN;
          phase_q <= 1'b0;
          count_q <= '0;
          for (int role = 0; role < 2; role++)
            for (int port = 0; port < 2; port++)
              walk_q[role][port] <= walk_start(offset_q[role][port]);
        end
        default: begin
          phase_q <= !phase_q;
          if (phase_q) begin
            count_q <= count_q + 1'b1;
            for (int role = 0; role < 2; role++)
              for (int port = 0; port < 2; port++)
                walk_q[role][port] <= walk_step(walk_q[role][port], offset_q[role][port],
                                                count_q + 1'b1);
            if (last_element) begin
              state_q <= READ_IDLE;
              done_o <= 1'b1;
            end
          end
        end
      endcase
      if (abort_i) state_q <= READ_IDLE;
    end
  end

  // read requests
  logic issue;
  tag_t issue_tag;
  tag_t [READ_LATENCY-1:0] tag_q;
  logic [READ_LATENCY-1:0] tag_valid_q;
  logic [PBUF_W-1:0] read_pbuf;

  assign issue = state_q == READ_RUN;
  assign read_pbuf = phase_q ? job_q.later : job_q.earlier;

  function automatic logic [15:0] sixth(logic [2:0] w);
    case (w)
      3'd1: return 16'd5461;
      3'd2: return 16'd10923;
      3'd3: return 16'd16384;
      3'd4: return 16'd21845;
      3'd5: return 16'd27307;
      default: return 16'd0;
    endcase
  endfunction

  always_comb begin
    walk_t walk;
    issue_tag = '0;
    issue_tag.phase = phase_q;
    issue_tag.weight = job_q.weight;
    issue_tag.re_odd = count_q[0];
    issue_tag.y_shift = y_shift_q[phase_q];
    issue_tag.h_shift = h_shift_q[phase_q];
    for (int port = 0; port < 2; port++) begin
      walk = walk_q[phase_q][port];
      issue_tag.left_odd[port] = walk.m[0];
      issue_tag.fraction[port] = walk.active && walk.m != pilot_last ? sixth(walk.w) : 16'd0;
    end
    issue_tag.meta.last = last_element;
    issue_tag.meta.mrc = mode_q;
    issue_tag.meta.invalid = job_q.invalid;
    issue_tag.meta.slot = job_q.slot;
    issue_tag.meta.symbol = job_q.symbol;
    issue_tag.meta.k = count_q < half ? SUBC_W'(count_q) - SUBC_W'(half) :
        SUBC_W'(count_q) - SUBC_W'(half) + SUBC_W'(1);
    issue_tag.meta.count = count_q;
    issue_tag.meta.shift = y_max_q - h_max_q;
    issue_tag.meta.sigma = sigma_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_rd_en_o <= '0;
      pilot_rd_en_o <= 1'b0;
      tag_valid_q <= '0;
    end else begin
      data_rd_en_o <= '0;
      if (issue) data_rd_en_o[count_q[0]][job_q.buffer] <= 1'b1;
      pilot_rd_en_o <= issue;
      tag_valid_q <= {tag_valid_q[READ_LATENCY-2:0], issue};
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  always_ff @(posedge clk) begin
    walk_t walk;
    logic [M_W-1:0] right;
    logic [M_W-1:0] even_m;
    logic [M_W-1:0] odd_m;
    if (issue) begin
      data_rd_addr_o[count_q[0]][job_q.buffer] <= (phase_q ? DATA_ADDR_W'(RE_MAX / 2) : '0) +
          (count_q >> 1);
      for (int port = 0; port < 2; port++) begin
        walk = walk_q[phase_q][port];
        right = walk.m == pilot_last ? walk.m - 1'b1 : walk.m + 1'b1;
        even_m = walk.m[0] ? right : walk.m;
        odd_m = walk.m[0] ? walk.m : right;
        for (int antenna = 0; antenna < 2; antenna++) begin
          pilot_rd_addr_o[{antenna[0], port[0], 1'b0}] <= pbuf_base(read_pbuf) +
              PILOT_ADDR_W'(even_m >> 1);
          pilot_rd_addr_o[{antenna[0], port[0], 1'b1}] <= pbuf_base(read_pbuf) +
              PILOT_ADDR_W'(odd_m >> 1);
        end
      end
    end
    tag_q <= {tag_q[READ_LATENCY-2:0], issue_tag};
  end
  // verilator lint_on UNUSEDSIGNAL

  // read data, interpolation in frequency
  logic a_valid_q;
  tag_t a_tag_q;
  hoh_cplx_t [7:0] a_pilot_q;
  hoh_cplx_t a_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_valid_q <= 1'b0;
    else a_valid_q <= tag_valid_q[READ_LATENCY-1] && !abort_i;
  end

  always_ff @(posedge clk) begin
    a_tag_q <= tag_q[READ_LATENCY-1];
    a_pilot_q <= pilot_rd_data_i;
    a_y_q <= data_rd_data_i[tag_q[READ_LATENCY-1].re_odd];
  end

  logic b_valid_q;
  tag_t b_tag_q;
  value_t [1:0][1:0][1:0] b_left_q;
  difference_t [1:0][1:0][1:0] b_diff_q;
  hoh_cplx_t b_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_valid_q <= 1'b0;
    else b_valid_q <= a_valid_q;
  end

  always_ff @(posedge clk) begin
    hoh_cplx_t left;
    hoh_cplx_t right;
    b_tag_q <= a_tag_q;
    for (int antenna = 0; antenna < 2; antenna++) begin
      for (int port = 0; port < 2; port++) begin
        left = a_pilot_q[{antenna[0], port[0], a_tag_q.left_odd[port]}];
        right = a_pilot_q[{antenna[0], port[0], !a_tag_q.left_odd[port]}];
        b_left_q[antenna][port][0] <= left.re;
        b_left_q[antenna][port][1] <= left.im;
        b_diff_q[antenna][port][0] <= 17'(right.re) - 17'(left.re);
        b_diff_q[antenna][port][1] <= 17'(right.im) - 17'(left.im);
      end
    end
    b_y_q.re <= round_shift(17'(a_y_q.re), a_tag_q.y_shift);
    b_y_q.im <= round_shift(17'(a_y_q.im), a_tag_q.y_shift);
  end

  // the fraction times the difference, registered as the partials of the fraction's four nibbles
  logic c_valid_q;
  tag_t c_tag_q;
  value_t [1:0][1:0][1:0] c_left_q;
  partial_t [1:0][1:0][1:0][3:0] c_partial_q;
  hoh_cplx_t c_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) c_valid_q <= 1'b0;
    else c_valid_q <= b_valid_q;
  end

  always_ff @(posedge clk) begin
    c_tag_q <= b_tag_q;
    c_left_q <= b_left_q;
    c_y_q <= b_y_q;
    for (int antenna = 0; antenna < 2; antenna++)
      for (int port = 0; port < 2; port++)
        for (int part = 0; part < 2; part++)
          for (int nibble = 0; nibble < 4; nibble++)
            c_partial_q[antenna][port][part][nibble] <= partial_t'(b_diff_q[antenna][port][part]) *
                $signed({1'b0, b_tag_q.fraction[port][4*nibble+:4]});
  end

  // left + round(difference x fraction / 2^15), the partials joined
  localparam joined_t JOIN_HALF = joined_t'(1) <<< 14;

  logic join_valid_q;
  tag_t join_tag_q;
  logic signed [1:0][1:0][1:0][16:0] join_value_q;
  hoh_cplx_t join_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) join_valid_q <= 1'b0;
    else join_valid_q <= c_valid_q;
  end

  // verilator lint_off UNUSEDSIGNAL
  always_ff @(posedge clk) begin
    join_tag_q <= c_tag_q;
    join_y_q <= c_y_q;
    for (int antenna = 0; antenna < 2; antenna++)
      for (int port = 0; port < 2; port++)
        for (int part = 0; part < 2; part++) begin
          joined_t sum;
          sum = (joined_t'(c_left_q[antenna][port][part]) <<< 15) + JOIN_HALF;
          for (int nibble = 0; nibble < 4; nibble++)
            sum = sum + (joined_t'(c_partial_q[antenna][port][part][nibble]) <<< (4 * nibble));
          join_value_q[antenna][port][part] <= 17'(sum >>> 15);
        end
  end
  // verilator lint_on UNUSEDSIGNAL

  // a shift that rounds to nearest, so no bias builds up in the channel
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic signed [15:0] round_shift(logic signed [16:0] value, logic [4:0] shift);
    logic signed [17:0] rounded;
    if (shift == '0) return 16'(value);
    rounded = (18'(value) + (18'sd1 <<< (shift - 1'b1))) >>> shift;
    return 16'(rounded);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic d_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  tag_t d_tag_q;
  // verilator lint_on UNUSEDSIGNAL
  hoh_cplx_t [1:0][1:0] d_h_q;
  hoh_cplx_t d_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) d_valid_q <= 1'b0;
    else d_valid_q <= join_valid_q;
  end

  always_ff @(posedge clk) begin
    d_tag_q <= join_tag_q;
    d_y_q <= join_y_q;
    for (int antenna = 0; antenna < 2; antenna++) begin
      for (int port = 0; port < 2; port++) begin
        d_h_q[antenna][port].re <= round_shift(join_value_q[antenna][port][0],
                                               join_tag_q.h_shift[antenna]);
        d_h_q[antenna][port].im <= round_shift(join_value_q[antenna][port][1],
                                               join_tag_q.h_shift[antenna]);
      end
    end
  end

  // the two phases of an element, then interpolation in time
  hoh_cplx_t [1:0][1:0] before_q;
  hoh_cplx_t y0_q;
  logic e_valid_q;
  hoh_eq_meta_t e_meta_q;
  hoh_cplx_t [1:0][1:0] e_before_q;
  difference_t [1:0][1:0][1:0] e_diff_q;
  triple_t [1:0][1:0][1:0] e_triple_q;
  hoh_cplx_t [1:0] e_y_q;
  logic [1:0][3:0][3:1] e_digit_q;

  function automatic triple_t triple_difference(value_t later, value_t earlier);
    return (triple_t'(later) <<< 1) + triple_t'(later) - (triple_t'(earlier) <<< 1) -
        triple_t'(earlier);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) e_valid_q <= 1'b0;
    else e_valid_q <= d_valid_q && d_tag_q.phase;
  end

  always_ff @(posedge clk) begin
    if (d_valid_q && !d_tag_q.phase) begin
      before_q <= d_h_q;
      y0_q <= d_y_q;
    end
    e_meta_q <= d_tag_q.meta;
    // The weight's base-4 digits are registered one-hot, so that no logic lies between the
    // weight and the selections that every product makes of it.
    for (int byte_index = 0; byte_index < 2; byte_index++)
      for (int digit = 0; digit < 4; digit++)
        for (int multiple = 1; multiple < 4; multiple++)
          e_digit_q[byte_index][digit][multiple] <=
              d_tag_q.weight[8*byte_index+2*digit+:2] == 2'(multiple);
    e_before_q <= before_q;
    e_y_q <= {d_y_q, y0_q};
    for (int antenna = 0; antenna < 2; antenna++) begin
      for (int port = 0; port < 2; port++) begin
        e_diff_q[antenna][port][0] <= 17'(d_h_q[antenna][port].re) - 17'(before_q[antenna][port].re);
        e_diff_q[antenna][port][1] <= 17'(d_h_q[antenna][port].im) - 17'(before_q[antenna][port].im);
        e_triple_q[antenna][port][0] <= triple_difference(d_h_q[antenna][port].re,
                                                          before_q[antenna][port].re);
        e_triple_q[antenna][port][1] <= triple_difference(d_h_q[antenna][port].im,
                                                          before_q[antenna][port].im);
      end
    end
  end

  // the weighted difference, registered as the partials of the weight's two bytes, each the sum of
  // the difference's multiples that the byte's four digits select
  logic f_valid_q;
  hoh_eq_meta_t f_meta_q;
  hoh_cplx_t [1:0][1:0] f_before_q;
  weighted_t [1:0][1:0][1:0] f_high_q;
  weighted_t [1:0][1:0][1:0] f_low_q;
  hoh_cplx_t [1:0] f_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_valid_q <= 1'b0;
    else f_valid_q <= e_valid_q;
  end

  function automatic weighted_t byte_product(difference_t difference, triple_t triple,
                                             logic [3:0][3:1] digits);
    weighted_t sum;
    triple_t row;
    sum = '0;
    for (int digit = 0; digit < 4; digit++) begin
      row = (digits[digit][1] ? triple_t'(difference) : '0) |
          (digits[digit][2] ? triple_t'(difference) <<< 1 : '0) | (digits[digit][3] ? triple : '0);
      sum = sum + (weighted_t'(row) <<< (2 * digit));
    end
    return sum;
  endfunction

  always_ff @(posedge clk) begin
    f_meta_q <= e_meta_q;
    f_before_q <= e_before_q;
    f_y_q <= e_y_q;
    for (int antenna = 0; antenna < 2; antenna++)
      for (int port = 0; port < 2; port++)
        for (int part = 0; part < 2; part++) begin
          f_high_q[antenna][port][part] <= byte_product(e_diff_q[antenna][port][part],
                                                        e_triple_q[antenna][port][part],
                                                        e_digit_q[1]);
          f_low_q[antenna][port][part] <= byte_product(e_diff_q[antenna][port][part],
                                                       e_triple_q[antenna][port][part],
                                                       e_digit_q[0]);
        end
  end

  // before + round(weighted difference / 2^16), as one sum over 2^8 of the value before, the
  // high partial, the low partial over 2^8 and the rounding half
  function automatic interpolated_t delta_sum(value_t earlier, weighted_t high, weighted_t low);
    return (interpolated_t'(earlier) <<< 8) + interpolated_t'(high) + (interpolated_t'(low) >>> 8) +
        (interpolated_t'(1) <<< 7);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) elem_valid_o <= 1'b0;
    else elem_valid_o <= f_valid_q;
  end

  always_ff @(posedge clk) begin
    elem_o.meta <= f_meta_q;
    elem_o.y <= f_y_q;
    for (int antenna = 0; antenna < 2; antenna++) begin
      for (int port = 0; port < 2; port++) begin
        elem_o.h[antenna][port].re <= 16'(delta_sum(f_before_q[antenna][port].re,
                                                    f_high_q[antenna][port][0],
                                                    f_low_q[antenna][port][0]) >>> 8);
        elem_o.h[antenna][port].im <= 16'(delta_sum(f_before_q[antenna][port].im,
                                                    f_high_q[antenna][port][1],
                                                    f_low_q[antenna][port][1]) >>> 8);
      end
    end
  end

endmodule

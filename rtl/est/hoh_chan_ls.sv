// the shared tag, job and element structs are read only in part here
/* verilator lint_off UNUSEDSIGNAL */
module hoh_chan_ls
  import hoh_pkg::*;
  import hoh_chan_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned NUM_ENTRIES = 8,
    localparam int unsigned NUM_CELLS = NUM_CARRIERS * NUM_ENTRIES,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS)
) (
    input logic clk,
    input logic rst_n,

    input hoh_cell_cfg_t [NUM_CELLS-1:0] cell_cfg_i,

    input logic           post_elem_valid_i,
    input hoh_elem_beat_t post_elem_beat_i,

    // pilot table port of the register block
    input  logic                    regs_pilot_wr_valid_i,
    input  logic                    regs_pilot_rd_valid_i,
    input  logic [  CELL_IDX_W-1:0] regs_pilot_cell_i,
    input  logic [PILOT_ADDR_W-1:0] regs_pilot_addr_i,
    input  logic [            31:0] regs_pilot_wr_data_i,
    output logic                    regs_pilot_rd_valid_o,
    output logic [            31:0] regs_pilot_rd_data_o,

    output logic                         ls_valid_o,
    output hoh_chan_ls_t                 ls_o,
    output logic         [NUM_CELLS-1:0] ls_table_read_o
);

  localparam int unsigned TABLE_INDEX_W = 14;
  localparam logic [15:0] SIXTH = 16'd10923;

  // job filter and lane pick
  logic accept;
  logic lane0_pilot;
  logic lane1_pilot;

  always_comb begin
    accept = post_elem_valid_i && !post_elem_beat_i.tag.inverse &&
        (post_elem_beat_i.tag.job_type inside {JOB_TRACK, JOB_DATA}) &&
        is_reference_symbol(post_elem_beat_i.tag.extended_cp, post_elem_beat_i.tag.symbol);
    lane0_pilot = post_elem_beat_i.lane_valid[0] && post_elem_beat_i.elem0.kind == ELEM_PILOT;
    lane1_pilot = post_elem_beat_i.lane_valid[1] && post_elem_beat_i.elem1.kind == ELEM_PILOT;
  end

  logic                             s1_valid_q;
  hoh_chan_ls_t                     s1_q;
  logic                             s2_valid_q;
  hoh_chan_ls_t                     s2_q;
  logic         [             11:0] s2_re_q;
  logic         [TABLE_INDEX_W-1:0] s2_base_q;
  logic                             s3_valid_q;
  hoh_chan_ls_t                     s3_q;
  logic         [             11:0] s3_re_q;
  logic         [TABLE_INDEX_W-1:0] s3_base_q;
  logic                             s4_valid_q;
  hoh_chan_ls_t                     s4_q;
  logic         [TABLE_INDEX_W-1:0] s4_index_q;
  logic         [   CELL_IDX_W-1:0] s4_cell_q;
  logic                             s5_valid_q;
  hoh_chan_ls_t                     s5_q;
  logic         [              3:0] s5_lane_q;
  logic                             s5_read_q;
  logic         [   CELL_IDX_W-1:0] s5_cell_q;
  logic                             s6_valid_q;
  hoh_chan_ls_t                     s6_q;
  logic         [              1:0] s6_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q;
    end
  end

  // beat register
  hoh_elem_t pilot_elem;
  hoh_tag_t  tag;
  logic      unused_fields;

  assign pilot_elem = lane0_pilot ? post_elem_beat_i.elem0 : post_elem_beat_i.elem1;
  assign tag = post_elem_beat_i.tag;
  assign unused_fields = ^{pilot_elem.kind, tag.job_type, tag.position,
                           tag.inverse, tag.ifo, tag.ramp_step, tag.symbol};

  always_ff @(posedge clk) begin
    if (accept) begin
      hoh_elem_t elem;
      elem = pilot_elem;
      s1_q.first <= post_elem_beat_i.first;
      s1_q.last <= post_elem_beat_i.last;
      s1_q.pilot_valid <= lane0_pilot || lane1_pilot;
      s1_q.job.carrier <= tag.carrier;
      s1_q.job.bw <= chan_size_bw(tag.size);
      s1_q.job.antenna <= tag.antenna;
      s1_q.job.entry <= tag.entry;
      s1_q.job.gen <= tag.gen;
      s1_q.job.slot <= tag.slot;
      s1_q.job.second <= tag.symbol != '0;
      s1_q.job.extended_cp <= tag.extended_cp;
      s1_q.job.start_index <= tag.start_index;
      s1_q.job.param_set <= tag.param_set;
      s1_q.job.invalid <= tag.invalid;
      s1_q.job.grid_valid <= tag.grid_valid;
      s1_q.job.grid <= tag.grid;
      s1_q.job.pdp_valid <= tag.pdp_valid;
      s1_q.job.pdp <= tag.pdp;
      s1_q.job.exponent <= XEXP_W'(post_elem_beat_i.exponent) + XEXP_W'(1);
      s1_q.pilot.port <= elem.port;
      s1_q.pilot.m <= '0;
      s1_q.pilot.offset <= '0;
      s1_q.pilot.k <= elem.k;
      s1_q.pilot.value <= elem.value;
    end
  end

  // resource element index and table block
  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      logic [SUBC_W-1:0] half;
      logic [6:0] block;
      half = chan_half_band(s1_q.job.bw);
      s2_q <= s1_q;
      s2_re_q <= s1_q.pilot.k[SUBC_W-1] ? s1_q.pilot.k + half : s1_q.pilot.k + half - 12'd1;
      block = {s1_q.job.slot, s1_q.job.second, s1_q.pilot.port};
      s2_base_q <= (TABLE_INDEX_W'(block) << 7) + (TABLE_INDEX_W'(block) << 6) + (TABLE_INDEX_W'(block) << 3);
    end
  end

  // pilot number, re divided by six
  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      logic [27:0] scaled;
      scaled = 28'(s2_re_q) * 28'(SIXTH);
      s3_q <= s2_q;
      s3_q.pilot.m <= PILOT_W'(scaled >> 16);
      s3_re_q <= s2_re_q;
      s3_base_q <= s2_base_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      logic [11:0] six_m;
      six_m = (12'(s3_q.pilot.m) << 2) + (12'(s3_q.pilot.m) << 1);
      s4_q <= s3_q;
      s4_q.pilot.offset <= 3'(s3_re_q - six_m);
      s4_index_q <= s3_base_q + TABLE_INDEX_W'(s3_q.pilot.m);
      s4_cell_q <= CELL_IDX_W'(s3_q.job.carrier * NUM_ENTRIES + 32'(s3_q.job.entry));
    end
  end

  // pilot tables
  // A pilot whose cell has changed generation skips the table, compared in the cycle of the read.
  // The cell turns FREE in the cycle its generation changes, so the hardware reads a table only in
  // TRACK and LOST and never meets a firmware access. The skipped pilot goes on with a zero code
  // to keep the job's pilot count for the noise estimate, and the store discards the job.
  logic [ NUM_CELLS-1:0]       table_read;
  logic [ NUM_CELLS-1:0][31:0] table_data;
  logic                        fw_read_q;
  logic [CELL_IDX_W-1:0]       fw_cell_q;

  for (genvar cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin : g_table
    logic fw_access;
    logic hw_read;
    logic [PILOT_ADDR_W-1:0] address;

    always_comb begin
      fw_access = (regs_pilot_wr_valid_i || regs_pilot_rd_valid_i) &&
          regs_pilot_cell_i == CELL_IDX_W'(cell_index);
      hw_read = s4_valid_q && s4_q.pilot_valid && s4_cell_q == CELL_IDX_W'(cell_index) &&
          s4_q.job.gen == cell_cfg_i[cell_index].gen;
      address = fw_access ? regs_pilot_addr_i : PILOT_ADDR_W'(s4_index_q >> 4);
      table_read[cell_index] = hw_read;
    end

    hoh_ram_sp #(
        .DEPTH(PILOT_TABLE_WORDS),
        .WIDTH(32)
    ) u_table (
        .clk    (clk),
        .en_i   (fw_access || hw_read),
        .we_i   (fw_access && regs_pilot_wr_valid_i),
        .addr_i (address),
        .wdata_i(regs_pilot_wr_data_i),
        .rdata_o(table_data[cell_index])
    );
  end

  assign ls_table_read_o = table_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_read_q <= 1'b0;
      fw_cell_q <= '0;
      regs_pilot_rd_valid_o <= 1'b0;
    end else begin
      fw_read_q <= regs_pilot_rd_valid_i;
      if (regs_pilot_rd_valid_i) fw_cell_q <= regs_pilot_cell_i;
      regs_pilot_rd_valid_o <= fw_read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fw_read_q) regs_pilot_rd_data_o <= table_data[fw_cell_q];
  end

  always_ff @(posedge clk) begin
    if (s4_valid_q) begin
      s5_q <= s4_q;
      s5_read_q <= |table_read;
      s5_lane_q <= s4_index_q[3:0];
      s5_cell_q <= s4_cell_q;
    end
  end

  // code bits of the pilot
  always_ff @(posedge clk) begin
    if (s5_valid_q) begin
      logic [31:0] word;
      word = table_data[s5_cell_q];
      s6_q <= s5_q;
      s6_code_q <= s5_read_q ? word[{s5_lane_q, 1'b0}+:2] : 2'b00;
    end
  end

  // conjugate multiply by a qpsk pilot, a sign and a swap
  function automatic logic signed [SAMPLE_W-1:0] halve(logic signed [SAMPLE_W:0] value);
    logic signed [SAMPLE_W+1:0] rounded;
    rounded = ((SAMPLE_W + 2)'(value) + (SAMPLE_W + 2)'(1)) >>> 1;
    if (rounded > (SAMPLE_W + 2)'(32767)) return SAMPLE_W'(32767);
    return SAMPLE_W'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_valid_o <= 1'b0;
    end else begin
      ls_valid_o <= s6_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s6_valid_q) begin
      logic signed [SAMPLE_W:0] a;
      logic signed [SAMPLE_W:0] b;
      logic signed [SAMPLE_W:0] a_signed;
      logic signed [SAMPLE_W:0] b_signed;
      a = (SAMPLE_W + 1)'(s6_q.pilot.value.re);
      b = (SAMPLE_W + 1)'(s6_q.pilot.value.im);
      ls_o <= s6_q;
      if (s6_code_q[0]) begin
        a_signed = -a;
        b_signed = -b;
      end else begin
        a_signed = a;
        b_signed = b;
      end
      if (s6_code_q[1]) begin
        ls_o.pilot.value.re <= halve(a_signed - b);
        ls_o.pilot.value.im <= halve(b_signed + a);
      end else begin
        ls_o.pilot.value.re <= halve(a_signed + b);
        ls_o.pilot.value.im <= halve(b_signed - a);
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

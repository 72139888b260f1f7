module hoh_equalizer
  import hoh_pkg::*;
  import hoh_sched_pkg::hoh_drop_t;
  import hoh_chan_pkg::hoh_chan_ls_t;
  import hoh_eq_pkg::*;
#(
    parameter logic [ENTRY_W-1:0] SERVING_ENTRY = '0
) (
    input logic clk,
    input logic rst_n,
    input logic soft_reset_i,

    input hoh_cell_cfg_t cfg_i,
    input hoh_bw_e       bw_i,
    input logic          mode_i,

    input logic                      post_elem_valid_i,
    input hoh_elem_beat_t            post_elem_beat_i,
    input logic                      chest_ls_valid_i,
    input hoh_chan_ls_t              chest_ls_i,
    // sinr and last_index of each released record of the serving cell whose slot was measured
    input logic                     record_sinr_valid_i,
    input logic signed [  DB_W-1:0] record_sinr_i,
    input logic        [INDEX_W-1:0] record_sinr_index_i,
    input logic                      sched_drop_valid_i,
    input hoh_drop_t                 sched_drop_i,

    output logic               m_axis_eq_tvalid,
    input  logic               m_axis_eq_tready,
    output logic [TDATA_W-1:0] m_axis_eq_tdata,
    output logic [        1:0] m_axis_eq_tuser,
    output logic               m_axis_eq_tlast,

    output logic eq_drop_o
);

  // last two measured records of the serving cell
  hoh_eq_sinr_hist_t sinr_hist_q;
  logic sinr_settle;
  logic [GEN_W-1:0] sinr_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sinr_hist_q <= '0;
      sinr_gen_q <= '0;
    end else begin
      sinr_gen_q <= cfg_i.gen;
      if (soft_reset_i || cfg_i.gen != sinr_gen_q) begin
        sinr_hist_q <= '0;
      end else if (record_sinr_valid_i) begin
        sinr_hist_q.older_valid <= sinr_hist_q.newest_valid;
        sinr_hist_q.older_sinr <= sinr_hist_q.newest_sinr;
        sinr_hist_q.newest_valid <= 1'b1;
        sinr_hist_q.newest_settled <= 1'b0;
        sinr_hist_q.newest_sinr <= record_sinr_i;
        sinr_hist_q.newest_index <= record_sinr_index_i;
      end else if (sinr_settle) begin
        sinr_hist_q.newest_settled <= 1'b1;
      end
    end
  end

  // capture
  logic [1:0] data_wr_en;
  logic [1:0][BUF_W-1:0] data_wr_buffer;
  logic [1:0][DATA_ADDR_W-1:0] data_wr_addr;
  hoh_cplx_t [1:0] data_wr_data;
  logic pilot_wr_en;
  logic [2:0] pilot_wr_bank;
  logic [PILOT_ADDR_W-1:0] pilot_wr_addr;
  hoh_cplx_t pilot_wr_data;
  hoh_eq_exp_t [NUM_BUFS-1:0][1:0] data_exp;
  hoh_eq_pbuf_t [NUM_PBUFS-1:0] pbuf;
  logic job_valid;
  logic job_ready;
  hoh_eq_job_t job;
  logic reader_active;
  hoh_eq_job_t reader_job;
  logic reader_done;
  logic capture_discard;

  hoh_eq_capture #(
      .SERVING_ENTRY(SERVING_ENTRY)
  ) u_capture (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_reset_i     (soft_reset_i),
      .cfg_i            (cfg_i),
      .bw_i             (bw_i),
      .post_elem_valid_i(post_elem_valid_i),
      .post_elem_beat_i (post_elem_beat_i),
      .ls_valid_i       (chest_ls_valid_i),
      .ls_i             (chest_ls_i),
      .drop_valid_i     (sched_drop_valid_i),
      .drop_i           (sched_drop_i),
      .data_wr_en_o     (data_wr_en),
      .data_wr_buffer_o (data_wr_buffer),
      .data_wr_addr_o   (data_wr_addr),
      .data_wr_data_o   (data_wr_data),
      .pilot_wr_en_o    (pilot_wr_en),
      .pilot_wr_bank_o  (pilot_wr_bank),
      .pilot_wr_addr_o  (pilot_wr_addr),
      .pilot_wr_data_o  (pilot_wr_data),
      .data_exp_o       (data_exp),
      .pbuf_o           (pbuf),
      .job_valid_o      (job_valid),
      .job_ready_i      (job_ready),
      .job_o            (job),
      .reader_active_i  (reader_active),
      .reader_job_i     (reader_job),
      .reader_done_i    (reader_done),
      .sinr_hist_i      (sinr_hist_q),
      .sinr_settle_o    (sinr_settle),
      .discard_o        (capture_discard)
  );

  // symbol buffers and pilot store
  // Each parity bank is split into one RAM per symbol buffer, so that a read enable or address
  // register drives the macros of one buffer only.
  logic [1:0][NUM_BUFS-1:0] data_rd_en;
  logic [1:0][NUM_BUFS-1:0][DATA_ADDR_W-1:0] data_rd_addr;
  hoh_cplx_t [1:0][NUM_BUFS-1:0] buffer_rd_data;
  logic [1:0][BUF_W-1:0] data_rd_buffer_q;
  hoh_cplx_t [1:0] data_rd_data;
  logic pilot_rd_en;
  logic [7:0][PILOT_ADDR_W-1:0] pilot_rd_addr;
  hoh_cplx_t [7:0] pilot_rd_data;

  for (genvar bank = 0; bank < 2; bank++) begin : g_data
    for (genvar buffer = 0; buffer < NUM_BUFS; buffer++) begin : g_buffer
      hoh_ram_1r1w #(
          .DEPTH(DATA_DEPTH),
          .WIDTH(32)
      ) u_ram (
          .clk      (clk),
          .wr_en_i  (data_wr_en[bank] && data_wr_buffer[bank] == BUF_W'(buffer)),
          .wr_addr_i(data_wr_addr[bank]),
          .wr_data_i(data_wr_data[bank]),
          .rd_en_i  (data_rd_en[bank][buffer]),
          .rd_addr_i(data_rd_addr[bank][buffer]),
          .rd_data_o(buffer_rd_data[bank][buffer])
      );
    end

    always_ff @(posedge clk) begin
      if (data_rd_en[bank] != '0) data_rd_buffer_q[bank] <= reader_job.buffer;
    end

    assign data_rd_data[bank] = buffer_rd_data[bank][data_rd_buffer_q[bank]];
  end

  for (genvar bank = 0; bank < 8; bank++) begin : g_pilot
    hoh_ram_1r1w #(
        .DEPTH(PILOT_DEPTH),
        .WIDTH(32)
    ) u_ram (
        .clk      (clk),
        .wr_en_i  (pilot_wr_en && pilot_wr_bank == 3'(bank)),
        .wr_addr_i(pilot_wr_addr),
        .wr_data_i(pilot_wr_data),
        .rd_en_i  (pilot_rd_en),
        .rd_addr_i(pilot_rd_addr[bank]),
        .rd_data_o(pilot_rd_data[bank])
    );
  end

  // reader and solve
  logic elem_valid;
  hoh_eq_elem_t elem;
  logic result_valid;
  hoh_eq_result_t result;
  logic out_drop;

  hoh_eq_reader u_reader (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort_i        (soft_reset_i),
      .bw_i           (bw_i),
      .mode_i         (mode_i),
      .job_valid_i    (job_valid),
      .job_ready_o    (job_ready),
      .job_i          (job),
      .active_o       (reader_active),
      .active_job_o   (reader_job),
      .done_o         (reader_done),
      .data_exp_i     (data_exp),
      .pbuf_i         (pbuf),
      .data_rd_en_o   (data_rd_en),
      .data_rd_addr_o (data_rd_addr),
      .data_rd_data_i (data_rd_data),
      .pilot_rd_en_o  (pilot_rd_en),
      .pilot_rd_addr_o(pilot_rd_addr),
      .pilot_rd_data_i(pilot_rd_data),
      .elem_valid_o   (elem_valid),
      .elem_o         (elem)
  );

  hoh_eq_mimo u_mimo (
      .clk           (clk),
      .rst_n         (rst_n),
      .elem_valid_i  (elem_valid),
      .elem_i        (elem),
      .result_valid_o(result_valid),
      .result_o      (result)
  );

  hoh_eq_out u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .soft_reset_i    (soft_reset_i),
      .bw_i            (bw_i),
      .result_valid_i  (result_valid),
      .result_i        (result),
      .m_axis_eq_tvalid(m_axis_eq_tvalid),
      .m_axis_eq_tready(m_axis_eq_tready),
      .m_axis_eq_tdata (m_axis_eq_tdata),
      .m_axis_eq_tuser (m_axis_eq_tuser),
      .m_axis_eq_tlast (m_axis_eq_tlast),
      .drop_o          (out_drop)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) eq_drop_o <= 1'b0;
    else eq_drop_o <= capture_discard || out_drop;
  end

endmodule

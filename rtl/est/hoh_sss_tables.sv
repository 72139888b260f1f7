module hoh_sss_tables
  import hoh_pkg::*;
  import hoh_sss_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   idle_i,
    input  logic [            1:0] root_i,
    output logic [    SSS_LEN-1:0] root_signs_o,
    // candidate reads of the sweep
    input  logic                   sweep_rd_en_i,
    input  logic [CAND_ADDR_W-1:0] sweep_rd_addr_i,
    output logic [    SSS_LEN-1:0] cand_rd_data_o,
    // table access from the register block
    input  logic                   tbl_valid_i,
    output logic                   tbl_ready_o,
    input  logic                   tbl_write_i,
    input  logic                   tbl_signs_i,
    input  logic [CAND_ADDR_W-1:0] tbl_index_i,
    input  logic                   tbl_word_i,
    input  logic [           31:0] tbl_wdata_i,
    output logic                   tbl_done_o,
    output logic [           31:0] tbl_rdata_o,
    output logic                   tbl_take_o
);

  // each table word in a ram of its own
  logic [1:0] cand_wr_en;
  logic [CAND_ADDR_W-1:0] cand_wr_addr;
  logic [31:0] cand_wr_data;
  logic cand_rd_en;
  logic [CAND_ADDR_W-1:0] cand_rd_addr;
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
      .rd_data_o(cand_rd_data_o[31:0])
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
      .rd_data_o(cand_rd_data_o[SSS_LEN-1:32])
  );

  function automatic logic [SSS_LEN-1:0] sign_row(logic [2:0][SSS_LEN-1:0] signs, logic [1:0] row);
    case (row)
      2'd0: return signs[0];
      2'd1: return signs[1];
      2'd2: return signs[2];
      default: return '0;
    endcase
  endfunction

  assign root_signs_o = sign_row(signs_q, root_i);

  // one word per access
  logic tbl_busy_q;
  logic tbl_write_q;
  logic tbl_signs_q;
  logic [1:0] tbl_row_q;
  logic tbl_word_q;
  logic tbl_take;
  logic [SSS_LEN-1:0] tbl_entry;

  assign tbl_ready_o = rst_n && idle_i && !tbl_busy_q;
  assign tbl_take = tbl_valid_i && tbl_ready_o;
  assign tbl_take_o = tbl_take;
  assign tbl_entry = tbl_signs_q ? sign_row(signs_q, tbl_row_q) : cand_rd_data_o;

  always_comb begin
    cand_rd_en   = sweep_rd_en_i;
    cand_rd_addr = sweep_rd_addr_i;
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

endmodule

module hoh_sss_capture
  import hoh_pkg::*;
  import hoh_sss_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 clear_i,
    input  logic                                                 sss_beat_i,
    input  logic                                                 pss_beat_i,
    // verilator lint_off UNUSEDSIGNAL
    input  hoh_elem_beat_t                                       elem_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic           [POSITIONS-1:0][1:0]                  sss_done_o,
    output logic           [POSITIONS-1:0]                       sss_invalid_o,
    output logic           [          1:0]                       pss_done_o,
    output logic                                                 pss_invalid_o,
    output logic signed    [    EXP_W-1:0]                       sss_exponent_o [POSITIONS][2],
    output logic signed    [    EXP_W-1:0]                       pss_exponent_o [        2],
    output logic           [POSITIONS-1:0][1:0][           15:0] sss_magnitude_o,
    // element reads, one bank per antenna and parity of k
    input  logic           [          1:0][1:0]                  bank_rd_en_i,
    input  logic           [          1:0][1:0][BANK_ADDR_W-1:0] bank_rd_addr_i,
    output logic           [          1:0][1:0][           31:0] bank_rd_data_o
);

  // sss elements with 1 <= abs(k) <= 32
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic lane_held(hoh_elem_t elem);
    return elem.k != 0 && elem.k <= SUBC_W'(32) && elem.k >= -SUBC_W'(32) && elem.kind == ELEM_SSS;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // held sss elements, so that the two lanes of a beat never meet on one bank
  logic [1:0][1:0] bank_wr_en;
  logic [1:0][1:0][BANK_ADDR_W-1:0] bank_wr_addr;
  hoh_cplx_t [1:0][1:0] bank_wr_data;

  always_comb begin
    bank_wr_en   = '0;
    bank_wr_addr = '0;
    bank_wr_data = '0;
    for (int lane = 0; lane < 2; lane++) begin
      hoh_elem_t elem;
      elem = lane == 0 ? elem_i.elem0 : elem_i.elem1;
      if (sss_beat_i && elem_i.lane_valid[lane] && lane_held(elem)) begin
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
          .rd_en_i  (bank_rd_en_i[antenna][parity]),
          .rd_addr_i(bank_rd_addr_i[antenna][parity]),
          .rd_data_o(bank_rd_data_o[antenna][parity])
      );
    end
  end

  // job bookkeeping: exponents, invalid flags, completion and magnitude bounds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_done_o <= '0;
      sss_invalid_o <= '0;
      pss_done_o <= '0;
      pss_invalid_o <= 1'b0;
      sss_exponent_o <= '{default: '0};
      pss_exponent_o <= '{default: '0};
      sss_magnitude_o <= '0;
    end else if (clear_i) begin
      sss_done_o <= '0;
      sss_invalid_o <= '0;
      pss_done_o <= '0;
      pss_invalid_o <= 1'b0;
      sss_magnitude_o <= '0;
    end else begin
      if (sss_beat_i) begin
        sss_exponent_o[elem_i.tag.position][elem_i.tag.antenna] <= elem_i.exponent;
        if (elem_i.tag.invalid) sss_invalid_o[elem_i.tag.position] <= 1'b1;
        if (elem_i.last) sss_done_o[elem_i.tag.position][elem_i.tag.antenna] <= 1'b1;
        for (int lane = 0; lane < 2; lane++) begin
          hoh_elem_t elem;
          elem = lane == 0 ? elem_i.elem0 : elem_i.elem1;
          if (elem_i.lane_valid[lane] && lane_held(elem)) begin
            sss_magnitude_o[elem_i.tag.position][elem_i.tag.antenna] <=
                sss_magnitude_o[elem_i.tag.position][elem_i.tag.antenna] |
                part_magnitude(elem.value);
          end
        end
      end
      if (pss_beat_i) begin
        pss_exponent_o[elem_i.tag.antenna] <= elem_i.exponent;
        if (elem_i.tag.invalid) pss_invalid_o <= 1'b1;
        if (elem_i.last) pss_done_o[elem_i.tag.antenna] <= 1'b1;
      end
    end
  end

endmodule

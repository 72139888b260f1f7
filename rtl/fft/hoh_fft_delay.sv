module hoh_fft_delay #(
    parameter int unsigned DELAY = 4,
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_data_i,
    output logic [WIDTH-1:0] out_data_o,
    output logic             out_primed_o
);

  localparam int unsigned FLOP_DELAY_MAX = 16;
  localparam int unsigned COUNT_W = $clog2(DELAY + 1);

  // primed once every word read out was written after reset
  logic [COUNT_W-1:0] fill_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count_q <= '0;
    end else if (fill_count_q != COUNT_W'(DELAY)) begin
      fill_count_q <= fill_count_q + 1'b1;
    end
  end

  assign out_primed_o = fill_count_q == COUNT_W'(DELAY);

  if (DELAY <= FLOP_DELAY_MAX) begin : g_flop
    logic [WIDTH-1:0] line_q[DELAY];

    always_ff @(posedge clk) begin
      line_q[0] <= in_data_i;
      for (int i = 1; i < DELAY; i++) begin
        line_q[i] <= line_q[i-1];
      end
    end

    assign out_data_o = line_q[DELAY-1];
  end else begin : g_ram
    localparam int unsigned ADDR_W = $clog2(DELAY);

    // The read address runs two ahead of the write address, so the word read now and registered
    // on the next edge was written exactly DELAY cycles before it leaves.
    logic [ADDR_W-1:0] write_addr_q;
    logic [ADDR_W-1:0] read_addr;
    logic [ WIDTH-1:0] ram_data;
    logic [ WIDTH-1:0] out_data_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_addr_q <= '0;
      end else if (write_addr_q == ADDR_W'(DELAY - 1)) begin
        write_addr_q <= '0;
      end else begin
        write_addr_q <= write_addr_q + 1'b1;
      end
    end

    always_comb begin
      if (write_addr_q >= ADDR_W'(DELAY - 2)) begin
        read_addr = write_addr_q - ADDR_W'(DELAY - 2);
      end else begin
        read_addr = write_addr_q + ADDR_W'(2);
      end
    end

    hoh_ram_1r1w #(
        .DEPTH(DELAY),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk      (clk),
        .wr_en_i  (1'b1),
        .wr_addr_i(write_addr_q),
        .wr_data_i(in_data_i),
        .rd_en_i  (1'b1),
        .rd_addr_i(read_addr),
        .rd_data_o(ram_data)
    );

    always_ff @(posedge clk) begin
      out_data_q <= ram_data;
    end

    assign out_data_o = out_data_q;
  end

endmodule

module hoh_fifo
  import hoh_ram_pkg::FLOP_MAX_BITS;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic [          WIDTH-1:0] in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic [          WIDTH-1:0] out_data_o,
    output logic [$clog2(DEPTH+1)-1:0] level_o
);

  localparam bit USE_RAM = WIDTH * DEPTH > FLOP_MAX_BITS;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  logic               push;
  logic               pop;
  logic [LEVEL_W-1:0] level_q;
  logic [LEVEL_W-1:0] level_next;
  logic               in_ready_q;
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic               rd_advance;

  assign push = in_valid_i && in_ready_q;
  assign pop  = out_valid_o && out_ready_i;

  // occupancy
  always_comb begin
    level_next = level_q;
    if (clear_i) begin
      level_next = '0;
    end else if (push && !pop) begin
      level_next = level_q + 1'b1;
    end else if (pop && !push) begin
      level_next = level_q - 1'b1;
    end
  end

  // ready is registered and low in reset, so nothing is accepted before the first edge after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      in_ready_q <= 1'b0;
    end else begin
      level_q <= level_next;
      in_ready_q <= level_next != FULL_LEVEL;
    end
  end

  assign in_ready_o = in_ready_q;
  assign level_o = level_q;

  // pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q == LAST_PTR ? '0 : wr_ptr_q + 1'b1;
      end
      if (rd_advance) begin
        rd_ptr_q <= rd_ptr_q == LAST_PTR ? '0 : rd_ptr_q + 1'b1;
      end
    end
  end

  if (USE_RAM) begin : g_ram
    localparam int unsigned PREFETCH = 2;

    logic [LEVEL_W-1:0] stored_q;
    logic               read_pending_q;
    logic [        1:0] prefetch_count_q;
    logic [  WIDTH-1:0] prefetch_data_q    [PREFETCH];
    logic [        1:0] prefetch_after_pop;
    logic               prefetch_slot;
    logic [  WIDTH-1:0] ram_rd_data;

    // RAM reads run ahead into a two-entry prefetch buffer to cover the read latency
    assign prefetch_after_pop = prefetch_count_q + 2'(read_pending_q) - 2'(pop);
    assign prefetch_slot = 1'(prefetch_count_q - 2'(pop));
    assign rd_advance = (stored_q != '0) && (prefetch_after_pop < 2'(PREFETCH));

    hoh_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk      (clk),
        .wr_en_i  (push),
        .wr_addr_i(wr_ptr_q),
        .wr_data_i(in_data_i),
        .rd_en_i  (rd_advance),
        .rd_addr_i(rd_ptr_q),
        .rd_data_o(ram_rd_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stored_q <= '0;
        read_pending_q <= 1'b0;
        prefetch_count_q <= '0;
      end else if (clear_i) begin
        stored_q <= '0;
        read_pending_q <= 1'b0;
        prefetch_count_q <= '0;
      end else begin
        stored_q <= stored_q + LEVEL_W'(push) - LEVEL_W'(rd_advance);
        read_pending_q <= rd_advance;
        prefetch_count_q <= prefetch_after_pop;
      end
    end

    // a returning word lands behind whatever is left after this cycle's pop
    always_ff @(posedge clk) begin
      if (pop) begin
        prefetch_data_q[0] <= prefetch_data_q[1];
      end
      if (read_pending_q) begin
        prefetch_data_q[prefetch_slot] <= ram_rd_data;
      end
    end

    assign out_valid_o = prefetch_count_q != '0;
    assign out_data_o  = prefetch_data_q[0];
  end else begin : g_flop
    logic [WIDTH-1:0] storage[DEPTH];

    assign rd_advance = pop;

    always_ff @(posedge clk) begin
      if (push) begin
        storage[wr_ptr_q] <= in_data_i;
      end
    end

    assign out_valid_o = level_q != '0;
    assign out_data_o  = storage[rd_ptr_q];
  end

endmodule

module hoh_reset_sync (
    input  logic clk,
    input  logic rst_n_async_i,
    output logic rst_n_o
);

  (* async_reg = "true" *)logic release_meta_q;
  (* async_reg = "true" *)logic release_q;

  always_ff @(posedge clk or negedge rst_n_async_i) begin
    if (!rst_n_async_i) begin
      release_meta_q <= 1'b0;
      release_q <= 1'b0;
    end else begin
      release_meta_q <= 1'b1;
      release_q <= release_meta_q;
    end
  end

  assign rst_n_o = release_q;

endmodule

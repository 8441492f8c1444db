// Reset synchronizer

module bn_rst_sync #(
    parameter int unsigned STAGES = 3
) (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst
);

  // Assert at once and release on the clock, so readies fall with the reset
  logic [STAGES-1:0] chain_q;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      chain_q <= '1;
    end else begin
      chain_q <= {chain_q[STAGES-2:0], 1'b0};
    end
  end

  assign rst = chain_q[STAGES-1];

endmodule

// Level catch across clocks

module bn_catch #(
    parameter int unsigned CATCH_STAGES = 3
) (
    input  logic clk,
    input  logic rst,
    input  logic peer_in,
    output logic peer_seen,
    output logic peer_held
);

  logic caught;

  // Set the chain at once from the other domain's register, so a level that rises and falls
  // while this clock is stopped is still held when the clock returns. For a reset the other
  // domain waits for the chain to clear before it trusts this side's hold state, so the chain
  // outlasts this side's first step on the reset.
  bn_rst_sync #(
      .STAGES(CATCH_STAGES)
  ) u_catch (
      .clk        (clk),
      .rst_n_async(!peer_in),
      .rst        (caught)
  );

  // Resample the chain, because its set arrives between edges. Assume the
  // other side's level is high while this side is in reset.
  bn_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync (
      .clk (clk),
      .rst (rst),
      .din (caught),
      .dout(peer_seen)
  );

  assign peer_held = caught;

endmodule

// Reset catch across clocks

module bn_rst_catch #(
    parameter int unsigned CATCH_STAGES = 3
) (
    input  logic clk,
    input  logic rst,
    input  logic peer_rst,
    output logic peer_rst_seen,
    output logic peer_rst_held
);

  logic caught;

  // Set the chain at once on the other domain's reset, so a reset that starts
  // and ends while this clock is stopped is still held when the clock returns.
  // The other domain waits for the chain to clear before it trusts this side's
  // hold state, so the chain outlasts this side's first step on the reset.
  bn_rst_sync #(
      .STAGES(CATCH_STAGES)
  ) u_catch (
      .clk        (clk),
      .rst_n_async(!peer_rst),
      .rst        (caught)
  );

  // Resample the chain, because its set arrives between edges. Assume the
  // other side is in reset while this one is.
  bn_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync (
      .clk (clk),
      .rst (rst),
      .din (caught),
      .dout(peer_rst_seen)
  );

  assign peer_rst_held = caught;

endmodule

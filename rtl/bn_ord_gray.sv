// Gray count source

module bn_ord_gray #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned ADD_W = 4
) (
    input  logic             clk,
    input  logic             run,
    input  logic             clear,
    input  logic [ADD_W-1:0] add,
    output logic [WIDTH-1:0] gray
);

  // The hold handshake clears these registers, never the local reset, so a
  // reset cannot send a count change ahead of its stop request.
  logic [WIDTH-1:0] count_q;
  logic [WIDTH-1:0] pending_q;
  logic [WIDTH-1:0] gray_q;
  logic [WIDTH-1:0] pending_sum;
  logic             step;
  logic [WIDTH-1:0] count_next;

  // Step by one per cycle, so exactly one Gray bit changes
  assign pending_sum = pending_q + WIDTH'(add);
  assign step = run && (pending_sum != '0);
  assign count_next = count_q + WIDTH'(step);

  always_ff @(posedge clk) begin
    if (clear) begin
      count_q   <= '0;
      pending_q <= '0;
      gray_q    <= '0;
    end else if (run) begin
      count_q   <= count_next;
      pending_q <= pending_sum - WIDTH'(step);
      gray_q    <= count_next ^ (count_next >> 1);
    end
  end

  assign gray = gray_q;

endmodule

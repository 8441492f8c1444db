// Checker of the owed-read tracker

module bn_owed_chk #(
    parameter int unsigned INT_W = 3
) (
    input logic             clk_y,
    input logic             rst_y,
    input logic [INT_W-1:0] int_count,
    input logic             int_take,
    input logic             int_given,
    input logic             int_dropped
);

  // Every internal read that leaves y's transmit unit was counted in, and the count never wraps
  a_int_no_underflow :
  assert property (@(posedge clk_y) disable iff (rst_y)
      (INT_W + 1)'(int_count) + (INT_W + 1)'(int_take) >=
      (INT_W + 1)'(int_given) + (INT_W + 1)'(int_dropped));

  a_int_no_overflow :
  assert property (@(posedge clk_y) disable iff (rst_y)
      int_take |-> (int_count != '1) || int_given || int_dropped);

endmodule

bind bn_owed bn_owed_chk #(
    .INT_W(INT_W)
) u_owed_chk (
    .clk_y      (clk_y),
    .rst_y      (rst_y),
    .int_count  (int_count_q),
    .int_take   (int_take),
    .int_given  (int_given),
    .int_dropped(int_dropped)
);

// Cross-unit assertions

module bn_top_chk (
    input logic a_clk,
    input logic a_rst,
    input logic b_clk,
    input logic b_rst,

    // Refusal slots of reads toward B, in B's clock
    input logic       ab_rd_run,
    input logic       ab_requester_down,
    input logic [7:0] ab_held_slots,
    input logic [7:0] ab_queued_refusals,

    // Refusal slots of reads toward A, in A's clock
    input logic       ba_rd_run,
    input logic       ba_requester_down,
    input logic [7:0] ba_held_slots,
    input logic [7:0] ba_queued_refusals
);

  // bn_ord holds exactly one slot per refusal queued in bn_npt while its read half runs
  a_ab_refusal_slots :
  assert property (@(posedge b_clk) disable iff (b_rst)
      ab_rd_run && !ab_requester_down |-> ab_held_slots == ab_queued_refusals);

  a_ba_refusal_slots :
  assert property (@(posedge a_clk) disable iff (a_rst)
      ba_rd_run && !ba_requester_down |-> ba_held_slots == ba_queued_refusals);

endmodule

bind bn_top bn_top_chk u_top_chk (
    .a_clk             (a_clk),
    .a_rst             (a_rst),
    .b_clk             (b_clk),
    .b_rst             (b_rst),
    .ab_rd_run         (u_ord_ab.rd_run),
    .ab_requester_down (a_down_in_b),
    .ab_held_slots     (8'(u_ord_ab.u_rd_np.held_q)),
    .ab_queued_refusals(8'(u_npt_ab.u_drain.refuse_count_q)),
    .ba_rd_run         (u_ord_ba.rd_run),
    .ba_requester_down (b_down_in_a),
    .ba_held_slots     (8'(u_ord_ba.u_rd_np.held_q)),
    .ba_queued_refusals(8'(u_npt_ba.u_drain.refuse_count_q))
);

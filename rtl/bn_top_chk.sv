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
    input logic [7:0] ba_queued_refusals,

    // Status of B toward A, raw in B's clock, and B's reset caught in A's clock
    input logic b_tags_busy,
    input logic b_wr_busy,
    input logic b_caught_in_a,
    input logic b_rst_in_a,

    // Status of A toward B, raw in A's clock, and A's reset caught in B's clock
    input logic a_tags_busy,
    input logic a_wr_busy,
    input logic a_caught_in_b,
    input logic a_rst_in_b
);

  logic b_reset_seen_q;
  logic a_reset_seen_q;

  // bn_ord holds exactly one slot per refusal queued in bn_npt while its read half runs
  a_ab_refusal_slots :
  assert property (@(posedge b_clk) disable iff (b_rst)
      ab_rd_run && !ab_requester_down |-> ab_held_slots == ab_queued_refusals);

  a_ba_refusal_slots :
  assert property (@(posedge a_clk) disable iff (a_rst)
      ba_rd_run && !ba_requester_down |-> ba_held_slots == ba_queued_refusals);

  // Track a caught reset that came from the other side's own reset
  // The caught level also rises in a side's own reset, and the other side may then be busy.
  always_ff @(posedge a_clk) begin
    if (a_rst) begin
      b_reset_seen_q <= 1'b0;
    end else if (b_caught_in_a) begin
      b_reset_seen_q <= 1'b1;
    end else if (!b_rst_in_a) begin
      b_reset_seen_q <= 1'b0;
    end
  end

  always_ff @(posedge b_clk) begin
    if (b_rst) begin
      a_reset_seen_q <= 1'b0;
    end else if (a_caught_in_b) begin
      a_reset_seen_q <= 1'b1;
    end else if (!a_rst_in_b) begin
      a_reset_seen_q <= 1'b0;
    end
  end

  // Check that the status mask hides no work of a side out of reset
  // The held completions are left out, because a completion that arrives for a tag lost in the
  // reset keeps the ingress busy for a few cycles and is then dropped.
  a_b_status_masked :
  assert property (@(posedge a_clk) disable iff (a_rst)
      b_rst_in_a && (b_caught_in_a || b_reset_seen_q) && !b_rst
      |-> !(b_tags_busy || b_wr_busy));

  a_a_status_masked :
  assert property (@(posedge b_clk) disable iff (b_rst)
      a_rst_in_b && (a_caught_in_b || a_reset_seen_q) && !a_rst
      |-> !(a_tags_busy || a_wr_busy));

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
    .ba_queued_refusals(8'(u_npt_ba.u_drain.refuse_count_q)),
    .b_tags_busy       (ab_npt_tags_busy),
    .b_wr_busy         (u_ord_ba.wr_busy_q),
    .b_caught_in_a     (b_rst_held_in_a),
    .b_rst_in_a        (b_rst_in_a),
    .a_tags_busy       (ba_npt_tags_busy),
    .a_wr_busy         (u_ord_ab.wr_busy_q),
    .a_caught_in_b     (a_rst_held_in_b),
    .a_rst_in_b        (a_rst_in_b)
);

// bn_tx assertions

module bn_tx_chk #(
    parameter int unsigned GEN_SLOTS = 4,
    parameter int unsigned HOLD_HDR_DEPTH = 2
) (
    input logic clk,
    input logic rst,

    // Holding buffers and slots
    input logic p_push,
    input logic p_full,
    input logic np_push,
    input logic np_full,
    input logic cpl_push,
    input logic cpl_full,
    input logic p_head_valid,
    input logic [2:0] p_hdr_count,
    input logic cpl_head_valid,
    input logic [2:0] cpl_hdr_count,
    input logic cpl_open,
    input logic [2:0] gen_used,
    input logic gen_take,
    input logic gen_avail,
    input logic [2:0] gen_count,

    // Work held toward the port
    input logic tx_valid,
    input logic gen_push,
    input logic held
);

  // Holding buffers never overrun
  a_p_push :
  assert property (@(posedge clk) disable iff (rst) p_push |-> !p_full);
  a_np_push :
  assert property (@(posedge clk) disable iff (rst) np_push |-> !np_full);
  a_cpl_push :
  assert property (@(posedge clk) disable iff (rst) cpl_push |-> !cpl_full);

  // Every held beat has its header, and no header slot overruns
  a_p_hdr_held :
  assert property (@(posedge clk) disable iff (rst) p_head_valid |-> (p_hdr_count != '0));
  a_cpl_hdr_held :
  assert property (@(posedge clk) disable iff (rst) cpl_head_valid |-> (cpl_hdr_count != '0));
  a_p_hdr_bound :
  assert property (@(posedge clk) disable iff (rst) p_hdr_count <= 3'(HOLD_HDR_DEPTH));
  a_cpl_hdr_bound :
  assert property (@(posedge clk) disable iff (rst) cpl_hdr_count <= 3'(HOLD_HDR_DEPTH));

  // A completion started on the port has its next beat held, so a link down always finds a
  // beat to drop
  a_cpl_open_held :
  assert property (@(posedge clk) disable iff (rst) cpl_open |-> cpl_head_valid);

  // Generated-completion slots
  a_gen_bound :
  assert property (@(posedge clk) disable iff (rst) gen_used <= 3'(GEN_SLOTS));
  a_gen_take :
  assert property (@(posedge clk) disable iff (rst) gen_take |-> gen_avail);
  a_gen_queue :
  assert property (@(posedge clk) disable iff (rst) gen_count <= gen_used);
  // Count as held every TLP taken in until it has left
  a_held_push :
  assert property (@(posedge clk) disable iff (rst) (p_push || np_push || cpl_push || gen_push) |=> held);
  a_held_port :
  assert property (@(posedge clk) disable iff (rst) tx_valid |-> held);

  a_gen_no_wrap :
  assert property (@(posedge clk) disable iff (rst) !(($past(
      gen_used
  ) == 3'd0) && (gen_used == 3'd7)));

endmodule

bind bn_tx bn_tx_chk #(
    .GEN_SLOTS     (GEN_SLOTS),
    .HOLD_HDR_DEPTH(HOLD_HDR_DEPTH)
) u_bn_tx_chk (
    .clk           (clk),
    .rst           (rst),
    .p_push        (p_push),
    .p_full        (p_full),
    .np_push       (np_push),
    .np_full       (np_full),
    .cpl_push      (cpl_push),
    .cpl_full      (cpl_full),
    .p_head_valid  (head_valid[0]),
    .p_hdr_count   (3'(u_hold_p.hdr_count)),
    .cpl_head_valid(head_valid[2]),
    .cpl_hdr_count (3'(u_hold_cpl.hdr_count)),
    .cpl_open      (open_src[2]),
    .gen_used      (3'(u_gen.used)),
    .gen_take      (gen_slot.take),
    .gen_avail     (gen_slot.avail),
    .gen_count     (3'(u_gen.count)),
    .tx_valid      (tx.p_valid || tx.np_valid || tx.cpl_valid),
    .gen_push      (u_gen.ur_push || u_gen.rsp_push),
    .held          (held)
);

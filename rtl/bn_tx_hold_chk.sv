// Held request assertions

module bn_tx_hold_chk
  import bn_pkg::*;
(
    input logic clk,
    input logic rst,

    // Port starts
    input logic             p_start,
    input logic             np_start,
    input logic [HDR_W-1:0] port_hdr,

    // Egress state
    input logic                bus_master_en,
    input logic                requester_down,
    input logic [MAX_TAGS-1:0] tag_live,

    // Departure reported to the tag table
    input logic                 sent,
    input logic [TAG_IDX_W-1:0] sent_tag
);

  logic [TAG_IDX_W-1:0] port_tag;
  logic [ MAX_TAGS-1:0] live_before;

  assign port_tag = TAG_IDX_W'(hdr_req_tag(port_hdr));

  always_ff @(posedge clk) begin
    live_before <= tag_live;
  end

  // Forwarded requests stop one cycle after bus mastering is turned off
  a_p_master :
  assert property (@(posedge clk) disable iff (rst) p_start |-> $past(bus_master_en));
  a_np_master :
  assert property (@(posedge clk) disable iff (rst) np_start |-> $past(bus_master_en));

  // A read leaves only with a tag that was in use and not ending in the cycle before
  a_np_tag_live :
  assert property (@(posedge clk) disable iff (rst) np_start |-> live_before[port_tag]);

  // Every read that leaves is reported to the tag table in the same cycle, with its own tag
  a_np_sent :
  assert property (@(posedge clk) disable iff (rst) np_start == sent);
  a_np_sent_tag :
  assert property (@(posedge clk) disable iff (rst) np_start |-> sent_tag == port_tag);

  // Reads of a requester that went down stay behind
  a_np_requester_up :
  assert property (@(posedge clk) disable iff (rst) np_start |-> !$past(requester_down));

endmodule

bind bn_tx bn_tx_hold_chk u_bn_tx_hold_chk (
    .clk           (clk),
    .rst           (rst),
    .p_start       (tx.p_valid && tx.p_ready && tx.sop),
    .np_start      (tx.np_valid && tx.np_ready),
    .port_hdr      (tx.hdr),
    .bus_master_en (cfg.bus_master_en),
    .requester_down(peer_down),
    .tag_live      (tags.tag_live),
    .sent          (tags.tx_sent),
    .sent_tag      (tags.tx_sent_tag)
);

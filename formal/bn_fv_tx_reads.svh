// Reads held at the transmit port

// A granted read waits in bn_tx until its first beat is taken or bn_tx drops it. bn_tx lets
// the head of its queue leave one way per cycle. Here any held read may leave in any cycle,
// which includes every order bn_tx can produce.
logic [NUM_TAGS-1:0] tx_read_q;
logic [TAG_W-1:0] send_tag;
logic [TAG_W-1:0] drop_tag;
logic send_read;
logic drop_read;
logic tx_cancel_q;
logic [TAG_W-1:0] tx_cancel_tag_q;

assign send_tag = any_sent_tag[TAG_W-1:0];
assign drop_tag = any_drop_tag[TAG_W-1:0];

// Take a first beat only while the link has been in L0 for a cycle, so never under
// containment, and never for a read that bn_ord withdrew and cancelled
assign send_read = !rst && any_sent && tx_read_q[send_tag] && !link_contain &&
    !(ord_cancel && ord_cancel_tag == TAG_IDX_W'(send_tag));

// Drop a held read in any cycle, as a link down, a requester down or bus mastering off does,
// but not in a cycle in which a read is taken, because both pop the head
assign drop_read = !rst && any_drop && tx_read_q[drop_tag] && !send_read;

// Hold a read from its grant while its tag stays live. bn_tx marks a read whose tag has left
// use and drops it silently, so a read that is held here has had a live tag in every cycle
// from its grant up to the last one.
always_ff @(posedge clk) begin
  if (rst) begin
    tx_read_q <= '0;
  end else begin
    for (int tag = 0; tag < int'(NUM_TAGS); tag++) begin
      if (grant && grant_tag == TAG_W'(tag)) begin
        tx_read_q[tag] <= 1'b1;
      end else if ((send_read && send_tag == TAG_W'(tag)) ||
                   (drop_read && drop_tag == TAG_W'(tag)) || !alloc.tag_live[tag] ||
                   (ord_cancel && ord_cancel_tag == TAG_IDX_W'(tag))) begin
        tx_read_q[tag] <= 1'b0;
      end
    end
  end
end

// Report a dropped read in the next cycle, as bn_tx does from its register
always_ff @(posedge clk) begin
  if (rst) begin
    tx_cancel_q <= 1'b0;
    tx_cancel_tag_q <= '0;
  end else begin
    tx_cancel_q <= drop_read;
    tx_cancel_tag_q <= drop_tag;
  end
end

always_comb begin
  alloc.tx_sent = send_read;
  alloc.tx_sent_tag = TAG_IDX_W'(send_tag);
  alloc.tx_cancel = tx_cancel_q;
  alloc.tx_cancel_tag = TAG_IDX_W'(tx_cancel_tag_q);
end

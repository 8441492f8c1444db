// Tag ownership and drain properties of bn_npt for simulation

module bn_npt_prop_chk #(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned NUM_TAGS = 64,
    parameter int unsigned NUM_LINES = 512,
    parameter int unsigned AGE_LIMIT = 8,
    parameter int unsigned DRAIN_SLACK = 8,
    parameter int unsigned NP_DEPTH = 8,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS)
) (
    input logic             clk,
    input logic             rst,
    input logic             tick,
    input logic             link_contain,
    input logic             requester_down,
    input logic             grant,
    input logic [TAG_W-1:0] grant_tag,
    input logic             sent,
    input logic [TAG_W-1:0] sent_tag,
    input logic             refuse_take,
    input logic             timeout_stall,
    input logic             end_push,
    input logic [TAG_W-1:0] end_tag,
    input logic             release_push,
    input logic [TAG_W-1:0] release_tag,
    input logic [  TAG_W:0] free_count,
    input logic [  TAG_W:0] free_head,
    input logic [TAG_W-1:0] free_list     [NUM_TAGS],
    input logic [      2:0] tag_state     [NUM_TAGS],
    input logic             out_valid,
    input logic             out_ready,
    input logic             cpl_held
);

  // Every tag is owned by its post-reset quarantine until first released
  logic [NUM_TAGS-1:0] owned_q;
  logic [TAG_W:0] owned_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      owned_q <= '1;
    end else begin
      if (end_push) owned_q[end_tag] <= 1'b0;
      if (release_push) owned_q[release_tag] <= 1'b0;
      if (grant) owned_q[grant_tag] <= 1'b1;
    end
  end

  always_comb begin
    owned_count = '0;
    for (int tag = 0; tag < int'(NUM_TAGS); tag++) begin
      owned_count = owned_count + (TAG_W + 1)'(owned_q[tag]);
    end
  end

  a_grant_free_tag :
  assert property (@(posedge clk) disable iff (rst) grant |-> !owned_q[grant_tag]);

  a_end_owned_tag :
  assert property (@(posedge clk) disable iff (rst) end_push |-> owned_q[end_tag]);

  a_release_owned_tag :
  assert property (@(posedge clk) disable iff (rst) release_push |-> owned_q[release_tag]);

  a_one_free_per_tag :
  assert property (@(posedge clk) disable iff (rst)
      end_push && release_push |-> end_tag != release_tag);

  a_tags_conserved :
  assert property (@(posedge clk) disable iff (rst)
      owned_count + free_count == (TAG_W + 1)'(NUM_TAGS));

  // A tag is owned exactly when its state is not free, and the free list holds
  // each free tag once
  localparam logic [2:0] TAG_FREE = 3'd0;
  logic [NUM_TAGS-1:0] state_owned;
  logic [NUM_TAGS-1:0] listed_free;
  logic listed_once;
  logic [TAG_W-1:0] listed[NUM_TAGS];

  always_comb begin
    listed_once = 1'b1;
    for (int pos = 0; pos < int'(NUM_TAGS); pos++) begin
      listed[pos] = free_list[TAG_W'(free_head)+TAG_W'(pos)];
    end
    for (int tag = 0; tag < int'(NUM_TAGS); tag++) begin
      state_owned[tag] = (tag_state[tag] != TAG_FREE);
    end
    for (int pos = 0; pos < int'(NUM_TAGS); pos++) begin
      listed_free[pos] = ((TAG_W + 1)'(pos) >= free_count) || (tag_state[listed[pos]] == TAG_FREE);
      for (int other = 0; other < pos; other++) begin
        if ((TAG_W + 1)'(pos) < free_count && listed[pos] == listed[other]) listed_once = 1'b0;
      end
    end
  end

  a_owned_not_free :
  assert property (@(posedge clk) disable iff (rst) state_owned == owned_q);

  a_free_list_free :
  assert property (@(posedge clk) disable iff (rst) &listed_free);

  a_free_list_once :
  assert property (@(posedge clk) disable iff (rst) listed_once);

  // An owned tag ages for at most two timeout intervals after its grant or the departure of its
  // read. The flush, delivery and release steps
  // between them move one tag or one beat per cycle, so they are bounded in cycles, not ticks.
  localparam logic [2:0] TAG_BUSY = 3'd1;
  localparam logic [2:0] TAG_PEND = 3'd2;
  localparam logic [2:0] TAG_OWED = 3'd3;
  localparam logic [2:0] TAG_QUAR = 3'd4;
  localparam logic [2:0] TAG_DONE = 3'd5;
  localparam int unsigned SERIAL_BOUND = 3 * NUM_TAGS + NUM_LINES * (512 / DATA_W) + NP_DEPTH + 32;

  logic [NUM_TAGS-1:0][7:0] owned_ticks_q;
  logic [NUM_TAGS-1:0][15:0] serial_cycles_q;
  logic [NUM_TAGS-1:0] stalled_q;

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_tag
    logic timed;
    logic serial;

    // Count ticks only where the tag ages, and cycles where it waits its turn
    assign timed = (tag_state[tag] == TAG_BUSY) || (tag_state[tag] == TAG_QUAR);
    assign serial = ((tag_state[tag] == TAG_PEND) && !timeout_stall) ||
        (tag_state[tag] == TAG_OWED) || (tag_state[tag] == TAG_DONE);

    always_ff @(posedge clk) begin
      if (rst || !owned_q[tag] || (grant && grant_tag == TAG_W'(tag)) ||
          (sent && sent_tag == TAG_W'(tag))) begin
        owned_ticks_q[tag] <= '0;
        serial_cycles_q[tag] <= '0;
        stalled_q[tag] <= 1'b0;
      end else begin
        if (tick && timed && owned_ticks_q[tag] != 8'hFF) begin
          owned_ticks_q[tag] <= owned_ticks_q[tag] + 1'b1;
        end
        if (serial && serial_cycles_q[tag] != 16'hFFFF) begin
          serial_cycles_q[tag] <= serial_cycles_q[tag] + 1'b1;
        end
        if ((out_valid && !out_ready) || requester_down) begin
          stalled_q[tag] <= 1'b1;
        end
      end
    end

    a_tag_returns :
    assert property (@(posedge clk) disable iff (rst)
        !stalled_q[tag] |-> owned_ticks_q[tag] <= 8'(2 * AGE_LIMIT + 4));

    a_tag_turns :
    assert property (@(posedge clk) disable iff (rst)
        !stalled_q[tag] |-> serial_cycles_q[tag] <= 16'(SERIAL_BOUND));
  end

  // After link down, owed and stored completions leave within their bound
  logic [15:0] ready_cycles_q;

  always_ff @(posedge clk) begin
    if (rst || !link_contain || refuse_take) begin
      ready_cycles_q <= '0;
    end else if (out_ready && ready_cycles_q != 16'hFFFF) begin
      ready_cycles_q <= ready_cycles_q + 1'b1;
    end
  end

  a_drain_bound :
  assert property (@(posedge clk) disable iff (rst)
      ready_cycles_q > 16'(NUM_LINES + NUM_TAGS + DRAIN_SLACK) |-> !cpl_held);

  // Owed completions leave within the delivery bound, counted in ready cycles
  // in which one is still held. NUM_LINES counts beats, which are the
  // specification's 64-byte lines at the default bus width.
  localparam int unsigned DELIVERY_BOUND = NUM_LINES + NUM_TAGS + NP_DEPTH + 32;

  logic [15:0] owed_ready_q;

  always_ff @(posedge clk) begin
    if (rst || !link_contain) begin
      owed_ready_q <= '0;
    end else if (out_ready && cpl_held && owed_ready_q != 16'hFFFF) begin
      owed_ready_q <= owed_ready_q + 1'b1;
    end
  end

  a_delivery_bound :
  assert property (@(posedge clk) disable iff (rst) owed_ready_q <= 16'(DELIVERY_BOUND));

endmodule

bind bn_npt bn_npt_prop_chk #(
    .DATA_W   (DATA_W),
    .NUM_TAGS (NUM_TAGS),
    .NUM_LINES(NUM_LINES),
    .AGE_LIMIT(AGE_LIMIT),
    .NP_DEPTH (NP_DEPTH)
) u_prop_chk (
    .clk           (clk),
    .rst           (rst),
    .tick          (tick),
    .link_contain  (link_contain),
    .requester_down(requester_down),
    .grant         (u_tags.grant),
    .grant_tag     (alloc.tag[$clog2(NUM_TAGS)-1:0]),
    .sent          (alloc.tx_sent),
    .sent_tag      (alloc.tx_sent_tag[$clog2(NUM_TAGS)-1:0]),
    .refuse_take   (u_tags.refuse_take),
    .timeout_stall (u_tags.timeout_stall),
    .end_push      (u_tags.end_push),
    .end_tag       (u_tags.update_tag),
    .release_push  (u_tags.release_valid),
    .release_tag   (u_tags.release_tag),
    .free_count    (u_tags.free_tail_q - u_tags.free_head_q),
    .free_head     (u_tags.free_head_q),
    .free_list     (u_tags.free_list_q),
    .tag_state     (u_tags.state_q),
    .out_valid     (cpl_out.valid),
    .out_ready     (cpl_out.ready),
    .cpl_held      (cpl_held)
);

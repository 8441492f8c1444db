// Non-posted tracker assertions

module bn_npt_chk
  import bn_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 64,
    parameter int unsigned NUM_LINES = 512,
    parameter int unsigned LINE_CNT_W = 12,
    parameter int unsigned HDR_CNT_W = 12,
    parameter int unsigned NP_DEPTH = 8,
    parameter int unsigned AGE_W = 4,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned REFUSE_CNT_W = $clog2(NP_DEPTH + 1),
    localparam int unsigned PTR_W = $clog2(NUM_LINES) + 1
) (
    input logic clk,
    input logic rst,
    input logic requester_down,
    input logic link_contain,
    input logic [15:0] func_id,

    // Ports
    input logic alloc_valid,
    input logic alloc_ready,
    input logic alloc_refuse,
    input logic [TAG_W-1:0] alloc_tag,
    input logic refuse_take,
    input logic cancel,
    input logic [TAG_IDX_W-1:0] cancel_tag,
    input logic tx_cancel,
    input logic [TAG_IDX_W-1:0] tx_cancel_tag,
    input logic tx_sent,
    input logic [TAG_IDX_W-1:0] tx_sent_tag,
    input logic [REFUSE_CNT_W-1:0] refuse_count,
    input logic in_valid,
    input logic in_ready,
    input logic in_eop,
    input logic in_malformed,
    input logic unexp_valid,
    input logic entry_valid,
    input logic out_valid,
    input logic out_ready,
    input logic out_sop,
    input logic out_eop,
    input logic [HDR_W-1:0] out_hdr,
    input logic quarantine,

    // Tag table
    input logic [3*NUM_TAGS-1:0] state_bits,
    input logic [NUM_TAGS-1:0][AGE_W-1:0] tag_ages,
    input logic [LINE_CNT_W-1:0] tag_lines[NUM_TAGS],
    input logic [HDR_CNT_W-1:0] tag_hdrs[NUM_TAGS],
    input logic [TAG_W:0] free_head,
    input logic [TAG_W:0] free_tail,
    input logic [TAG_W:0] synth_head,
    input logic [TAG_W:0] synth_tail,
    input logic [LINE_CNT_W-1:0] free_lines,
    input logic [HDR_CNT_W-1:0] free_hdrs,
    input logic [LINE_CNT_W-1:0] return_lines,
    input logic [HDR_CNT_W-1:0] return_hdrs,
    input logic update_valid,
    input logic update_end,
    input logic [TAG_W-1:0] update_tag,
    input logic timeout_valid,
    input logic [HDR_W-1:0] timeout_hdr,

    // Buffer
    input logic [LINE_CNT_W-1:0] open_lines,
    input logic [PTR_W-1:0] line_wp,
    input logic [PTR_W-1:0] line_rp,
    input logic [PTR_W-1:0] alloc_ptr,
    input logic [PTR_W-1:0] commit_ptr,
    input logic [PTR_W-1:0] drain_ptr,
    input logic line_wr_valid,
    input logic line_rd_valid,
    input logic [1:0] line_bank_sel,
    input logic hdr_wr_valid,
    input logic hdr_rd_valid,
    input logic [1:0] hdr_bank_sel
);

  // Encoding of the tag states in the table
  localparam logic [2:0] STATE_FREE = 3'd0;
  localparam logic [2:0] STATE_BUSY = 3'd1;
  localparam logic [2:0] STATE_OWED = 3'd3;

  logic [2:0] state[NUM_TAGS];
  int unsigned reserved_lines;
  int unsigned reserved_hdrs;
  int unsigned free_tags;
  int unsigned busy_tags;
  logic grant;
  logic out_mid_q;
  logic [15:0] timeout_req_id;
  logic [9:0] timeout_tag;
  logic [TAG_W-1:0] sent_tag;
  logic sent_cancelled;
  logic sent_ended;
  logic restart_check_q;
  logic [TAG_W-1:0] restart_tag_q;

  // Unpack the states, streamed with tag 0 first
  always_comb begin
    for (int index = 0; index < NUM_TAGS; index++) begin
      state[index] = state_bits[3*(NUM_TAGS-1-index)+:3];
    end
  end

  always_comb begin
    reserved_lines = 0;
    reserved_hdrs = 0;
    free_tags = 0;
    busy_tags = 0;
    for (int index = 0; index < NUM_TAGS; index++) begin
      reserved_lines += int'(tag_lines[index]);
      reserved_hdrs += int'(tag_hdrs[index]);
      if (state[index] == STATE_FREE) free_tags++;
      if (state[index] == STATE_BUSY) busy_tags++;
    end
  end

  assign grant = alloc_valid && alloc_ready && !alloc_refuse;

  // Track TLP framing at the output
  always_ff @(posedge clk) begin
    if (rst) begin
      out_mid_q <= 1'b0;
    end else if (out_valid && out_ready) begin
      out_mid_q <= !out_eop;
    end
  end

  // Line and header accounting. The lines that an open completion has written still belong to
  // its tag's reservation until its last beat.
  a_lines_total :
  assert property (@(posedge clk) disable iff (rst)
      int'(free_lines) + int'(return_lines) + reserved_lines + int'(PTR_W'(line_wp - line_rp)) -
      int'(open_lines) ==
      int'(NUM_LINES));

  a_hdrs_total :
  assert property (@(posedge clk) disable iff (rst)
      int'(free_hdrs) + int'(return_hdrs) + reserved_hdrs + int'(PTR_W'(alloc_ptr - drain_ptr)) ==
      int'(NUM_LINES));

  a_stored_lines :
  assert property (@(posedge clk) disable iff (rst)
      int'(PTR_W'(line_wp - line_rp)) <= int'(NUM_LINES));

  a_commit_order :
  assert property (@(posedge clk) disable iff (rst)
      PTR_W'(alloc_ptr - drain_ptr) >= PTR_W'(commit_ptr - drain_ptr));

  // Free list holds exactly the free tags
  a_free_list :
  assert property (@(posedge clk) disable iff (rst)
      int'((TAG_W + 1)'(free_tail - free_head)) == free_tags);

  a_synth_queue :
  assert property (@(posedge clk) disable iff (rst)
      int'((TAG_W + 1)'(synth_tail - synth_head)) <= int'(NUM_TAGS));

  // A tag is granted only from the free state and ends only while busy
  a_grant_free :
  assert property (@(posedge clk) disable iff (rst) grant |-> state[alloc_tag] == STATE_FREE);

  a_end_busy :
  assert property (@(posedge clk) disable iff (rst) update_valid |-> state[update_tag] == STATE_BUSY);

  // A malformed completion, marked at its last beat, changes no tag, raises no report of its
  // own and writes no entry
  a_malformed_dropped :
  assert property (@(posedge clk) disable iff (rst)
      in_valid && in_eop && in_malformed |-> ##2 !update_valid && !unexp_valid ##1 !entry_valid);

  a_end_frees :
  assert property (@(posedge clk) disable iff (rst) update_valid && update_end |=> state[$past(
      update_tag
  )] == STATE_FREE);

  // A link-down flush leaves no read outstanding a cycle later, except one granted meanwhile
  a_flush_all :
  assert property (@(posedge clk) disable iff (rst) link_contain && !grant |=> busy_tags == 0);

  // A timeout is reported with the IDs of the read on the link, and only for an owed tag
  assign timeout_req_id = cpl_req_id(timeout_hdr);
  assign timeout_tag = cpl_tag(timeout_hdr);

  a_timeout_ids :
  assert property (@(posedge clk) disable iff (rst)
      timeout_valid |-> (timeout_req_id == func_id) && (int'(timeout_tag) < int'(NUM_TAGS)) &&
      (state[TAG_W'(timeout_tag)] == STATE_OWED));

  // A read leaves the port only with a tag in use that no cancel or flush ends in that cycle.
  // Every cancel, flush or timeout leaves the busy state, so none of them can precede the take.
  assign sent_tag = tx_sent_tag[TAG_W-1:0];
  assign sent_cancelled = link_contain || (cancel && cancel_tag == tx_sent_tag) ||
      (tx_cancel && tx_cancel_tag == tx_sent_tag);
  assign sent_ended = update_valid && update_end && update_tag == sent_tag;

  a_sent_in_use :
  assert property (@(posedge clk) disable iff (rst)
      tx_sent |-> (int'(tx_sent_tag) < int'(NUM_TAGS)) && (state[sent_tag] == STATE_BUSY) &&
      !sent_cancelled);

  // A read that leaves restarts its tag age, also in the cycle its tag would time out
  always_ff @(posedge clk) begin
    if (rst) begin
      restart_check_q <= 1'b0;
      restart_tag_q   <= '0;
    end else begin
      restart_check_q <= tx_sent && !sent_ended;
      restart_tag_q   <= sent_tag;
    end
  end

  a_sent_restart :
  assert property (@(posedge clk) disable iff (rst)
      restart_check_q |-> (state[restart_tag_q] == STATE_BUSY) && (tag_ages[restart_tag_q] == '0));

  a_no_grant_quarantine :
  assert property (@(posedge clk) disable iff (rst) quarantine |-> !grant);

  // Reads never meet a write in one bank
  a_line_bank :
  assert property (@(posedge clk) disable iff (rst)
      line_wr_valid && line_rd_valid |-> line_bank_sel[0] != line_bank_sel[1]);

  a_hdr_bank :
  assert property (@(posedge clk) disable iff (rst)
      hdr_wr_valid && hdr_rd_valid |-> hdr_bank_sel[0] != hdr_bank_sel[1]);

  // Handshakes
  a_in_promised :
  assert property (@(posedge clk) disable iff (rst) in_valid |-> $past(in_ready));

  a_out_hold :
  assert property (@(posedge clk) disable iff (rst)
      out_valid && !out_ready && !requester_down |=>
      (out_valid && $stable(
      out_hdr
  ) && $stable(
      out_sop
  ) && $stable(
      out_eop
  )) || requester_down);

  a_out_framing :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> (out_sop == !out_mid_q));

  // The refusal queue never overflows, because every refusal in it holds a non-posted slot
  a_refuse_fits :
  assert property (@(posedge clk) disable iff (rst)
      refuse_take && !requester_down |-> refuse_count < REFUSE_CNT_W'(NP_DEPTH));

endmodule

bind bn_npt bn_npt_chk #(
    .NUM_TAGS  (NUM_TAGS),
    .NUM_LINES (NUM_LINES),
    .LINE_CNT_W(LINE_CNT_W),
    .HDR_CNT_W (HDR_CNT_W),
    .NP_DEPTH  (NP_DEPTH),
    .AGE_W     ($clog2(AGE_LIMIT + 1))
) u_chk (
    .clk           (clk),
    .rst           (rst),
    .requester_down(requester_down),
    .link_contain  (link_contain),
    .func_id       (func_id),
    .alloc_valid   (alloc.valid),
    .alloc_ready   (alloc.ready),
    .alloc_refuse  (alloc.refuse),
    .alloc_tag     (alloc.tag[TAG_W-1:0]),
    .refuse_take   (refuse_take),
    .refuse_count  (u_drain.refuse_count_q),
    .cancel        (alloc.cancel),
    .cancel_tag    (alloc.cancel_tag),
    .tx_cancel     (alloc.tx_cancel),
    .tx_cancel_tag (alloc.tx_cancel_tag),
    .tx_sent       (alloc.tx_sent),
    .tx_sent_tag   (alloc.tx_sent_tag),
    .in_valid      (cpl_in.valid),
    .in_ready      (cpl_in.ready),
    .in_eop        (cpl_in.eop),
    .in_malformed  (cpl_in.meta.err_valid),
    .unexp_valid   (unexp_valid),
    .entry_valid   (hdr_wr_valid),
    .out_valid     (cpl_out.valid),
    .out_ready     (cpl_out.ready),
    .out_sop       (cpl_out.sop),
    .out_eop       (cpl_out.eop),
    .out_hdr       (cpl_out.hdr),
    .quarantine    (quarantine),
    .state_bits    ({>>{u_tags.state_q}}),
    .tag_ages      (u_tags.age_q),
    .tag_lines     (u_tags.lines_q),
    .tag_hdrs      (u_tags.hdrs_q),
    .free_head     (u_tags.free_head_q),
    .free_tail     (u_tags.free_tail_q),
    .synth_head    (u_tags.synth_head_q),
    .synth_tail    (u_tags.synth_tail_q),
    .free_lines    (u_tags.free_lines_q),
    .free_hdrs     (u_tags.free_hdrs_q),
    .return_lines  (u_tags.return_lines_q),
    .return_hdrs   (u_tags.return_hdrs_q),
    .update_valid  (update_valid),
    .update_end    (update_end),
    .update_tag    (update_tag),
    .timeout_valid (timeout_valid),
    .timeout_hdr   (timeout_hdr),
    .open_lines    (u_ingress.count_q),
    .line_wp       (u_ingress.line_wp_q),
    .line_rp       (u_drain.line_rp_q),
    .alloc_ptr     (hdr_alloc_ptr),
    .commit_ptr    (commit_ptr),
    .drain_ptr     (u_drain.drain_ptr_q),
    .line_wr_valid (line_wr_valid),
    .line_rd_valid (line_rd_valid),
    .line_bank_sel ({line_rd_idx[0], line_wr_idx[0]}),
    .hdr_wr_valid  (hdr_wr_valid),
    .hdr_rd_valid  (hdr_rd_valid),
    .hdr_bank_sel  ({hdr_rd_idx[0], hdr_wr_idx[0]})
);

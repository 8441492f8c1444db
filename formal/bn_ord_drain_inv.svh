// Queue invariants of the local containment proof

// From the cycle the link goes down the invariants hold at the start only
`define BN_FV_INV(cond) \
  if (FROM_DOWN) begin if (first_q) assume (cond); end else assert (cond)

// Every count of bn_ord is one bit wider than its queue, too narrow to order two
// counts, so each is matched against a wider ghost count and the ghosts are ordered.

function automatic logic [CH_IDX_W-1:0] cpl_slot(input logic [CH_IDX_W-1:0] base,
                                                 input logic [GW-1:0] offset);
  logic [GW-1:0] sum;
  sum = GW'(base) + offset;
  if (sum >= GW'(2 * CPL_HDR_DEPTH)) sum = sum - GW'(2 * CPL_HDR_DEPTH);
  else if (sum >= GW'(CPL_HDR_DEPTH)) sum = sum - GW'(CPL_HDR_DEPTH);
  return CH_IDX_W'(sum);
endfunction

// Ghost counts of the crossing and the read half
logic [GW-1:0] p_pub_q;
logic [1:0][GW-1:0] p_pub_seen_q;
logic [GW-1:0] p_fetch_q;
logic [GW-1:0] p_freed_q;
logic [GW-1:0] p_rel_count;
logic [2:0][GW-1:0] p_rel_seen_q;
logic [PD_CW-1:0] p_bin_q;
logic [PD_CW-1:0] p_bfreed_q;
logic [2:0][PD_CW-1:0] p_bseen_q;
logic [GW-1:0] p_sent_q;
logic [1:0][GW-1:0] p_sent_seen_q;
logic [GW-1:0] p_fwd_pub_q;
logic [1:0][GW-1:0] p_fwd_seen_q;
logic [GW-1:0] n_take_q;
logic [GW-1:0] n_pub_q;
logic [3:0][GW-1:0] n_seen_q;
logic [GW-1:0] n_fetch_q;
logic [GW-1:0] n_retired_q;
logic [2:0][GW-1:0] n_rs_q;
logic [GW-1:0] c_we_q;
logic [GW-1:0] c_pub_q;
logic [3:0][GW-1:0] c_seen_q;
logic [GW-1:0] c_fetch_q;
logic [GW-1:0] c_ret_q;
logic [2:0][GW-1:0] c_rs_q;
logic [CD_CW-1:0] c_bin_q;
logic [CD_CW-1:0] c_bfreed_q;
logic [2:0][CD_CW-1:0] c_bseen_q;
logic [NP_DEPTH-1:0][3:0] n_age_q;

assign p_rel_count = both_ran_q ? p_freed_q - GW'(dut.u_p_hdr_rel.pending_q) : '0;

always_ff @(posedge clk) begin
  if (rst) begin
    p_pub_q <= '0;
    p_pub_seen_q <= '0;
    p_fetch_q <= '0;
    p_freed_q <= '0;
    p_rel_seen_q <= '0;
    p_bin_q <= '0;
    p_bfreed_q <= '0;
    p_bseen_q <= '0;
    p_sent_q <= '0;
    p_sent_seen_q <= '0;
    p_fwd_pub_q <= '0;
    p_fwd_seen_q <= '0;
    n_take_q <= '0;
    n_pub_q <= '0;
    n_seen_q <= '0;
    n_fetch_q <= '0;
    n_retired_q <= '0;
    n_rs_q <= '0;
    c_we_q <= '0;
    c_pub_q <= '0;
    c_seen_q <= '0;
    c_fetch_q <= '0;
    c_ret_q <= '0;
    c_rs_q <= '0;
    c_bin_q <= '0;
    c_bfreed_q <= '0;
    c_bseen_q <= '0;
  end else begin
    p_pub_q <= p_pub_q + GW'(dut.p_publish);
    p_pub_seen_q <= {p_pub_seen_q[0], p_pub_q};
    p_fetch_q <= p_fetch_q + GW'(dut.rd_run && dut.p_hdr_re);
    p_freed_q <= p_freed_q + (dut.rd_run ? GW'(dut.p_hdr_release) : '0);
    p_rel_seen_q <= {p_rel_seen_q[1:0], both_ran_q ? p_rel_count : '0};
    p_bin_q <= p_bin_q + (ing.p_admit ? PD_CW'(admit_beats) : '0);
    p_bfreed_q <= p_bfreed_q + (dut.rd_run ? PD_CW'(dut.p_beat_release) : '0);
    p_bseen_q <= {p_bseen_q[1:0], both_ran_q ? dut.u_p_beat_rel.count_q : '0};
    p_sent_q <= p_sent_q + GW'(dut.rd_run && dut.sent_step);
    p_sent_seen_q <= {p_sent_seen_q[0], p_sent_q};
    p_fwd_pub_q <= p_fwd_pub_q + GW'(dut.p_fwd_publish);
    p_fwd_seen_q <= {p_fwd_seen_q[0], p_fwd_pub_q};
    n_take_q <= n_take_q + GW'(dut.u_wr.np_hdr_take);
    n_pub_q <= n_pub_q + GW'(dut.np_publish);
    n_seen_q <= {n_seen_q[2:0], n_pub_q};
    n_fetch_q <= n_fetch_q + GW'(dut.rd_run && dut.np_hdr_re);
    n_retired_q <= n_retired_q + GW'(dut.rd_run && dut.np_retire);
    n_rs_q <= {n_rs_q[1:0], n_retired_q};
    c_we_q <= c_we_q + GW'(dut.cpl_hdr_we);
    c_pub_q <= c_pub_q + GW'(dut.cpl_publish);
    c_seen_q <= {c_seen_q[2:0], c_pub_q};
    c_fetch_q <= c_fetch_q + GW'(dut.rd_run && dut.cpl_hdr_re);
    c_ret_q <= c_ret_q + GW'(dut.rd_run && dut.cpl_retire);
    c_rs_q <= {c_rs_q[1:0], c_ret_q};
    c_bin_q <= c_bin_q + CD_CW'(dut.cpl_data_we);
    c_bfreed_q <= c_bfreed_q + (dut.rd_run ? CD_CW'(dut.cpl_beat_release) : '0);
    c_bseen_q <= {c_bseen_q[1:0], both_ran_q ? dut.u_cpl_beat_rel.count_q : '0};
  end
end

// Cycles since each non-posted slot was written
always_ff @(posedge clk) begin
  for (int slot = 0; slot < int'(NP_DEPTH); slot++) begin
    if (rst) begin
      n_age_q[slot] <= '0;
    end else if (dut.np_we && dut.np_waddr == NP_IDX_W'(slot)) begin
      n_age_q[slot] <= '0;
    end else if (n_age_q[slot] != 4'hF) begin
      n_age_q[slot] <= n_age_q[slot] + 1'b1;
    end
  end
end

// Follow each half's state as its peer's synchronizer sees it
logic [1:0][1:0] wr_state_seen_q;
logic [1:0][1:0] rd_state_seen_q;
logic [1:0] wr_boot_state;
logic [1:0] rd_boot_state;

always_ff @(posedge clk) begin
  if (rst) begin
    rd_state_seen_q <= {RUN, RUN};
    wr_state_seen_q <= {RUN, RUN};
  end else begin
    rd_state_seen_q <= {rd_state_seen_q[0], dut.rd_state};
    wr_state_seen_q <= {wr_state_seen_q[0], dut.wr_state};
  end
end

function automatic logic [1:0] boot_state(input logic read_half, input logic [4:0] step);
  if (step < 5'd3) return STOP;
  if (step < 5'd6) return CLEAR;
  if (step < (read_half ? 5'd9 : 5'd13)) return READY;
  return RUN;
endfunction

assign wr_boot_state = boot_state(1'b0, boot_step);
assign rd_boot_state = boot_state(1'b1, boot_step);

// Link state and its age
always_comb begin
  if (CHECKS[0] && started) begin
    `BN_FV_INV(!contain_q || down_q);
    `BN_FV_INV(contain_q == (down_q && age_q != '0));
    `BN_FV_INV(down_q || age_q == '0);
    `BN_FV_INV(age_q <= AGE_W'(DRAIN_BOUND + 4));
  end
end

// Reset steps every half back to STOP
always_comb begin
  if (CHECKS[0] && boot_q != '0 && rst) begin
    `BN_FV_INV(dut.wr_state == STOP || dut.wr_state == CLEAR);
    `BN_FV_INV(dut.rd_state == STOP || dut.rd_state == CLEAR);
    `BN_FV_INV(boot_q == 5'd1 || (dut.wr_state == STOP && dut.rd_state == STOP));
    `BN_FV_INV(dut.u_hold_wr.u_sync_peer.stage_q[0] == {1'b1, RUN});
    `BN_FV_INV(dut.u_hold_wr.u_sync_peer.stage_q[1] == {1'b1, RUN});
    `BN_FV_INV(dut.u_hold_rd.u_sync_peer.stage_q[0] == {1'b1, RUN});
    `BN_FV_INV(dut.u_hold_rd.u_sync_peer.stage_q[1] == {1'b1, RUN});
    `BN_FV_INV(dut.u_hold_wr.unseen_q && dut.u_hold_rd.unseen_q);
    `BN_FV_INV(dut.u_hold_wr.settle_q == '0 && dut.u_hold_rd.settle_q == '0);
    `BN_FV_INV(dut.u_hold_wr.drain_q == '0 && dut.u_hold_rd.drain_q == '0);
    `BN_FV_INV(u_catch_rd_rst.u_catch.chain_q == 3'b111);
    `BN_FV_INV(u_catch_wr_rst.u_catch.chain_q == 3'b111);
    `BN_FV_INV(u_catch_rd_rst.u_sync.stage_q[0] && u_catch_rd_rst.u_sync.stage_q[1]);
    `BN_FV_INV(u_catch_wr_rst.u_sync.stage_q[0] && u_catch_wr_rst.u_sync.stage_q[1]);
  end
end

// Start-up schedule. With one clock and one reset both handshakes take the same
// steps every time, so each is pinned by its cycle count after reset.
always_comb begin
  if (CHECKS[0] && started) begin
    `BN_FV_INV(both_ran_q == (boot_step >= 5'(BOOT_RUN)));
    `BN_FV_INV(u_catch_rd_rst.u_catch.chain_q == ((boot_step == 5'd0) ? 3'b111 :
            (boot_step == 5'd1) ? 3'b110 : (boot_step == 5'd2) ? 3'b100 : 3'b000));
    `BN_FV_INV(u_catch_wr_rst.u_catch.chain_q == ((boot_step == 5'd0) ? 3'b111 :
            (boot_step == 5'd1) ? 3'b110 : (boot_step == 5'd2) ? 3'b100 : 3'b000));
    `BN_FV_INV(u_catch_rd_rst.u_sync.stage_q[0] == 1'(boot_step <= 5'd3));
    `BN_FV_INV(u_catch_rd_rst.u_sync.stage_q[1] == 1'(boot_step <= 5'd4));
    `BN_FV_INV(u_catch_wr_rst.u_sync.stage_q[0] == 1'(boot_step <= 5'd3));
    `BN_FV_INV(u_catch_wr_rst.u_sync.stage_q[1] == 1'(boot_step <= 5'd4));
    `BN_FV_INV(dut.u_hold_wr.u_sync_peer.stage_q[0] == {1'(boot_step <= 5'd3), rd_state_seen_q[0]});
    `BN_FV_INV(dut.u_hold_wr.u_sync_peer.stage_q[1] == {1'(boot_step <= 5'd4), rd_state_seen_q[1]});
    `BN_FV_INV(dut.u_hold_rd.u_sync_peer.stage_q[0] == {1'(boot_step <= 5'd3), wr_state_seen_q[0]});
    `BN_FV_INV(dut.u_hold_rd.u_sync_peer.stage_q[1] == {1'(boot_step <= 5'd4), wr_state_seen_q[1]});
    `BN_FV_INV(dut.u_hold_wr.unseen_q == (boot_step <= 5'd2) && dut.u_hold_rd.unseen_q == (boot_step <= 5'd2));
    `BN_FV_INV(dut.u_hold_wr.settle_q == ((boot_step < 5'd2) ? 2'(boot_step) : 2'd2));
    `BN_FV_INV(dut.u_hold_rd.settle_q == ((boot_step < 5'd2) ? 2'(boot_step) : 2'd2));
    `BN_FV_INV(dut.wr_state == wr_boot_state && dut.rd_state == rd_boot_state);
    `BN_FV_INV(wr_state_seen_q[0] == ((boot_step < 5'd1) ? RUN : boot_state(1'b0, boot_step - 5'd1)));
    `BN_FV_INV(wr_state_seen_q[1] == ((boot_step < 5'd2) ? RUN : boot_state(1'b0, boot_step - 5'd2)));
    `BN_FV_INV(rd_state_seen_q[0] == ((boot_step < 5'd1) ? RUN : boot_state(1'b1, boot_step - 5'd1)));
    `BN_FV_INV(rd_state_seen_q[1] == ((boot_step < 5'd2) ? RUN : boot_state(1'b1, boot_step - 5'd2)));
    `BN_FV_INV(dut.u_hold_wr.drain_q == ((boot_step < 5'd12) ? 4'(boot_step) :
            (boot_step < 5'(BOOT_RUN)) ? 4'd12 : 4'd0));
    `BN_FV_INV(dut.u_hold_rd.drain_q == '0);
    `BN_FV_INV(dut.u_wr.quiet_q == ((boot_step < 5'(BOOT_RUN)) ? 2'd2 :
            (boot_step == 5'(BOOT_RUN)) ? 2'd1 : 2'd0));
    `BN_FV_INV(!dut.wr_busy_q && dut.u_busy_sync.stage_q[0] == '0 || both_ran_q);
  end
  if (CHECKS[0] && started && !both_ran_q) begin
    `BN_FV_INV(!down_q && age_q == '0 && !contain_q);
    `BN_FV_INV(!cpl_active_q && beats_owed_q == '0 && tx_held_q == '0 && p_beats_q == '0);
    `BN_FV_INV(dut.u_rd_cpl.fetch_idx_q == '0 && dut.u_wr_cpl.hdr_idx_q == '0);
    `BN_FV_INV(p_adm_q == '0 && p_hdr_q == '0 && p_wr_q == '0 && n_adm_q == '0 && n_hdr_q == '0);
    `BN_FV_INV(n_ret_q == '0 && p_pub_q == '0 && p_pub_seen_q == '0 && p_fetch_q == '0);
    `BN_FV_INV(p_freed_q == '0 && p_rel_seen_q == '0 && p_bin_q == '0 && p_bfreed_q == '0);
    `BN_FV_INV(p_bseen_q == '0 && n_take_q == '0 && n_pub_q == '0 && n_seen_q == '0);
    `BN_FV_INV(n_fetch_q == '0 && n_retired_q == '0 && n_rs_q == '0 && c_we_q == '0);
    `BN_FV_INV(c_pub_q == '0 && c_seen_q == '0 && c_fetch_q == '0 && c_ret_q == '0);
    `BN_FV_INV(c_rs_q == '0 && c_bin_q == '0 && c_bfreed_q == '0 && c_bseen_q == '0);
    `BN_FV_INV(p_sent_q == '0 && p_sent_seen_q == '0 && p_fwd_pub_q == '0 && p_fwd_seen_q == '0);
    `BN_FV_INV(dut.u_busy_sync.stage_q[1] == '0);
    if (dut.wr_state != STOP) begin
      `BN_FV_INV(dut.down_gen_q == '0 && dut.down_gray_q == '0);
      `BN_FV_INV(dut.u_p_pub.count_q == '0 && dut.u_p_pub.pending_q == '0 && dut.u_p_pub.gray_q == '0);
      `BN_FV_INV(dut.u_p_fwd_pub.count_q == '0 && dut.u_p_fwd_pub.pending_q == '0 &&
              dut.u_p_fwd_pub.gray_q == '0);
      `BN_FV_INV(dut.u_np_pub.count_q == '0 && dut.u_np_pub.pending_q == '0 &&
              dut.u_np_pub.gray_q == '0);
      `BN_FV_INV(dut.u_cpl_pub.count_q == '0 && dut.u_cpl_pub.pending_q == '0 &&
              dut.u_cpl_pub.gray_q == '0);
    end
    if (dut.rd_state != STOP) begin
      `BN_FV_INV(dut.u_p_hdr_rel.count_q == '0 && dut.u_p_hdr_rel.pending_q == '0 &&
              dut.u_p_hdr_rel.gray_q == '0);
      `BN_FV_INV(dut.u_p_beat_rel.count_q == '0 && dut.u_p_beat_rel.pending_q == '0 &&
              dut.u_p_beat_rel.gray_q == '0);
      `BN_FV_INV(dut.u_np_rel.count_q == '0 && dut.u_np_rel.pending_q == '0 &&
              dut.u_np_rel.gray_q == '0);
      `BN_FV_INV(dut.u_np_slot_rel.count_q == '0 && dut.u_np_slot_rel.pending_q == '0 &&
              dut.u_np_slot_rel.gray_q == '0);
      `BN_FV_INV(dut.u_cpl_hdr_rel.count_q == '0 && dut.u_cpl_hdr_rel.pending_q == '0 &&
              dut.u_cpl_hdr_rel.gray_q == '0);
      `BN_FV_INV(dut.u_cpl_beat_rel.count_q == '0 && dut.u_cpl_beat_rel.pending_q == '0 &&
              dut.u_cpl_beat_rel.gray_q == '0);
      `BN_FV_INV(dut.u_sent.count_q == '0 && dut.u_sent.pending_q == '0 && dut.u_sent.gray_q == '0);
    end
    if (boot_step >= 5'd4) begin
      `BN_FV_INV(dut.u_p_pub_sync.u_sync.stage_q[0] == '0);
      `BN_FV_INV(dut.u_np_pub_sync.u_sync.stage_q[0] == '0);
      `BN_FV_INV(dut.u_cpl_pub_sync.u_sync.stage_q[0] == '0);
      `BN_FV_INV(dut.u_p_hdr_rel_sync.u_sync.stage_q[0] == '0);
      `BN_FV_INV(dut.u_p_beat_rel_sync.u_sync.stage_q[0] == '0);
      `BN_FV_INV(dut.u_np_rel_sync.u_sync.stage_q[0] == '0);
      `BN_FV_INV(dut.u_np_slot_rel_sync.u_sync.stage_q[0] == '0);
      `BN_FV_INV(dut.u_cpl_hdr_rel_sync.u_sync.stage_q[0] == '0);
      `BN_FV_INV(dut.u_cpl_beat_rel_sync.u_sync.stage_q[0] == '0);
      `BN_FV_INV(dut.u_p_fwd_pub_sync.u_sync.stage_q[0] == '0);
      `BN_FV_INV(dut.u_sent_sync.u_sync.stage_q[0] == '0);
      `BN_FV_INV(dut.u_down_pub_sync.u_sync.stage_q[0] == '0);
    end
    if (boot_step >= 5'd5) begin
      `BN_FV_INV(dut.u_p_pub_sync.u_sync.stage_q[1] == '0);
      `BN_FV_INV(dut.u_np_pub_sync.u_sync.stage_q[1] == '0);
      `BN_FV_INV(dut.u_cpl_pub_sync.u_sync.stage_q[1] == '0);
      `BN_FV_INV(dut.u_p_hdr_rel_sync.u_sync.stage_q[1] == '0);
      `BN_FV_INV(dut.u_p_beat_rel_sync.u_sync.stage_q[1] == '0);
      `BN_FV_INV(dut.u_np_rel_sync.u_sync.stage_q[1] == '0);
      `BN_FV_INV(dut.u_np_slot_rel_sync.u_sync.stage_q[1] == '0);
      `BN_FV_INV(dut.u_cpl_hdr_rel_sync.u_sync.stage_q[1] == '0);
      `BN_FV_INV(dut.u_cpl_beat_rel_sync.u_sync.stage_q[1] == '0);
      `BN_FV_INV(dut.u_p_fwd_pub_sync.u_sync.stage_q[1] == '0);
      `BN_FV_INV(dut.u_sent_sync.u_sync.stage_q[1] == '0);
      `BN_FV_INV(dut.u_down_pub_sync.u_sync.stage_q[1] == '0);
    end
  end
end

// Posted queue walk: real writes and the beats of every entry
logic [5:0] p_real_queued;
logic [5:0] p_unpub_beats;
logic [5:0] p_beats_left;
logic p_walk_ok;
logic [P_ENTRY_W-1:0] p_entry;
bn_meta_t p_entry_meta;
logic [GW-1:0] p_in_array;

assign p_in_array = p_hdr_q - p_fetch_q;

always_comb begin
  p_real_queued = 0;
  p_walk_ok = 1'b1;
  p_entry = '0;
  p_entry_meta = '0;
  for (int index = 0; index < int'(P_HDR_DEPTH); index++) begin
    if (GW'(index) < p_in_array) begin
      p_entry = dut.u_p_hdr_array.g_flops.g_slice[0].mem[PH_IDX_W'(p_fetch_q) + PH_IDX_W'(index)];
      p_entry_meta = p_entry[HDR_W+:META_W];
      if (p_entry_meta.route == ROUTE_FWD || p_entry_meta.route == ROUTE_INT) begin
        p_real_queued = p_real_queued + 6'd1;
      end
      if (p_entry[P_ENTRY_W-1-:BEAT_CNT_W] !=
          p_beats_q[PH_IDX_W'(p_fetch_q) + PH_IDX_W'(index)]) begin
        p_walk_ok = 1'b0;
      end
      if (!(p_entry_meta.route == ROUTE_FWD || p_entry_meta.route == ROUTE_INT ||
            p_entry_meta.route == ROUTE_DROP)) begin
        p_walk_ok = 1'b0;
      end
    end
  end
end

// Forwarded and internal writes among the first entries from the fetch count on
logic [P_HDR_DEPTH:0][GW-1:0] p_real_prefix;

always_comb begin
  logic [P_ENTRY_W-1:0] entry;
  bn_meta_t meta;
  p_real_prefix[0] = '0;
  for (int index = 0; index < int'(P_HDR_DEPTH); index++) begin
    entry = dut.u_p_hdr_array.g_flops.g_slice[0].mem[PH_IDX_W'(p_fetch_q) + PH_IDX_W'(index)];
    meta = entry[HDR_W+:META_W];
    p_real_prefix[index+1] = p_real_prefix[index] +
        GW'(meta.route == ROUTE_FWD || meta.route == ROUTE_INT);
  end
end

function automatic logic [GW-1:0] p_real_upto(input logic [GW-1:0] count);
  return p_real_prefix[PH_CW'(count - p_fetch_q)];
endfunction

// Beats of unpublished writes, and of every write from the head on less those read
always_comb begin
  p_unpub_beats = 0;
  p_beats_left = 0;
  for (int index = 0; index < int'(P_HDR_DEPTH); index++) begin
    if (GW'(index) < p_adm_q - p_pub_q) begin
      p_unpub_beats = p_unpub_beats + 6'(p_beats_q[PH_IDX_W'(p_pub_q) + PH_IDX_W'(index)]);
    end
    if (GW'(index) < p_adm_q - p_fetch_q + GW'(dut.u_rd_p.head_valid_q)) begin
      p_beats_left = p_beats_left + 6'(p_beats_q[PH_IDX_W'(p_fetch_q) -
                                                 PH_IDX_W'(dut.u_rd_p.head_valid_q) +
                                                 PH_IDX_W'(index)]);
    end
  end
  if (dut.u_rd_p.head_valid_q && dut.u_rd_p.head_beats != '0) begin
    p_beats_left = p_beats_left - 6'(dut.u_rd_p.beat_num_q);
  end
end

// Posted write half, crossing and read half
always_comb begin
  if (CHECKS[0] && started) begin
    `BN_FV_INV(p_adm_q - p_hdr_q <= GW'(P_HDR_DEPTH));
    `BN_FV_INV(p_hdr_q - p_pub_q <= GW'(P_HDR_DEPTH));
    `BN_FV_INV(p_pub_q - p_pub_seen_q[0] <= GW'(P_HDR_DEPTH));
    `BN_FV_INV(p_pub_seen_q[0] - p_pub_seen_q[1] <= GW'(P_HDR_DEPTH));
    `BN_FV_INV(p_pub_seen_q[1] - p_fetch_q <= GW'(P_HDR_DEPTH));
    `BN_FV_INV(p_fetch_q - p_freed_q <= GW'(P_HDR_DEPTH));
    `BN_FV_INV(p_freed_q - p_rel_count <= GW'(P_HDR_DEPTH));
    `BN_FV_INV(p_rel_count - p_rel_seen_q[0] <= GW'(P_HDR_DEPTH));
    `BN_FV_INV(p_rel_seen_q[0] - p_rel_seen_q[1] <= GW'(P_HDR_DEPTH));
    `BN_FV_INV(p_rel_seen_q[1] - p_rel_seen_q[2] <= GW'(P_HDR_DEPTH));
    `BN_FV_INV(p_adm_q - p_rel_seen_q[2] <= GW'(P_HDR_DEPTH));
    `BN_FV_INV(p_adm_q - p_fetch_q <= p_adm_q - p_rel_seen_q[2]);
    `BN_FV_INV(p_adm_q - p_pub_q <= p_adm_q - p_fetch_q);
    `BN_FV_INV(p_adm_q - p_hdr_q <= p_adm_q - p_pub_q);

    `BN_FV_INV(dut.u_wr.p_open_q == PH_CW'(p_adm_q - p_hdr_q));
    `BN_FV_INV(ing.p_hdr_free == ((dut.u_wr.quiet_q != '0) ? 8'd0 :
            8'(P_HDR_DEPTH) - 8'(dut.u_wr.p_hdr_used_q)));
    `BN_FV_INV(ing.p_beat_free == ((dut.u_wr.quiet_q != '0) ? 8'd0 :
            8'(P_DATA_BEATS) - 8'(dut.u_wr.p_beat_used_q)));
    `BN_FV_INV(ing.np_free == ((dut.u_wr.quiet_q != '0) ? 8'd0 :
            8'(NP_DEPTH) - 8'(dut.u_wr.np_used_q)));
    `BN_FV_INV(dut.u_wr.hdr_count_q == PH_CW'(p_hdr_q));
    `BN_FV_INV(dut.u_wr.pub_count_q == PH_CW'(p_pub_q));
    `BN_FV_INV(dut.u_wr.admit_idx_q == p_adm_q[PH_IDX_W-1:0]);
    `BN_FV_INV(dut.u_wr.hdr_idx_q == p_hdr_q[PH_IDX_W-1:0]);
    `BN_FV_INV(dut.u_wr.pub_idx_q == p_pub_q[PH_IDX_W-1:0]);
    `BN_FV_INV(dut.u_ido.p_count_q == SEQ_W'(p_wr_q));
    `BN_FV_INV(dut.u_wr.p_hdr_rel_q == PH_CW'(p_rel_seen_q[2]));
    `BN_FV_INV(dut.u_wr.p_hdr_used_q == PH_CW'(p_adm_q - p_rel_seen_q[2]));

    for (int slot = 0; slot < int'(P_HDR_DEPTH); slot++) begin
      `BN_FV_INV(dut.u_wr.admit_beats_q[slot] == p_beats_q[slot]);
      `BN_FV_INV(p_beats_q[slot] <= BEAT_CNT_W'(MAX_BEATS));
    end
    `BN_FV_INV(beats_owed_q <= GW'(P_DATA_BEATS));
    `BN_FV_INV(dut.u_wr.beats_unpub_q <= PD_CW'(P_DATA_BEATS));
    `BN_FV_INV(6'(dut.u_wr.beats_unpub_q) + 6'(beats_owed_q) == p_unpub_beats);
    `BN_FV_INV(p_walk_ok);

    // Beats admitted and freed
    `BN_FV_INV(p_bin_q - p_bfreed_q <= PD_CW'(P_DATA_BEATS));
    `BN_FV_INV(p_bin_q - p_bseen_q[2] <= PD_CW'(P_DATA_BEATS));
    `BN_FV_INV(p_bin_q - p_bfreed_q <= p_bin_q - p_bseen_q[0]);
    `BN_FV_INV(p_bin_q - p_bseen_q[0] <= p_bin_q - p_bseen_q[1]);
    `BN_FV_INV(p_bin_q - p_bseen_q[1] <= p_bin_q - p_bseen_q[2]);
    `BN_FV_INV(6'(PD_CW'(p_bin_q - p_bfreed_q)) == p_beats_left);
    `BN_FV_INV(dut.u_wr.p_beat_rel_q == p_bseen_q[2]);
    `BN_FV_INV(dut.u_wr.p_beat_used_q == p_bin_q - p_bseen_q[2]);

    // Read half
    `BN_FV_INV(dut.u_rd_p.fetched_q == PH_CW'(p_fetch_q));
    `BN_FV_INV(dut.u_rd_p.hdr_idx_q == p_fetch_q[PH_IDX_W-1:0]);
    `BN_FV_INV(dut.u_rd_p.in_tlp_q == (dut.u_rd_p.beat_num_q != '0));
    if (dut.u_rd_p.head_valid_q) begin
      `BN_FV_INV(dut.u_rd_p.head_beats == p_beats_q[PH_IDX_W'(p_fetch_q - 1'b1)]);
      `BN_FV_INV(dut.u_rd_p.head_meta.route == ROUTE_FWD || dut.u_rd_p.head_meta.route == ROUTE_INT ||
              dut.u_rd_p.head_meta.route == ROUTE_DROP);
    end
    if (dut.u_rd_p.beat_num_q != '0) begin
      `BN_FV_INV(dut.u_rd_p.head_valid_q && dut.u_rd_p.head_real);
      `BN_FV_INV(dut.u_rd_p.beat_num_q < dut.u_rd_p.head_out_beats);
    end
    if (p_out.valid) begin
      `BN_FV_INV(p_out.eop == (dut.u_rd_p.beat_num_q == '0));
    end
    `BN_FV_INV(tx_held_q <= GW'(P_HDR_DEPTH));
    `BN_FV_INV(dut.u_rd_p.unsent_q ==
            PH_CW'(tx_held_q) + PH_CW'(p_out.valid || dut.u_rd_p.beat_num_q != '0));
    `BN_FV_INV(p_fetch_q - p_freed_q == GW'(dut.u_rd_p.head_valid_q) +
            GW'(dut.u_rd_p.unsent_q) - GW'(dut.u_rd_p.beat_num_q != '0));
    `BN_FV_INV(dut.u_rd_p.head_valid_q || p_fetch_q == p_freed_q + GW'(dut.u_rd_p.unsent_q));
    `BN_FV_INV(SEQ_W'(SEQ_W'(p_wr_q) - dut.u_rd_p.sent_q) == SEQ_W'(p_real_queued) +
            SEQ_W'(dut.u_rd_p.unsent_q) +
            SEQ_W'(dut.u_rd_p.head_valid_q && dut.u_rd_p.head_real && dut.u_rd_p.beat_num_q == '0));
    `BN_FV_INV(SEQ_W'(SEQ_W'(p_wr_q) - dut.u_rd_p.sent_q) <= SEQ_W'(P_HDR_DEPTH));
    `BN_FV_INV(dut.u_wr.p_hdr_used_q <= PH_CW'(P_HDR_DEPTH));

    // Forwarded writes published, seen and sent, and the write half's busy bit
    `BN_FV_INV(p_pub_q - p_pub_seen_q[0] <= GW'(1));
    `BN_FV_INV(p_pub_seen_q[0] - p_pub_seen_q[1] <= GW'(1));
    for (int index = 0; index < int'(P_HDR_DEPTH); index++) begin
      logic [PH_IDX_W-1:0] slot;
      logic [P_ENTRY_W-1:0] entry;
      bn_meta_t meta;
      slot = PH_IDX_W'(p_fetch_q) + PH_IDX_W'(index);
      entry = dut.u_p_hdr_array.g_flops.g_slice[0].mem[slot];
      meta = entry[HDR_W+:META_W];
      if (GW'(index) < p_in_array) begin
        `BN_FV_INV(dut.u_wr.p_fwd_q[slot] == (meta.route == ROUTE_FWD || meta.route == ROUTE_INT));
      end
    end
    `BN_FV_INV(SEQ_W'(p_sent_q) == dut.u_rd_p.sent_q);
    `BN_FV_INV(p_wr_q - p_sent_q == GW'(p_real_queued) + GW'(dut.u_rd_p.unsent_q) +
            GW'(dut.u_rd_p.head_valid_q && dut.u_rd_p.head_real && dut.u_rd_p.beat_num_q == '0));
    `BN_FV_INV(p_wr_q - p_sent_q <= GW'(P_HDR_DEPTH));
    `BN_FV_INV(p_sent_q - p_sent_seen_q[0] <= GW'(1));
    `BN_FV_INV(p_sent_seen_q[0] - p_sent_seen_q[1] <= GW'(1));
    `BN_FV_INV(p_wr_q - p_sent_q <= p_hdr_q - p_freed_q);
    `BN_FV_INV(p_wr_q - p_sent_seen_q[0] <= p_hdr_q - p_rel_seen_q[0]);
    `BN_FV_INV(p_wr_q - p_sent_seen_q[1] <= p_hdr_q - p_rel_seen_q[1]);
    `BN_FV_INV(p_wr_q - p_sent_seen_q[1] <= p_hdr_q - p_rel_seen_q[2]);
    `BN_FV_INV(p_wr_q - p_fwd_pub_q == p_real_upto(p_hdr_q) - p_real_upto(p_pub_q));
    `BN_FV_INV(p_fwd_pub_q - p_fwd_seen_q[0] == p_real_upto(p_pub_q) - p_real_upto(p_pub_seen_q[0]));
    `BN_FV_INV(p_fwd_seen_q[0] - p_fwd_seen_q[1] ==
            p_real_upto(p_pub_seen_q[0]) - p_real_upto(p_pub_seen_q[1]));
    `BN_FV_INV(p_fwd_seen_q[1] - p_sent_q == p_real_upto(p_pub_seen_q[1]) +
            GW'(dut.u_rd_p.unsent_q) +
            GW'(dut.u_rd_p.head_valid_q && dut.u_rd_p.head_real && dut.u_rd_p.beat_num_q == '0));
    `BN_FV_INV(dut.wr_pnp_busy == (dut.wr_run && (p_wr_q != p_sent_seen_q[1] || n_take_q != n_rs_q[2])));
  end
  if (CHECKS[0] && started && both_ran_q) begin
    `BN_FV_INV(dut.u_p_pub.count_q == PH_CW'(p_pub_q));
    `BN_FV_INV(dut.u_p_pub.pending_q == '0);
    `BN_FV_INV(dut.u_p_pub.gray_q == (PH_CW'(p_pub_q) ^ (PH_CW'(p_pub_q) >> 1)));
    `BN_FV_INV(dut.u_p_pub_sync.u_sync.stage_q[0] == (PH_CW'(p_pub_seen_q[0]) ^ (PH_CW'(p_pub_seen_q[0]) >> 1)));
    `BN_FV_INV(dut.u_p_pub_sync.u_sync.stage_q[1] == (PH_CW'(p_pub_seen_q[1]) ^ (PH_CW'(p_pub_seen_q[1]) >> 1)));
    `BN_FV_INV(dut.u_p_hdr_rel.count_q == PH_CW'(p_rel_count));
    `BN_FV_INV(dut.u_p_hdr_rel.gray_q == (PH_CW'(p_rel_count) ^ (PH_CW'(p_rel_count) >> 1)));
    `BN_FV_INV(dut.u_p_hdr_rel_sync.u_sync.stage_q[0] == (PH_CW'(p_rel_seen_q[0]) ^ (PH_CW'(p_rel_seen_q[0]) >> 1)));
    `BN_FV_INV(dut.u_p_hdr_rel_sync.u_sync.stage_q[1] == (PH_CW'(p_rel_seen_q[1]) ^ (PH_CW'(p_rel_seen_q[1]) >> 1)));
    `BN_FV_INV(dut.u_sent.count_q == dut.u_rd_p.sent_q);
    `BN_FV_INV(dut.u_sent.pending_q == '0);
    `BN_FV_INV(dut.u_sent.gray_q == (dut.u_sent.count_q ^ (dut.u_sent.count_q >> 1)));
    `BN_FV_INV(dut.u_sent_sync.u_sync.stage_q[0] == (SEQ_W'(p_sent_seen_q[0]) ^ (SEQ_W'(p_sent_seen_q[0]) >> 1)));
    `BN_FV_INV(dut.u_sent_sync.u_sync.stage_q[1] == (SEQ_W'(p_sent_seen_q[1]) ^ (SEQ_W'(p_sent_seen_q[1]) >> 1)));
    `BN_FV_INV(dut.u_p_fwd_pub.count_q == SEQ_W'(p_fwd_pub_q));
    `BN_FV_INV(dut.u_p_fwd_pub.pending_q == '0);
    `BN_FV_INV(dut.u_p_fwd_pub.gray_q == (SEQ_W'(p_fwd_pub_q) ^ (SEQ_W'(p_fwd_pub_q) >> 1)));
    `BN_FV_INV(dut.u_p_fwd_pub_sync.u_sync.stage_q[0] == (SEQ_W'(p_fwd_seen_q[0]) ^ (SEQ_W'(p_fwd_seen_q[0]) >> 1)));
    `BN_FV_INV(dut.u_p_fwd_pub_sync.u_sync.stage_q[1] == (SEQ_W'(p_fwd_seen_q[1]) ^ (SEQ_W'(p_fwd_seen_q[1]) >> 1)));
    `BN_FV_INV(dut.u_p_beat_rel.count_q + dut.u_p_beat_rel.pending_q == p_bfreed_q);
    `BN_FV_INV(p_bin_q - dut.u_p_beat_rel.count_q <= p_bin_q - p_bseen_q[0]);
    `BN_FV_INV(p_bin_q - p_bfreed_q <= p_bin_q - dut.u_p_beat_rel.count_q);
    `BN_FV_INV(dut.u_p_beat_rel.gray_q ==
            (dut.u_p_beat_rel.count_q ^ (dut.u_p_beat_rel.count_q >> 1)));
    `BN_FV_INV(dut.u_p_beat_rel_sync.u_sync.stage_q[0] == (PD_CW'(p_bseen_q[0]) ^ (PD_CW'(p_bseen_q[0]) >> 1)));
    `BN_FV_INV(dut.u_p_beat_rel_sync.u_sync.stage_q[1] == (PD_CW'(p_bseen_q[1]) ^ (PD_CW'(p_bseen_q[1]) >> 1)));
  end
end

// Non-posted queue
always_comb begin
  if (CHECKS[0] && started) begin
    `BN_FV_INV(n_adm_q - n_hdr_q <= GW'(NP_DEPTH));
    `BN_FV_INV(n_hdr_q - n_ret_q == n_take_q);
    `BN_FV_INV(n_take_q - n_pub_q <= GW'(1));
    `BN_FV_INV(n_pub_q - n_seen_q[0] <= GW'(1));
    `BN_FV_INV(n_seen_q[0] - n_seen_q[1] <= GW'(1));
    `BN_FV_INV(n_seen_q[1] - n_seen_q[2] <= GW'(1));
    `BN_FV_INV(n_seen_q[2] - n_seen_q[3] <= GW'(1));
    `BN_FV_INV(n_seen_q[3] - n_fetch_q <= GW'(NP_DEPTH));
    `BN_FV_INV(n_fetch_q - n_retired_q <= GW'(1));
    `BN_FV_INV(n_retired_q - n_rs_q[0] <= GW'(1));
    `BN_FV_INV(n_rs_q[0] - n_rs_q[1] <= GW'(1));
    `BN_FV_INV(n_rs_q[1] - n_rs_q[2] <= GW'(1));
    `BN_FV_INV(n_take_q - n_rs_q[2] <= GW'(NP_DEPTH));
    `BN_FV_INV(n_take_q - n_fetch_q <= n_take_q - n_rs_q[2]);
    `BN_FV_INV(n_take_q - n_seen_q[3] <= n_take_q - n_fetch_q);
    `BN_FV_INV(GW'(n_adm_q - n_hdr_q) + GW'(n_take_q - n_rs_q[2]) <= GW'(NP_DEPTH));

    `BN_FV_INV(dut.u_wr.np_open_q == NP_CW'(n_adm_q - n_hdr_q));
    `BN_FV_INV(dut.u_wr.np_idx_q == n_take_q[NP_IDX_W-1:0]);
    `BN_FV_INV(dut.np_publish == (n_take_q != n_pub_q));
    `BN_FV_INV(dut.u_wr.np_rel_q == NP_CW'(n_rs_q[2]));
    `BN_FV_INV(dut.u_wr.np_used_q == NP_CW'(n_adm_q - n_ret_q - n_rs_q[2]));
    `BN_FV_INV(dut.u_wr.np_freed_q == dut.u_wr.np_rel_q && dut.u_wr.np_claim_q == dut.u_wr.np_used_q);

    `BN_FV_INV(dut.u_np_clr.requested_q == NP_CW'(n_seen_q[2]));
    `BN_FV_INV(dut.u_np_clr.request_idx_q == n_seen_q[2][NP_IDX_W-1:0]);
    `BN_FV_INV(dut.u_np_clr.install_q == (n_seen_q[2] != n_seen_q[3]));
    `BN_FV_INV(dut.u_np_clr.arrived_q == NP_CW'(n_seen_q[3]));
    if (dut.u_np_clr.install_q) begin
      `BN_FV_INV(dut.u_np_clr.install_idx_q == n_seen_q[3][NP_IDX_W-1:0]);
      `BN_FV_INV(dut.np_order_rdata ==
              dut.u_np_order_array.g_flops.g_slice[0].mem[n_seen_q[3][NP_IDX_W-1:0]]);
    end

    `BN_FV_INV(dut.u_rd_np.fetched_q == NP_CW'(n_fetch_q));
    `BN_FV_INV(dut.u_rd_np.retired_q == NP_CW'(n_retired_q));
    `BN_FV_INV(dut.u_rd_np.fetch_idx_q == n_fetch_q[NP_IDX_W-1:0]);
    `BN_FV_INV(dut.u_rd_np.state_q != 2'd3);
    `BN_FV_INV((dut.u_rd_np.state_q == 2'd0) == (n_fetch_q == n_retired_q));
    if (dut.u_rd_np.state_q != 2'd0) begin
      `BN_FV_INV(dut.u_rd_np.head_idx_q == n_retired_q[NP_IDX_W-1:0]);
    end
    `BN_FV_INV(dut.u_rd_np.held_q == '0);

    // Link-down count of every entry, at rest with the link up
    `BN_FV_INV(dut.u_wr.np_early_q == '0 && dut.u_rd_np.out_gen_q == '0);
    `BN_FV_INV(dut.u_rd_np.discard_left_q == '0);
    `BN_FV_INV(!dut.u_rd_np.requester_down_q);
    if (dut.u_rd_np.state_q != 2'd0) begin
      `BN_FV_INV(dut.np_hdr_rdata[HDR_W+META_W+:2] == '0);
    end
    for (int index = 0; index < int'(NP_DEPTH); index++) begin
      if (GW'(index) < n_take_q - n_fetch_q) begin
        `BN_FV_INV(dut.u_np_hdr_array.g_flops.g_slice[0].mem[NP_IDX_W'(n_fetch_q + GW'(index))]
                [HDR_W+META_W+:2] == '0);
      end
    end
  end
  if (CHECKS[0] && started && both_ran_q) begin
    `BN_FV_INV(dut.down_gen_q == '0 && dut.down_gray_q == '0);
    `BN_FV_INV(dut.u_down_pub_sync.u_sync.stage_q[0] == '0);
    `BN_FV_INV(dut.u_down_pub_sync.u_sync.stage_q[1] == '0);
  end
  if (CHECKS[0] && started && both_ran_q) begin
    `BN_FV_INV(dut.u_np_pub.count_q == NP_CW'(n_pub_q));
    `BN_FV_INV(dut.u_np_pub.pending_q == '0);
    `BN_FV_INV(dut.u_np_pub.gray_q == (NP_CW'(n_pub_q) ^ (NP_CW'(n_pub_q) >> 1)));
    `BN_FV_INV(dut.u_np_pub_sync.u_sync.stage_q[0] == (NP_CW'(n_seen_q[0]) ^ (NP_CW'(n_seen_q[0]) >> 1)));
    `BN_FV_INV(dut.u_np_pub_sync.u_sync.stage_q[1] == (NP_CW'(n_seen_q[1]) ^ (NP_CW'(n_seen_q[1]) >> 1)));
    `BN_FV_INV(dut.u_np_rel.count_q == NP_CW'(n_retired_q));
    `BN_FV_INV(dut.u_np_slot_rel.count_q == NP_CW'(n_retired_q));
    `BN_FV_INV(dut.u_np_rel.pending_q == '0);
    `BN_FV_INV(dut.u_np_slot_rel.pending_q == '0);
    `BN_FV_INV(dut.u_np_rel.gray_q == (NP_CW'(n_retired_q) ^ (NP_CW'(n_retired_q) >> 1)));
    `BN_FV_INV(dut.u_np_slot_rel.gray_q == (NP_CW'(n_retired_q) ^ (NP_CW'(n_retired_q) >> 1)));
    `BN_FV_INV(dut.u_np_rel_sync.u_sync.stage_q[0] == (NP_CW'(n_rs_q[0]) ^ (NP_CW'(n_rs_q[0]) >> 1)));
    `BN_FV_INV(dut.u_np_slot_rel_sync.u_sync.stage_q[0] == (NP_CW'(n_rs_q[0]) ^ (NP_CW'(n_rs_q[0]) >> 1)));
    `BN_FV_INV(dut.u_np_rel_sync.u_sync.stage_q[1] == (NP_CW'(n_rs_q[1]) ^ (NP_CW'(n_rs_q[1]) >> 1)));
    `BN_FV_INV(dut.u_np_slot_rel_sync.u_sync.stage_q[1] == (NP_CW'(n_rs_q[1]) ^ (NP_CW'(n_rs_q[1]) >> 1)));
  end
end

// Ordering flags of the non-posted entries. A waiting entry's snapshot lies
// between the sent count and the posted count, and a snapshot still on its way
// to the flags was taken at most a few writes ago.
logic [SEQ_W-1:0] sent_now;
logic [SEQ_W-1:0] written_now;

assign sent_now = dut.u_rd_p.sent_q;
assign written_now = dut.u_ido.p_count_q;

always_comb begin
  if (CHECKS[0] && started && !NP_IDO) begin
    for (int index = 0; index < int'(NP_DEPTH); index++) begin
      logic [NP_IDX_W-1:0] slot;
      logic [ORDER_W-1:0] word;
      slot = NP_IDX_W'(n_retired_q) + NP_IDX_W'(index);
      word = dut.u_np_order_array.g_flops.g_slice[0].mem[slot];
      if (GW'(index) < n_seen_q[3] - n_retired_q) begin
        `BN_FV_INV(dut.u_np_clr.cleared_q[slot] != dut.u_np_clr.waiting_q[slot]);
        if (dut.u_np_clr.waiting_q[slot]) begin
          `BN_FV_INV(dut.u_np_clr.snap_q[slot] - sent_now != '0);
          `BN_FV_INV(dut.u_np_clr.snap_q[slot] - sent_now <= written_now - sent_now);
        end
      end else if (GW'(index) < n_take_q - n_retired_q) begin
        `BN_FV_INV(word[2*SEQ_W] && word[2*SEQ_W-1:SEQ_W] == word[SEQ_W-1:0]);
        `BN_FV_INV(written_now - word[SEQ_W-1:0] <= SEQ_W'(n_age_q[slot]));
        `BN_FV_INV(n_age_q[slot] <= 4'd5);
      end
    end
    for (int index = 0; index < int'(NP_DEPTH); index++) begin
      logic [GW-1:0] entry;
      entry = n_retired_q + GW'(index);
      if (GW'(index) < n_take_q - n_retired_q) begin
        if (entry - n_pub_q < n_take_q - n_pub_q) begin
          `BN_FV_INV(n_age_q[NP_IDX_W'(entry)] == 4'd0);
        end else if (entry - n_seen_q[0] < n_pub_q - n_seen_q[0]) begin
          `BN_FV_INV(n_age_q[NP_IDX_W'(entry)] == 4'd1);
        end else if (entry - n_seen_q[1] < n_seen_q[0] - n_seen_q[1]) begin
          `BN_FV_INV(n_age_q[NP_IDX_W'(entry)] == 4'd2);
        end else if (entry - n_seen_q[2] < n_seen_q[1] - n_seen_q[2]) begin
          `BN_FV_INV(n_age_q[NP_IDX_W'(entry)] == 4'd3);
        end else if (entry - n_seen_q[3] < n_seen_q[2] - n_seen_q[3]) begin
          `BN_FV_INV(n_age_q[NP_IDX_W'(entry)] == 4'd4);
        end
      end
    end
  end
end

// Completion queue walk: beats of every entry from the head on
logic [6:0] c_beats_left;

always_comb begin
  logic [CPL_ENTRY_W-1:0] entry;
  c_beats_left = 0;
  for (int index = 0; index < int'(CPL_HDR_DEPTH); index++) begin
    if (GW'(index) < c_we_q - c_fetch_q) begin
      entry = dut.u_cpl_hdr_array.g_flops.g_slice[0].mem[cpl_slot(dut.u_rd_cpl.fetch_idx_q, GW'(index))];
      c_beats_left = c_beats_left + 7'(entry[HDR_W+META_W+:BEAT_CNT_W]);
    end
  end
  if (dut.u_rd_cpl.head_valid_q) begin
    c_beats_left = c_beats_left + 7'(dut.u_rd_cpl.head_beats) - 7'(dut.u_rd_cpl.beat_num_q);
  end
  if (dut.u_wr_cpl.owner_q != 2'd0) begin
    c_beats_left = c_beats_left + 7'(dut.u_wr_cpl.beats_q);
  end
end

always_comb begin
  if (CHECKS[0] && started) begin
    `BN_FV_INV(c_we_q - c_pub_q <= GW'(1));
    `BN_FV_INV(c_pub_q - c_seen_q[0] <= GW'(1));
    `BN_FV_INV(c_seen_q[0] - c_seen_q[1] <= GW'(1));
    `BN_FV_INV(c_seen_q[1] - c_seen_q[2] <= GW'(1));
    `BN_FV_INV(c_seen_q[2] - c_seen_q[3] <= GW'(1));
    `BN_FV_INV(c_seen_q[3] - c_fetch_q <= GW'(CPL_HDR_DEPTH));
    `BN_FV_INV(c_fetch_q - c_ret_q <= GW'(1));
    `BN_FV_INV(c_ret_q - c_rs_q[0] <= GW'(1));
    `BN_FV_INV(c_rs_q[0] - c_rs_q[1] <= GW'(1));
    `BN_FV_INV(c_rs_q[1] - c_rs_q[2] <= GW'(1));
    `BN_FV_INV(c_we_q - c_rs_q[2] + GW'(dut.u_wr_cpl.owner_q != 2'd0) <= GW'(CPL_HDR_DEPTH));
    `BN_FV_INV(c_we_q - c_fetch_q <= c_we_q - c_rs_q[2]);
    `BN_FV_INV(c_we_q - c_seen_q[3] <= c_we_q - c_fetch_q);

    `BN_FV_INV(dut.u_wr_cpl.pub_q == (c_we_q != c_pub_q));
    `BN_FV_INV(dut.u_rd_cpl.fetch_idx_q < CH_IDX_W'(CPL_HDR_DEPTH));
    `BN_FV_INV(dut.u_rd_cpl.head_idx_q < CH_IDX_W'(CPL_HDR_DEPTH));
    `BN_FV_INV(dut.u_wr_cpl.hdr_idx_q ==
            cpl_slot(dut.u_rd_cpl.fetch_idx_q, c_we_q - c_fetch_q));
    if (dut.u_wr_cpl.pub_q) begin
      `BN_FV_INV(dut.u_wr_cpl.pub_idx_q < CH_IDX_W'(CPL_HDR_DEPTH));
      `BN_FV_INV(cpl_slot(dut.u_wr_cpl.pub_idx_q, GW'(1)) == dut.u_wr_cpl.hdr_idx_q);
    end
    `BN_FV_INV(dut.u_wr_cpl.hdr_rel_q == CH_CW'(c_rs_q[2]));
    `BN_FV_INV(dut.u_wr_cpl.hdr_used_q == CH_CW'(c_we_q - c_rs_q[2]));
    `BN_FV_INV(dut.u_wr_cpl.owner_q == 2'd0 || dut.u_wr_cpl.owner_q == 2'd1);
    `BN_FV_INV((dut.u_wr_cpl.owner_q == 2'd1) == (cpl_active_q && !cpl_first_q));
    if (dut.u_wr_cpl.owner_q == 2'd0) begin
      `BN_FV_INV(dut.u_wr_cpl.beats_q == '0);
    end else begin
      `BN_FV_INV(4'(dut.u_wr_cpl.beats_q) + 4'(cpl_left_q) <= 4'(MAX_BEATS));
      `BN_FV_INV(cpl_data_q || dut.u_wr_cpl.beats_q == '0);
    end
    if (cpl_active_q) begin
      `BN_FV_INV(cpl_left_q != '0 && cpl_left_q <= BEAT_CNT_W'(MAX_BEATS));
    end

    `BN_FV_INV(dut.u_cpl_clr.requested_q == CH_CW'(c_seen_q[2]));
    `BN_FV_INV(dut.u_cpl_clr.install_q == (c_seen_q[2] != c_seen_q[3]));
    `BN_FV_INV(dut.u_cpl_clr.arrived_q == CH_CW'(c_seen_q[3]));

    `BN_FV_INV(dut.u_rd_cpl.fetched_q == CH_CW'(c_fetch_q));
    `BN_FV_INV(dut.u_rd_cpl.retired_q == CH_CW'(c_ret_q));
    `BN_FV_INV(dut.u_rd_cpl.head_valid_q == (c_fetch_q != c_ret_q));
    if (dut.u_rd_cpl.head_valid_q) begin
      `BN_FV_INV(cpl_slot(dut.u_rd_cpl.head_idx_q, GW'(1)) == dut.u_rd_cpl.fetch_idx_q);
      `BN_FV_INV(dut.u_rd_cpl.head_beats <= BEAT_CNT_W'(MAX_BEATS));
      `BN_FV_INV(dut.u_rd_cpl.beat_num_q < dut.u_rd_cpl.head_out_beats);
    end else begin
      `BN_FV_INV(dut.u_rd_cpl.beat_num_q == '0);
    end
    `BN_FV_INV(dut.u_rd_cpl.in_tlp_q == (dut.u_rd_cpl.beat_num_q != '0));
    for (int index = 0; index < int'(CPL_HDR_DEPTH); index++) begin
      logic [CPL_ENTRY_W-1:0] entry;
      entry = dut.u_cpl_hdr_array.g_flops.g_slice[0].mem[cpl_slot(dut.u_rd_cpl.fetch_idx_q, GW'(index))];
      if (GW'(index) < c_we_q - c_fetch_q) begin
        `BN_FV_INV(entry[HDR_W+META_W+:BEAT_CNT_W] <= BEAT_CNT_W'(MAX_BEATS));
        `BN_FV_INV(entry[CPL_ENTRY_W-1-:DOWN_GEN_W] == '0);
      end
    end

    // The link-down counts are tied to zero, so every stamp is zero
    `BN_FV_INV(dut.cpl_gen_q == '0 && dut.cpl_stamp_q == '0 && dut.u_wr_cpl.stamp_q == '0);
    if (dut.u_rd_cpl.head_valid_q) `BN_FV_INV(dut.u_rd_cpl.head_gen == '0);

    `BN_FV_INV(c_bin_q - c_bfreed_q <= CD_CW'(CPL_DATA_BEATS));
    `BN_FV_INV(6'(CD_CW'(c_bin_q - c_bseen_q[2])) + ((dut.u_wr_cpl.owner_q != 2'd0 && cpl_data_q) ?
            6'(cpl_left_q) : 6'd0) <= 6'(CPL_DATA_BEATS));
    `BN_FV_INV(c_bin_q - c_bfreed_q <= c_bin_q - c_bseen_q[0]);
    `BN_FV_INV(c_bin_q - c_bseen_q[0] <= c_bin_q - c_bseen_q[1]);
    `BN_FV_INV(c_bin_q - c_bseen_q[1] <= c_bin_q - c_bseen_q[2]);
    `BN_FV_INV(7'(CD_CW'(c_bin_q - c_bfreed_q)) == c_beats_left);
    `BN_FV_INV(dut.u_wr_cpl.beat_rel_q == c_bseen_q[2]);
    `BN_FV_INV(dut.u_wr_cpl.beat_used_q == c_bin_q - c_bseen_q[2]);
  end
  if (CHECKS[0] && started && both_ran_q) begin
    `BN_FV_INV(dut.u_wr_cpl.room_q == (dut.u_wr_cpl.hdr_used_q < CH_CW'(CPL_HDR_DEPTH) &&
            CD_CW'(CPL_DATA_BEATS) - dut.u_wr_cpl.beat_used_q >= CD_CW'(MAX_BEATS)));
    `BN_FV_INV(dut.u_cpl_pub.count_q == CH_CW'(c_pub_q));
    `BN_FV_INV(dut.u_cpl_pub.pending_q == '0);
    `BN_FV_INV(dut.u_cpl_pub.gray_q == (CH_CW'(c_pub_q) ^ (CH_CW'(c_pub_q) >> 1)));
    `BN_FV_INV(dut.u_cpl_pub_sync.u_sync.stage_q[0] == (CH_CW'(c_seen_q[0]) ^ (CH_CW'(c_seen_q[0]) >> 1)));
    `BN_FV_INV(dut.u_cpl_pub_sync.u_sync.stage_q[1] == (CH_CW'(c_seen_q[1]) ^ (CH_CW'(c_seen_q[1]) >> 1)));
    `BN_FV_INV(dut.u_cpl_hdr_rel.count_q == CH_CW'(c_ret_q));
    `BN_FV_INV(dut.u_cpl_hdr_rel.pending_q == '0);
    `BN_FV_INV(dut.u_cpl_hdr_rel.gray_q == (CH_CW'(c_ret_q) ^ (CH_CW'(c_ret_q) >> 1)));
    `BN_FV_INV(dut.u_cpl_hdr_rel_sync.u_sync.stage_q[0] == (CH_CW'(c_rs_q[0]) ^ (CH_CW'(c_rs_q[0]) >> 1)));
    `BN_FV_INV(dut.u_cpl_hdr_rel_sync.u_sync.stage_q[1] == (CH_CW'(c_rs_q[1]) ^ (CH_CW'(c_rs_q[1]) >> 1)));
    `BN_FV_INV(dut.u_cpl_beat_rel.count_q + dut.u_cpl_beat_rel.pending_q == c_bfreed_q);
    `BN_FV_INV(c_bin_q - dut.u_cpl_beat_rel.count_q <= c_bin_q - c_bseen_q[0]);
    `BN_FV_INV(c_bin_q - c_bfreed_q <= c_bin_q - dut.u_cpl_beat_rel.count_q);
    `BN_FV_INV(dut.u_cpl_beat_rel.gray_q ==
            (dut.u_cpl_beat_rel.count_q ^ (dut.u_cpl_beat_rel.count_q >> 1)));
    `BN_FV_INV(dut.u_cpl_beat_rel_sync.u_sync.stage_q[0] == (CD_CW'(c_bseen_q[0]) ^ (CD_CW'(c_bseen_q[0]) >> 1)));
    `BN_FV_INV(dut.u_cpl_beat_rel_sync.u_sync.stage_q[1] == (CD_CW'(c_bseen_q[1]) ^ (CD_CW'(c_bseen_q[1]) >> 1)));
  end
end

// Nothing queued, in flight or owed in either half. Once containment has stopped
// new traffic this state is kept for good.
logic drained;
logic drained_pn;
logic drained_cpl;
logic drained_q;

always_comb begin
  drained_pn = p_adm_q == p_rel_seen_q[2] && p_hdr_q == p_adm_q && p_pub_q == p_adm_q &&
      p_pub_seen_q[1] == p_adm_q && p_fetch_q == p_adm_q && p_freed_q == p_adm_q &&
      p_rel_count == p_adm_q && p_rel_seen_q[0] == p_adm_q && p_rel_seen_q[1] == p_adm_q &&
      p_pub_seen_q[0] == p_adm_q && beats_owed_q == '0 && !dut.u_rd_p.head_valid_q &&
      dut.u_rd_p.unsent_q == '0 && !p_out.valid && tx_held_q == '0 &&
      n_adm_q == n_hdr_q && n_take_q == n_pub_q && n_seen_q[0] == n_take_q &&
      n_seen_q[1] == n_take_q && n_seen_q[2] == n_take_q && n_seen_q[3] == n_take_q &&
      n_fetch_q == n_take_q && n_retired_q == n_take_q && n_rs_q[0] == n_take_q &&
      n_rs_q[1] == n_take_q && n_rs_q[2] == n_take_q && !dut.u_rd_np.out_valid_q;
  drained_cpl = c_we_q == c_pub_q && c_seen_q[0] == c_we_q && c_seen_q[1] == c_we_q &&
      c_seen_q[2] == c_we_q && c_seen_q[3] == c_we_q && c_fetch_q == c_we_q &&
      c_ret_q == c_we_q && c_rs_q[0] == c_we_q && c_rs_q[1] == c_we_q && c_rs_q[2] == c_we_q &&
      !cpl_out.valid && !cpl_active_q && dut.u_wr_cpl.owner_q == 2'd0;
  drained = drained_pn && drained_cpl && !dut.wr_busy_q && dut.u_busy_sync.stage_q[0] == '0 &&
      dut.u_busy_sync.stage_q[1] == '0;
end

// Write-half busy bits of both lanes clear for each of the last three cycles
logic [2:0] wr_idle_q;

always_ff @(posedge clk) begin
  drained_q <= !rst && late && drained;
  wr_idle_q <= {wr_idle_q[1:0], !dut.wr_pnp_busy && !dut.wr_cpl_busy};
end

always_comb begin
  if (CHECKS[1] && !FROM_DOWN && started && drained_q) begin
    assert (drained);
  end
  if (CHECKS[1] && !FROM_DOWN && started && drained) begin
    assert (!rd_queued);
  end

  // The lanes together make up rd_queued and the empty state
  if (CHECKS[1] && !FROM_DOWN && rst && boot_q != '0) begin
    assert (!dut.wr_pnp_busy && !dut.wr_cpl_busy && !dut.wr_busy_q);
    assert (dut.u_busy_sync.stage_q[0] == '0 && dut.u_busy_sync.stage_q[1] == '0);
  end
  if (CHECKS[1] && !FROM_DOWN && boot_q >= 5'd2) begin
    assert (wr_idle_q[0] == !dut.wr_busy_q);
  end
  if (CHECKS[1] && !FROM_DOWN && boot_q >= 5'd3) begin
    assert (wr_idle_q[1] == !dut.u_busy_sync.stage_q[0]);
  end
  if (CHECKS[1] && !FROM_DOWN && boot_q >= 5'd4) begin
    assert (wr_idle_q[2] == !dut.u_busy_sync.stage_q[1]);
  end
  if (CHECKS[1] && !FROM_DOWN && started && both_ran_q && &wr_idle_q) begin
    assert (rd_queued == (dut.p_busy || dut.np_busy || dut.cpl_busy));
    assert (drained == (drained_pn && drained_cpl));
  end
  if (CHECKS[1] && !FROM_DOWN && started && drained_pn) begin
    assert (!dut.wr_pnp_busy && !(dut.rd_run && (dut.p_busy || dut.np_busy)));
  end
end

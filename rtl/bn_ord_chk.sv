// Ordering queue checker

module bn_ord_chk
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned P_HDR_DEPTH = 8,
    parameter int unsigned P_DATA_BEATS = 16,
    parameter int unsigned NP_DEPTH = 8,
    parameter int unsigned CPL_HDR_DEPTH = 8,
    parameter int unsigned CPL_DATA_BEATS = 16,
    parameter int unsigned SEQ_W = 5,
    parameter int unsigned NUM_RIDS = 32,
    localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1),
    localparam int unsigned BEAT_CNT_W = $clog2(MAX_PAYLOAD_BYTES * 8 / DATA_W + 1),
    localparam int unsigned NP_IDX_W = $clog2(NP_DEPTH),
    localparam int unsigned CH_IDX_W = $clog2(CPL_HDR_DEPTH),
    localparam int unsigned PH_CW = $clog2(P_HDR_DEPTH) + 1,
    localparam int unsigned PD_CW = $clog2(P_DATA_BEATS) + 1,
    localparam int unsigned NP_CW = $clog2(NP_DEPTH) + 1,
    localparam int unsigned CH_CW = $clog2(CPL_HDR_DEPTH) + 1,
    localparam int unsigned CD_CW = $clog2(CPL_DATA_BEATS) + 1
) (
    // Write half
    input logic                       wr_clk,
    input logic                       wr_rst,
    input logic                       wr_run,
    input logic                       wr_peer_rst,
    input logic                       wr_clear,
    input logic                       regs_read,
    input logic                       regs_answer,
    input logic      [           1:0] wr_state,
    input logic      [           7:0] p_hdr_free,
    input logic      [           7:0] p_beat_free,
    input logic      [           7:0] np_free,
    input logic                       p_admit,
    input logic      [BEAT_CNT_W-1:0] p_admit_beats,
    input logic                       np_admit,
    input logic                       hdr_valid,
    input bn_class_e                  hdr_cls,
    input logic                       hdr_no_resv,
    input logic      [     PH_CW-1:0] p_open,
    input logic      [     NP_CW-1:0] np_open,
    input logic      [     NP_CW-1:0] np_early,
    input logic      [     PH_CW-1:0] p_hdr_used,
    input logic      [     PD_CW-1:0] p_beat_used,
    input logic      [     NP_CW-1:0] np_used,
    input logic      [     CH_CW-1:0] cpl_hdr_used,
    input logic      [     CD_CW-1:0] cpl_beat_used,
    input logic                       npt_valid,
    input logic                       npt_ready,
    input logic                       npt_sop,
    input logic                       regs_valid,
    input logic                       regs_ready,
    input logic                       p_data_we,
    input logic                       cpl_data_we,
    input logic                       wr_ing_req,
    input logic                       wr_egr_req,
    input logic      [     PH_CW-1:0] p_pub_gray,
    input logic      [     NP_CW-1:0] np_pub_gray,
    input logic      [     CH_CW-1:0] cpl_pub_gray,
    input logic      [    NUM_RIDS:0] ido_pending,
    input logic      [     SEQ_W-1:0] ido_seq      [NUM_RIDS+1],
    input logic      [     SEQ_W-1:0] ido_seen,

    // Read half
    input logic                rd_clk,
    input logic                rd_rst,
    input logic                rd_run,
    input logic                rd_clear,
    input logic [         1:0] rd_state,
    input logic                rd_boundary,
    input logic                rd_peer_rst,
    input logic                rd_stopping,
    input logic                p_valid,
    input logic                p_ready,
    input logic [   HDR_W-1:0] p_hdr,
    input logic [  DATA_W-1:0] p_data,
    input logic                p_sop,
    input logic                p_eop,
    input logic [DW_CNT_W-1:0] p_dw_count,
    input logic                np_valid,
    input logic                np_ready,
    input logic [   HDR_W-1:0] np_hdr,
    input logic                np_withdraw,
    input logic                cpl_valid,
    input logic                cpl_ready,
    input logic [   HDR_W-1:0] cpl_hdr,
    input logic [  DATA_W-1:0] cpl_data,
    input logic                cpl_sop,
    input logic                cpl_eop,
    input logic [DW_CNT_W-1:0] cpl_dw_count,
    input logic                alloc_valid,
    input logic                alloc_ready,
    input logic                alloc_refuse,
    input logic [   HDR_W-1:0] alloc_hdr,
    input logic                np_refuse_now,
    input logic                np_discarding,
    input logic                p_sent,
    input logic                rd_drop,
    input logic                p_data_re,
    input logic                cpl_data_re,
    input logic                rd_egr_req,
    input logic [   PH_CW-1:0] p_unsent,
    input logic                p_send,
    input logic                p_out_free,
    input logic                p_first,
    input logic                p_credit_ok,
    input logic                p_load,
    input logic                sent_step,
    input logic [   SEQ_W-1:0] sent_next,
    input logic [   PH_CW-1:0] p_hdr_rel_gray,
    input logic [   SEQ_W-1:0] sent_gray,
    input logic                np_install,
    input logic [NP_IDX_W-1:0] np_install_idx,
    input logic [   2*SEQ_W:0] np_install_order,
    input logic                np_start,
    input logic [NP_IDX_W-1:0] np_head_idx,
    input logic                np_head_valid,
    input logic                np_head_cleared,
    input logic                cpl_install,
    input logic [CH_IDX_W-1:0] cpl_install_idx,
    input logic [   2*SEQ_W:0] cpl_install_order,
    input logic                cpl_start,
    input logic [CH_IDX_W-1:0] cpl_head_idx,
    input logic                cpl_head_cleared
);

  // Room checks at admission
  a_p_admit_room :
  assert property (@(posedge wr_clk) disable iff (wr_rst)
      p_admit |-> (p_hdr_free != '0) && (p_beat_free >= 8'(p_admit_beats)));

  a_np_admit_room :
  assert property (@(posedge wr_clk) disable iff (wr_rst) np_admit |-> (np_free != '0));

  // Occupancy never exceeds the queue
  a_p_hdr_bound :
  assert property (@(posedge wr_clk) disable iff (wr_rst) p_hdr_used <= PH_CW'(P_HDR_DEPTH));

  a_p_beat_bound :
  assert property (@(posedge wr_clk) disable iff (wr_rst) p_beat_used <= PD_CW'(P_DATA_BEATS));

  a_np_bound :
  assert property (@(posedge wr_clk) disable iff (wr_rst) np_used <= NP_CW'(NP_DEPTH));

  a_cpl_hdr_bound :
  assert property (@(posedge wr_clk) disable iff (wr_rst) cpl_hdr_used <= CH_CW'(CPL_HDR_DEPTH));

  a_cpl_beat_bound :
  assert property (@(posedge wr_clk) disable iff (wr_rst) cpl_beat_used <= CD_CW'(CPL_DATA_BEATS));

  // Every header without the no-reservation mark finds its own admission waiting
  a_p_header_admitted :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !wr_run)
      hdr_valid && !hdr_no_resv && hdr_cls == CLS_P |-> p_open != '0);

  a_np_header_admitted :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !wr_run)
      hdr_valid && !hdr_no_resv && hdr_cls == CLS_NP |-> np_open != '0);

  // Reads kept at the earlier down count are among those still waiting for their header
  a_np_early_open :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !wr_run) np_early <= np_open);

  // Header without admission, expected only just after a hold
  c_header_unadmitted :
  cover property (@(posedge wr_clk) disable iff (wr_rst || !wr_run)
      hdr_valid && hdr_cls == CLS_P && p_open == '0);

  // Producers hold a presented completion beat
  // The tracker withdraws a first beat when the requester leaves, which its own checker allows,
  // so only the later beats of its completions are checked here.
  a_npt_hold :
  assert property (@(posedge wr_clk) disable iff (wr_rst)
      npt_valid && !npt_ready && !npt_sop |=> npt_valid);

  a_regs_hold :
  assert property (@(posedge wr_clk) disable iff (wr_rst) regs_valid && !regs_ready |=> regs_valid);

  // No completion beat is accepted while the write half is in reset
  a_cpl_no_take_in_reset :
  assert property (@(posedge wr_clk) wr_rst |-> !npt_ready && !regs_ready);

  // A pending requester entry lies ahead of the sent count seen here, within
  // the writes that can be outstanding, so its equality clear cannot be skipped
  for (genvar entry = 0; entry <= NUM_RIDS; entry++) begin : g_ido
    a_ido_pending_ahead :
    assert property (@(posedge wr_clk) disable iff (wr_rst || !wr_run)
        ido_pending[entry] |-> (ido_seq[entry] - ido_seen) != '0 &&
        (ido_seq[entry] - ido_seen) <= SEQ_W'(2 * P_HDR_DEPTH));
  end

  // Gated arrays are clocked whenever they are written or read
  a_wr_ing_req :
  assert property (@(posedge wr_clk) p_data_we |-> wr_ing_req);

  a_wr_egr_req :
  assert property (@(posedge wr_clk) cpl_data_we |-> wr_egr_req);

  a_rd_egr_req :
  assert property (@(posedge rd_clk) (p_data_re || cpl_data_re) |-> rd_egr_req);

  // Start comparing two cycles after power-on, once the hold state is known.
  // The marker has no reset to wait for, so it starts from a declared value.
  /* verilator lint_off PROCASSINIT */
  bit [1:0] wr_armed_q = 2'b00;
  bit [1:0] rd_armed_q = 2'b00;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge wr_clk) wr_armed_q <= {wr_armed_q[0], 1'b1};
  always_ff @(posedge rd_clk) rd_armed_q <= {rd_armed_q[0], 1'b1};

  // Crossing counts change one bit at a time and stay frozen while held
  a_p_pub_gray :
  assert property (@(posedge wr_clk) disable iff (!wr_armed_q[1]) !$past(
      wr_clear
  ) |-> $countones(
      p_pub_gray ^ $past(p_pub_gray)
  ) <= 1);

  a_np_pub_gray :
  assert property (@(posedge wr_clk) disable iff (!wr_armed_q[1]) !$past(
      wr_clear
  ) |-> $countones(
      np_pub_gray ^ $past(np_pub_gray)
  ) <= 1);

  a_cpl_pub_gray :
  assert property (@(posedge wr_clk) disable iff (!wr_armed_q[1]) !$past(
      wr_clear
  ) |-> $countones(
      cpl_pub_gray ^ $past(cpl_pub_gray)
  ) <= 1);

  a_pub_frozen :
  assert property (@(posedge wr_clk) disable iff (!wr_armed_q[1]) !$past(
      wr_run
  ) && !$past(
      wr_clear
  ) |-> $stable(
      p_pub_gray
  ) && $stable(
      np_pub_gray
  ) && $stable(
      cpl_pub_gray
  ));

  a_sent_gray :
  assert property (@(posedge rd_clk) disable iff (!rd_armed_q[1]) !$past(
      rd_clear
  ) |-> $countones(
      sent_gray ^ $past(sent_gray)
  ) <= 1);

  a_rel_frozen :
  assert property (@(posedge rd_clk) disable iff (!rd_armed_q[1]) !$past(
      rd_run
  ) && !$past(
      rd_clear
  ) |-> $stable(
      sent_gray
  ) && $stable(
      p_hdr_rel_gray
  ));

  // The read half stops only at a TLP boundary unless its own reset hits
  a_rd_stop_boundary :
  assert property (@(posedge rd_clk) disable iff (!rd_armed_q[1]) $past(
      rd_run
  ) && !rd_run && !$past(
      rd_rst
  ) |-> $past(
      rd_boundary
  ));

  // A half stops on the peer's reset even when the peer's clock never shows it
  a_wr_stop_peer_rst :
  assert property (@(posedge wr_clk) disable iff (wr_rst) wr_run && wr_peer_rst |=> !wr_run);

  a_rd_stop_peer_rst :
  assert property (@(posedge rd_clk) disable iff (rd_rst)
      rd_run && rd_peer_rst && rd_boundary |=> !rd_run);

  a_rd_stop_state :
  assert property (@(posedge rd_clk) rd_run |-> (rd_state == 2'b00));

  // Hold states cross as a Gray code
  a_wr_state_step :
  assert property (@(posedge wr_clk) disable iff (!wr_armed_q[1]) $countones(
      wr_state ^ $past(wr_state)
  ) <= 1);

  a_rd_state_step :
  assert property (@(posedge rd_clk) disable iff (!rd_armed_q[1]) $countones(
      rd_state ^ $past(rd_state)
  ) <= 1);

  // Counts are zero in CLEAR and READY (2'b11, 2'b10), so the peer can start from zero
  a_pub_zero_held :
  assert property (@(posedge wr_clk) disable iff (!wr_armed_q[1])
      wr_state[1] |-> (p_pub_gray == '0) && (np_pub_gray == '0) && (cpl_pub_gray == '0));

  a_rel_zero_held :
  assert property (@(posedge rd_clk) disable iff (!rd_armed_q[1])
      rd_state[1] |-> (p_hdr_rel_gray == '0) && (sent_gray == '0));

  // Streams hold a presented beat until it is taken
  a_p_hold :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_run)
      p_valid && !p_ready |=> p_valid && $stable(
      p_hdr
  ) && $stable(
      p_data
  ) && $stable(
      p_sop
  ) && $stable(
      p_eop
  ) && $stable(
      p_dw_count
  ));

  // A read is withdrawn only when it may no longer leave
  a_np_hold :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_run)
      np_valid && !np_ready |=> (np_valid || np_withdraw) && $stable(
      np_hdr
  ));

  a_cpl_hold :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_run)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_hdr
  ) && $stable(
      cpl_data
  ) && $stable(
      cpl_sop
  ) && $stable(
      cpl_eop
  ) && $stable(
      cpl_dw_count
  ));

  // A waiting tag request holds, except that it turns into a refusal once refusing starts and
  // is withdrawn when its requester went down
  a_alloc_hold :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_run)
      alloc_valid && !alloc_ready |=> np_discarding || (alloc_valid && $stable(
      alloc_hdr
  ) && ($stable(
      alloc_refuse
  ) || (alloc_refuse && $past(
      np_refuse_now
  )))));

  a_alloc_refused :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_run)
      alloc_valid && !alloc_ready && np_refuse_now |=> alloc_valid && alloc_refuse);

  // Framing of the multi-beat streams
  logic p_in_tlp_q;
  logic cpl_in_tlp_q;

  always_ff @(posedge rd_clk) begin
    if (rd_rst || !rd_run) begin
      p_in_tlp_q   <= 1'b0;
      cpl_in_tlp_q <= 1'b0;
    end else begin
      if (p_valid && p_ready) begin
        p_in_tlp_q <= !p_eop;
      end
      if (cpl_valid && cpl_ready) begin
        cpl_in_tlp_q <= !cpl_eop;
      end
    end
  end

  a_p_framing :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_run)
      p_valid |-> (p_sop == !p_in_tlp_q));

  a_cpl_framing :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_run)
      cpl_valid |-> (cpl_sop == !cpl_in_tlp_q));

  // A posted write never waits on the other queues
  a_p_not_blocked :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_run)
      p_send && p_out_free && (!p_first || (p_credit_ok && !rd_stopping)) |-> p_load);

  // Sent reports match writes handed to bn_tx, drops wait for them
  a_p_sent_known :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_run) p_sent |-> (p_unsent != '0));

  a_drop_in_order :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_run) rd_drop |-> (p_unsent == '0));

  // Snapshots turned into wide targets at arrival, before anything can wrap
  longint sent_wide_q;
  longint sent_wide_next;
  logic [NP_DEPTH-1:0] np_gate_q;
  longint np_target_q[NP_DEPTH];
  logic [CPL_HDR_DEPTH-1:0] cpl_gate_q;
  longint cpl_target_q[CPL_HDR_DEPTH];

  // The anchor is the posted count at write time, never behind the snapshot
  function automatic longint wide_target(input longint base, input logic [SEQ_W-1:0] anchor,
                                         input logic [SEQ_W-1:0] snap,
                                         input logic [SEQ_W-1:0] count);
    logic signed [SEQ_W-1:0] anchor_gap;
    logic [SEQ_W-1:0] behind;
    anchor_gap = signed'(anchor - count);
    behind = anchor - snap;
    return base + longint'(anchor_gap) - longint'(behind);
  endfunction

  assign sent_wide_next = sent_wide_q + longint'(sent_step);

  always_ff @(posedge rd_clk) begin
    if (rd_rst || !rd_run) begin
      sent_wide_q <= 0;
      np_gate_q   <= '0;
      cpl_gate_q  <= '0;
    end else begin
      sent_wide_q <= sent_wide_next;
      if (np_install) begin
        np_gate_q[np_install_idx] <= np_install_order[2*SEQ_W];
        np_target_q[np_install_idx] <= wide_target(
            sent_wide_next,
            np_install_order[2*SEQ_W-1:SEQ_W],
            np_install_order[SEQ_W-1:0],
            sent_next
        );
      end
      if (cpl_install) begin
        cpl_gate_q[cpl_install_idx] <= cpl_install_order[2*SEQ_W];
        cpl_target_q[cpl_install_idx] <= wide_target(
            sent_wide_next,
            cpl_install_order[2*SEQ_W-1:SEQ_W],
            cpl_install_order[SEQ_W-1:0],
            sent_next
        );
      end
    end
  end

  // An entry leaves only once every posted write it waits for is sent
  a_np_cleared :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_run)
      np_start |-> np_head_cleared &&
      (!np_gate_q[np_head_idx] || sent_wide_q >= np_target_q[np_head_idx]));

  a_cpl_cleared :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_run)
      cpl_start |-> cpl_head_cleared &&
      (!cpl_gate_q[cpl_head_idx] || sent_wide_q >= cpl_target_q[cpl_head_idx]));

  // A waiting entry is released as soon as its writes are sent
  a_np_not_late :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_run)
      np_head_valid && np_gate_q[np_head_idx] && sent_wide_q >= np_target_q[np_head_idx] &&
      $past(
      np_head_valid
  ) && $past(
      np_head_idx
  ) == np_head_idx |-> np_head_cleared);

  // Cases the tests must reach
  c_np_passes_p :
  cover property (@(posedge rd_clk) disable iff (rd_rst || !rd_run)
      np_start && !np_gate_q[np_head_idx] && (p_unsent != '0));

  c_cpl_passes_p :
  cover property (@(posedge rd_clk) disable iff (rd_rst || !rd_run)
      cpl_start && !cpl_gate_q[cpl_head_idx] && (p_unsent != '0));

  c_np_waits :
  cover property (@(posedge rd_clk) disable iff (rd_rst || !rd_run)
      !np_head_cleared && np_gate_q[np_head_idx]);

  c_hold_rd :
  cover property (@(posedge rd_clk) $past(rd_run) && !rd_run && !rd_rst);

  // Both the stamp list and the register file's slots step one-bit pointers
  if (INT_RD_SLOTS != 2) begin : g_slots
    $error("bn_ord_chk: the stamp list holds exactly two answers");
  end

  // Count the register file's answers against their stamps
  localparam int unsigned STAMP_CW = $clog2(INT_RD_SLOTS + 1);

  logic [STAMP_CW:0] stamps_q;

  always_ff @(posedge wr_clk) begin
    if (wr_rst) begin
      stamps_q <= '0;
    end else begin
      stamps_q <= stamps_q + (STAMP_CW + 1)'(regs_read) - (STAMP_CW + 1)'(regs_answer);
    end
  end

  // Every answer has its stamp, and the list never holds more than the slots
  a_regs_stamp_held :
  assert property (@(posedge wr_clk) disable iff (wr_rst) regs_answer |-> stamps_q != '0 || regs_read);

  a_regs_stamp_room :
  assert property (@(posedge wr_clk) disable iff (wr_rst)
      stamps_q <= (STAMP_CW + 1)'(INT_RD_SLOTS));

  c_regs_stamps_full :
  cover property (@(posedge wr_clk) disable iff (wr_rst) stamps_q == (STAMP_CW + 1)'(INT_RD_SLOTS));

endmodule

bind bn_ord bn_ord_chk #(
    .DATA_W        (DATA_W),
    .P_HDR_DEPTH   (P_HDR_DEPTH),
    .P_DATA_BEATS  (P_DATA_BEATS),
    .NP_DEPTH      (NP_DEPTH),
    .CPL_HDR_DEPTH (CPL_HDR_DEPTH),
    .CPL_DATA_BEATS(CPL_DATA_BEATS),
    .SEQ_W         (SEQ_W),
    .NUM_RIDS      (NUM_RIDS)
) u_chk (
    .wr_clk           (wr_clk),
    .wr_rst           (wr_rst),
    .wr_run           (wr_run),
    .wr_peer_rst      (wr_peer_rst),
    .wr_clear         (wr_clear),
    .regs_read        (wr_regs_read),
    .regs_answer      (regs_stamp_pop),
    .wr_state         (wr_state),
    .p_hdr_free       (ing.p_hdr_free),
    .p_beat_free      (ing.p_beat_free),
    .np_free          (ing.np_free),
    .p_admit          (ing.p_admit),
    .p_admit_beats    (ing.p_admit_beats),
    .np_admit         (ing.np_admit),
    .hdr_valid        (hdr_in.valid),
    .hdr_cls          (hdr_in.meta.cls),
    .hdr_no_resv      (hdr_in.meta.no_resv),
    .p_open           (u_wr.p_open_q),
    .np_open          (u_wr.np_open_q),
    .np_early         (u_wr.np_early_q),
    .p_hdr_used       (u_wr.p_hdr_used_q),
    .p_beat_used      (u_wr.p_beat_used_q),
    .np_used          (u_wr.np_used_q),
    .cpl_hdr_used     (u_wr_cpl.hdr_used_q),
    .cpl_beat_used    (u_wr_cpl.beat_used_q),
    .npt_valid        (cpl_npt.valid),
    .npt_ready        (cpl_npt.ready),
    .npt_sop          (cpl_npt.sop),
    .regs_valid       (cpl_regs.valid),
    .regs_ready       (cpl_regs.ready),
    .p_data_we        (p_data_we),
    .cpl_data_we      (cpl_data_we),
    .wr_ing_req       (wr_ing_req),
    .wr_egr_req       (wr_egr_req),
    .p_pub_gray       (p_pub_gray),
    .np_pub_gray      (np_pub_gray),
    .cpl_pub_gray     (cpl_pub_gray),
    .ido_pending      (u_ido.pending_q),
    .ido_seq          (u_ido.seq_q),
    .ido_seen         (u_ido.seen_q),
    .rd_clk           (rd_clk),
    .rd_rst           (rd_rst),
    .rd_run           (rd_run),
    .rd_clear         (rd_clear),
    .rd_state         (rd_state),
    .rd_boundary      (rd_boundary),
    .rd_peer_rst      (rd_peer_rst),
    .rd_stopping      (rd_stopping),
    .p_valid          (p_out.valid),
    .p_ready          (p_out.ready),
    .p_hdr            (p_out.hdr),
    .p_data           (p_out.data),
    .p_sop            (p_out.sop),
    .p_eop            (p_out.eop),
    .p_dw_count       (p_out.dw_count),
    .np_valid         (np_out.valid),
    .np_ready         (np_out.ready),
    .np_hdr           (np_out.hdr),
    .np_withdraw      (u_rd_np.withdraw),
    .cpl_valid        (cpl_out.valid),
    .cpl_ready        (cpl_out.ready),
    .cpl_hdr          (cpl_out.hdr),
    .cpl_data         (cpl_out.data),
    .cpl_sop          (cpl_out.sop),
    .cpl_eop          (cpl_out.eop),
    .cpl_dw_count     (cpl_out.dw_count),
    .alloc_valid      (alloc.valid),
    .alloc_ready      (alloc.ready),
    .alloc_refuse     (alloc.refuse),
    .alloc_hdr        (alloc.hdr),
    .np_refuse_now    (u_rd_np.refuse_now),
    .np_discarding    (u_rd_np.discarding),
    .p_sent           (egr.p_sent),
    .rd_drop          (rd_drop),
    .p_data_re        (p_data_re),
    .cpl_data_re      (cpl_data_re),
    .rd_egr_req       (rd_egr_req),
    .p_unsent         (u_rd_p.unsent_q),
    .p_send           (u_rd_p.send),
    .p_out_free       (u_rd_p.out_free),
    .p_first          (u_rd_p.first),
    .p_credit_ok      (u_rd_p.credit_ok),
    .p_load           (u_rd_p.load),
    .sent_step        (sent_step),
    .sent_next        (sent_next),
    .p_hdr_rel_gray   (p_hdr_rel_gray),
    .sent_gray        (sent_gray),
    .np_install       (u_np_clr.install_q),
    .np_install_idx   (u_np_clr.install_idx_q),
    .np_install_order (np_order_rdata),
    .np_start         (u_rd_np.start_int || u_rd_np.start_alloc),
    .np_head_idx      (np_head_idx),
    .np_head_valid    (u_rd_np.state_q != 2'd0),
    .np_head_cleared  (np_head_cleared),
    .cpl_install      (u_cpl_clr.install_q),
    .cpl_install_idx  (u_cpl_clr.install_idx_q),
    .cpl_install_order(cpl_order_rdata),
    .cpl_start        (u_rd_cpl.load && u_rd_cpl.first),
    .cpl_head_idx     (cpl_head_idx),
    .cpl_head_cleared (cpl_head_cleared)
);

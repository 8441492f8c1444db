// Test plan cover points

// Every cover checker sits in this one file beside the binds that place it
/* verilator lint_off DECLFILENAME */

// Entries that leave ahead of earlier posted writes
module bn_cov_pass #(
    parameter  int unsigned DEPTH = 8,
    parameter  int unsigned SEQ_W = 5,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic             clk,
    input logic             rst,
    input logic             install,
    input logic [IDX_W-1:0] install_idx,
    input logic             install_wait,
    input logic [SEQ_W-1:0] install_anchor,
    input logic [SEQ_W-1:0] install_snap,
    input logic             depart,
    input logic [IDX_W-1:0] head_idx,
    input logic [SEQ_W-1:0] sent_next,

    output logic pass_ro,
    output logic pass_ido
);

  logic [SEQ_W-1:0] anchor_q  [DEPTH];
  logic [DEPTH-1:0] ro_form_q;
  logic [SEQ_W-1:0] unsent;

  // Keep the posted count seen by each entry when it was written
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        anchor_q[entry] <= '0;
      end
      ro_form_q <= '0;
    end else if (install) begin
      anchor_q[install_idx]  <= install_anchor;
      ro_form_q[install_idx] <= !install_wait && (install_snap == install_anchor);
    end
  end

  // Count the earlier writes still unsent as the entry departs
  assign unsent   = anchor_q[head_idx] - sent_next;
  assign pass_ro  = depart && (unsent != '0) && !unsent[SEQ_W-1] && ro_form_q[head_idx];
  assign pass_ido = depart && (unsent != '0) && !unsent[SEQ_W-1] && !ro_form_q[head_idx];

endmodule

// Ordering queues of one direction
module bn_cov_ord #(
    parameter int unsigned NP_DEPTH = 8,
    parameter int unsigned CPL_HDR_DEPTH = 8,
    parameter int unsigned SEQ_W = 5,
    localparam int unsigned NP_IDX_W = $clog2(NP_DEPTH),
    localparam int unsigned CH_IDX_W = $clog2(CPL_HDR_DEPTH)
) (
    input logic rd_clk,
    input logic rd_rst,

    input logic p_sent,
    input logic [SEQ_W-1:0] sent_next,
    input logic np_present,
    input logic np_cleared,
    input logic np_tag_wait,
    input logic np_depart,
    input logic [NP_IDX_W-1:0] np_head_idx,
    input logic np_install,
    input logic [NP_IDX_W-1:0] np_install_idx,
    input logic [2*SEQ_W:0] np_order,
    input logic cpl_depart,
    input logic [CH_IDX_W-1:0] cpl_head_idx,
    input logic cpl_install,
    input logic [CH_IDX_W-1:0] cpl_install_idx,
    input logic [2*SEQ_W:0] cpl_order,
    input logic hold_running,
    input logic hold_peer_stopped,
    input logic boundary
);

  logic np_pass_ro;
  logic np_pass_ido;
  logic cpl_pass_ro;
  logic cpl_pass_ido;

  // Track departures against the posted count
  bn_cov_pass #(
      .DEPTH(NP_DEPTH),
      .SEQ_W(SEQ_W)
  ) u_np_pass (
      .clk           (rd_clk),
      .rst           (rd_rst),
      .install       (np_install),
      .install_idx   (np_install_idx),
      .install_wait  (np_order[2*SEQ_W]),
      .install_anchor(np_order[2*SEQ_W-1:SEQ_W]),
      .install_snap  (np_order[SEQ_W-1:0]),
      .depart        (np_depart),
      .head_idx      (np_head_idx),
      .sent_next     (sent_next),
      .pass_ro       (np_pass_ro),
      .pass_ido      (np_pass_ido)
  );

  bn_cov_pass #(
      .DEPTH(CPL_HDR_DEPTH),
      .SEQ_W(SEQ_W)
  ) u_cpl_pass (
      .clk           (rd_clk),
      .rst           (rd_rst),
      .install       (cpl_install),
      .install_idx   (cpl_install_idx),
      .install_wait  (cpl_order[2*SEQ_W]),
      .install_anchor(cpl_order[2*SEQ_W-1:SEQ_W]),
      .install_snap  (cpl_order[SEQ_W-1:0]),
      .depart        (cpl_depart),
      .head_idx      (cpl_head_idx),
      .sent_next     (sent_next),
      .pass_ro       (cpl_pass_ro),
      .pass_ido      (cpl_pass_ido)
  );

  // Posted writes overtaking non-posted requests
  c_p_passes_waiting_np :
  cover property (@(posedge rd_clk) disable iff (rd_rst)
    p_sent && (np_tag_wait || (np_present && np_cleared)) && !np_depart);

  c_np_held_by_snapshot :
  cover property (@(posedge rd_clk) disable iff (rd_rst) np_present && !np_cleared);

  // Relaxed and ID-based ordering
  // An NP never carries RO, so either form that passes is IDO
  c_ido_np_passes_p :
  cover property (@(posedge rd_clk) disable iff (rd_rst) np_pass_ido || np_pass_ro);

  c_ido_cpl_passes_p :
  cover property (@(posedge rd_clk) disable iff (rd_rst) cpl_pass_ido);

  c_ro_cpl_passes_p :
  cover property (@(posedge rd_clk) disable iff (rd_rst) cpl_pass_ro);

  // Held reset of the read half
  c_held_reset_at_boundary :
  cover property (@(posedge rd_clk) disable iff (rd_rst)
    hold_running && hold_peer_stopped && boundary);

  c_held_reset_waits_for_tlp :
  cover property (@(posedge rd_clk) disable iff (rd_rst)
    hold_running && hold_peer_stopped && !boundary);

endmodule

// Header ingress
module bn_cov_rx (
    input logic clk,
    input logic rst,
    input logic hold,
    input logic any_valid
);

  c_table_write_hold :
  cover property (@(posedge clk) disable iff (rst) hold && any_valid);

endmodule

// Translation
module bn_cov_xlat
  import bn_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic rid_check,
    input logic forward,
    input logic from_4dw,
    input logic to_4dw
);

  c_promote_3dw_to_4dw :
  cover property (@(posedge clk) disable iff (rst) forward && !from_4dw && to_4dw);

  c_demote_4dw_to_3dw :
  cover property (@(posedge clk) disable iff (rst) forward && from_4dw && !to_4dw);

  c_rid_miss :
  cover property (@(posedge clk) disable iff (rst) rid_check);

endmodule

// Tags and completion buffer
module bn_cov_npt #(
    parameter int unsigned NUM_TAGS = 64,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS)
) (
    input logic clk,
    input logic rst,

    input logic             request,
    input logic             refuse,
    input logic             tag_free,
    input logic             space_free,
    input logic             split,
    input logic             timeout,
    input logic             flush,
    input logic             quarantine_start,
    input logic [TAG_W-1:0] quarantine_tag,
    input logic             release_valid,
    input logic [TAG_W-1:0] release_tag
);

  logic [NUM_TAGS-1:0] requarantined_q;

  // Mark tags quarantined by a timeout or a flush, not by reset
  always_ff @(posedge clk) begin
    if (rst) begin
      requarantined_q <= '0;
    end else begin
      if (quarantine_start) begin
        requarantined_q[quarantine_tag] <= 1'b1;
      end
      if (release_valid) begin
        requarantined_q[release_tag] <= 1'b0;
      end
    end
  end

  c_read_split :
  cover property (@(posedge clk) disable iff (rst) split);

  c_all_tags_busy :
  cover property (@(posedge clk) disable iff (rst) request && !refuse && !tag_free);

  c_cbuf_full :
  cover property (@(posedge clk) disable iff (rst) request && !refuse && tag_free && !space_free);

  c_timeout :
  cover property (@(posedge clk) disable iff (rst) timeout);

  c_tag_leaves_quarantine :
  cover property (@(posedge clk) disable iff (rst) release_valid && requarantined_q[release_tag]);

  c_link_down_flush :
  cover property (@(posedge clk) disable iff (rst) flush);

endmodule

// Power management
module bn_cov_pm
  import bn_pkg::*;
(
    input logic     clk,
    input logic     rst,
    input bn_link_e link,
    input logic     l1_permit,
    input logic     wake
);

  c_l1_permit :
  cover property (@(posedge clk) disable iff (rst) l1_permit && (link == LINK_L0));

  c_wake :
  cover property (@(posedge clk) disable iff (rst) wake && (link == LINK_L1));

endmodule

// MSI-X requests
module bn_cov_irq
  import bn_pkg::*;
#(
    parameter  int unsigned NUM_SOURCES = NUM_DOORBELLS + 3,
    localparam int unsigned SRC_IDX_W   = $clog2(NUM_SOURCES)
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   sent,
    input logic [  SRC_IDX_W-1:0] source,
    input logic [NUM_SOURCES-1:0] merge
);

  c_msix_doorbell :
  cover property (@(posedge clk) disable iff (rst) sent && (source < SRC_IDX_W'(NUM_DOORBELLS)));

  c_msix_message :
  cover property (@(posedge clk) disable iff (rst) sent && (source == SRC_IDX_W'(NUM_DOORBELLS)));

  c_msix_link :
  cover property (@(posedge clk) disable iff (rst)
    sent && (source == SRC_IDX_W'(NUM_DOORBELLS + 1)));

  c_msix_error :
  cover property (@(posedge clk) disable iff (rst)
    sent && (source == SRC_IDX_W'(NUM_DOORBELLS + 2)));

  c_coalesce_merge :
  cover property (@(posedge clk) disable iff (rst) merge != '0);

endmodule

// Egress arbitration
module bn_cov_tx (
    input logic clk,
    input logic rst,
    input logic cpl_ready,
    input logic rsp_ready
);

  c_cpl_meets_reg_response :
  cover property (@(posedge clk) disable iff (rst) cpl_ready && rsp_ready);

endmodule

// Attach to the units
// Local enum values are written as numbers (NP_HEAD 1, NP_ALLOC 2, HOLD_RUN 0, SRC_CPL 2,
// SRC_GEN 3), because a bound module cannot name a unit's own types.
bind bn_ord bn_cov_ord #(
    .NP_DEPTH     (NP_DEPTH),
    .CPL_HDR_DEPTH(CPL_HDR_DEPTH),
    .SEQ_W        (SEQ_W)
) u_cov (
    .rd_clk           (rd_clk),
    .rd_rst           (rd_half_rst),
    .p_sent           (egr.p_sent),
    .sent_next        (sent_next),
    .np_present       (u_rd_np.state_q == 2'd1 && !u_rd_np.discarding),
    .np_cleared       (np_head_cleared),
    .np_tag_wait      (u_rd_np.state_q == 2'd2 && !u_rd_np.refuse_q),
    .np_depart        (u_rd_np.start_int || u_rd_np.granted),
    .np_head_idx      (np_head_idx),
    .np_install       (u_np_clr.install_q),
    .np_install_idx   (u_np_clr.install_idx_q),
    .np_order         (np_order_rdata),
    .cpl_depart       (u_rd_cpl.load && u_rd_cpl.first),
    .cpl_head_idx     (cpl_head_idx),
    .cpl_install      (u_cpl_clr.install_q),
    .cpl_install_idx  (u_cpl_clr.install_idx_q),
    .cpl_order        (cpl_order_rdata),
    .hold_running     (u_hold_rd.state_q == 2'b00),
    .hold_peer_stopped(u_hold_rd.peer_stopped),
    .boundary         (rd_boundary)
);

bind bn_rx bn_cov_rx u_cov (
    .clk      (clk),
    .rst      (rst),
    .hold     (hold_q),
    .any_valid(rx.p_valid || rx.np_valid || rx.cpl_valid)
);

bind bn_xlat bn_cov_xlat u_cov (
    .clk(clk),
    .rst(rst),
    .rid_check(s1_candidate_q && regs_cfg.rid_check_en && !rid_hit),
    .forward  (s2_valid_q && s2_meta_q.cls != bn_pkg::CLS_CPL &&
               s2_meta_q.route == bn_pkg::ROUTE_FWD),
    .from_4dw(bn_pkg::hdr_is_4dw(s2_hdr_q)),
    .to_4dw(sum_high != '0)
);

bind bn_npt_tags bn_cov_npt #(
    .NUM_TAGS(NUM_TAGS)
) u_cov (
    .clk             (clk),
    .rst             (rst),
    .request         (alloc.valid),
    .refuse          (alloc.refuse),
    .tag_free        (free_avail),
    .space_free      ((free_lines_q >= need_lines) && (free_hdrs_q >= need_hdrs)),
    .split           (update_valid && !update_end),
    .timeout         (timeout_valid),
    .flush           (e2_valid_q && cause_ur_q[e2_tag_q]),
    .quarantine_start(synth_drop_valid || synth_sent_valid),
    .quarantine_tag  (synth_drop_valid ? synth_drop_tag : synth_sent_tag),
    .release_valid   (release_valid),
    .release_tag     (release_tag)
);

bind bn_pm bn_cov_pm u_cov (
    .clk      (clk),
    .rst      (rst),
    .link     (link),
    .l1_permit(l1_permit),
    .wake     (wake)
);

bind bn_regs_irq bn_cov_irq u_cov (
    .clk   (clk),
    .rst   (rst),
    .sent  (sent),
    .source(last_q),
    .merge (source_event & pending_q & held)
);

bind bn_tx_arb bn_cov_tx u_cov (
    .clk      (clk),
    .rst      (rst),
    .cpl_ready(!in_tlp && eligible[2] && chan_ready[2] && credit_ok[2]),
    .rsp_ready(eligible[3] && credit_ok[3] && head_dw_count[3] != '0)
);

`ifdef VERILATOR
// Let a failing top-level run end like a passing one
// The closing $fatal of a run with a failed test would otherwise exit before the coverage
// data is written, and tests of the known-issue list fail by design. The unit testbench
// relies on $fatal stopping it at once, so it keeps the default and a failing unit run
// writes no data.
module bn_cov_keep;
  initial $c("Verilated::threadContextp()->fatalOnError(false);");
endmodule

bind bn_tb_top bn_cov_keep u_cov_keep ();
`endif

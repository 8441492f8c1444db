// Ordering queues of one direction

module bn_ord
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned NUM_RIDS = 32,
    // Kept so every unit takes the same size parameters
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_SEGS = 32,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned P_HDR_DEPTH = 8,
    parameter int unsigned P_DATA_BEATS = MAX_PAYLOAD_BYTES * 8 / DATA_W + 8,
    parameter int unsigned NP_DEPTH = 8,
    parameter int unsigned CPL_HDR_DEPTH = 8,
    parameter int unsigned CPL_DATA_BEATS = MAX_PAYLOAD_BYTES * 8 / DATA_W + 8,
    // Admission stays off after a hold until a TLP dropped in the last held cycle
    // has ended and its header has left the ingress pipeline. That allows its
    // largest payload at half the beat rate plus 16 cycles for the rx and xlat
    // stages with margin.
    parameter int unsigned QUIET_CYCLES = 2 * (MAX_PAYLOAD_BYTES * 8 / DATA_W) + 16
) (
    // Write half, ingress side clock
    input  logic                              wr_clk,
    input  logic                              wr_rst,
    input  logic                              wr_peer_rst,
    input  logic                              wr_rd_rst_held,
    input  logic                              wr_clk_ing,
    input  logic                              wr_clk_egr,
    input  logic                              wr_link_down,
    input  logic             [DOWN_GEN_W-1:0] wr_cpl_gen,
    input  logic                              wr_regs_read,
    output logic             [DOWN_GEN_W-1:0] wr_down_gen,
           bn_cfg_if.user                     wr_regs_cfg,
           bn_ingress_if.ord                  ing,
           bn_hdr_if.dst                      hdr_in,
           bn_beat_if.dst                     cpl_npt,
           bn_beat_if.dst                     cpl_regs,
    output logic                              wr_ing_req,
    output logic                              wr_egr_req,
    output logic                              wr_np_claimed,

    // Read half, egress side clock
    input  logic                                rd_clk,
    input  logic                                rd_rst,
    input  logic                                rd_peer_rst,
    input  logic                                rd_wr_rst_held,
    input  logic                                rd_clk_egr,
    input  bn_cred_limit_t                      rd_cred,
    // Only bus master enable is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bn_ctrl_cfg_t                        rd_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                rd_contain,
    input  logic                                rd_requester_down,
    input  logic               [DOWN_GEN_W-1:0] rd_cpl_gen,
    output logic               [DOWN_GEN_W-1:0] rd_down_gen,
           bn_beat_if.src                       p_out,
           bn_beat_if.src                       np_out,
           bn_beat_if.src                       cpl_out,
           bn_egress_if.ord                     egr,
           bn_npt_alloc_if.ord                  alloc,
           bn_slot_if.taker                     int_rd_slot,
    output logic                                rd_queued,
    output logic                                rd_np_owed,
    output logic                                rd_drop,
    output logic                                rd_egr_req
);

  localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1);
  localparam int unsigned BEAT_CNT_W = $clog2(MAX_PAYLOAD_BYTES * 8 / DATA_W + 1);
  localparam int unsigned META_W = $bits(bn_meta_t);
  localparam int unsigned SEQ_W = $clog2(P_HDR_DEPTH) + 2;
  localparam int unsigned P_ENTRY_W = HDR_W + META_W + BEAT_CNT_W;
  localparam int unsigned GEN_W = DOWN_GEN_W;
  localparam int unsigned NP_ENTRY_W = HDR_W + META_W + GEN_W;
  localparam int unsigned CPL_ENTRY_W = HDR_W + META_W + BEAT_CNT_W + DW_CNT_W + GEN_W;
  localparam int unsigned ORDER_W = 2 * SEQ_W + 1;
  localparam int unsigned PH_IDX_W = $clog2(P_HDR_DEPTH);
  localparam int unsigned PD_IDX_W = $clog2(P_DATA_BEATS);
  localparam int unsigned NP_IDX_W = $clog2(NP_DEPTH);
  localparam int unsigned CH_IDX_W = $clog2(CPL_HDR_DEPTH);
  localparam int unsigned CD_IDX_W = $clog2(CPL_DATA_BEATS);
  localparam int unsigned PH_CW = $clog2(P_HDR_DEPTH) + 1;
  localparam int unsigned PD_CW = $clog2(P_DATA_BEATS) + 1;
  localparam int unsigned NP_CW = $clog2(NP_DEPTH) + 1;
  localparam int unsigned CH_CW = $clog2(CPL_HDR_DEPTH) + 1;
  localparam int unsigned CD_CW = $clog2(CPL_DATA_BEATS) + 1;
  localparam int unsigned ENTRY_IDX_W = $clog2(NUM_RIDS + 1);

  // Sizes the ordering and the crossing rely on
  initial begin
    if (P_HDR_DEPTH < 2 || NP_DEPTH < 2 || CPL_HDR_DEPTH < 2) begin
      $error("bn_ord: header queues need at least two entries");
    end
    if (P_DATA_BEATS < MAX_PAYLOAD_BYTES * 8 / DATA_W ||
        CPL_DATA_BEATS < MAX_PAYLOAD_BYTES * 8 / DATA_W) begin
      $error("bn_ord: data queues must hold the largest TLP");
    end
  end

  // Held reset of both halves
  logic [1:0] wr_state;
  logic [1:0] rd_state;
  logic wr_run;
  logic rd_run;
  logic wr_clear;
  logic rd_clear;
  // The write half stops at once, so its pending stop is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic wr_stopping;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rd_stopping;
  logic rd_boundary;
  logic wr_half_rst;
  logic rd_half_rst;

  // Keep the write half held 13 cycles after a stop or its own reset. Headers
  // admitted before a hold leave the header pipeline in that time, and requests
  // waiting at the receive port when a reset ends can enter before the quiet period.
  bn_ord_hold #(
      .DRAIN(12)
  ) u_hold_wr (
      .clk           (wr_clk),
      .rst           (wr_rst),
      .boundary      (1'b1),
      .peer_state    (rd_state),
      .peer_rst      (wr_peer_rst),
      .rst_caught    (rd_wr_rst_held),
      .state         (wr_state),
      .run           (wr_run),
      .stopping      (wr_stopping),
      .clear         (wr_clear)
  );

  bn_ord_hold u_hold_rd (
      .clk           (rd_clk),
      .rst           (rd_rst),
      .boundary      (rd_boundary),
      .peer_state    (wr_state),
      .peer_rst      (rd_peer_rst),
      .rst_caught    (wr_rd_rst_held),
      .state         (rd_state),
      .run           (rd_run),
      .stopping      (rd_stopping),
      .clear         (rd_clear)
  );

  assign wr_half_rst   = wr_rst || !wr_run;
  assign rd_half_rst   = rd_rst || !rd_run;
  assign ing.peer_held = !wr_run;

  // Write half signals
  logic p_hdr_we;
  logic [PH_IDX_W-1:0] p_hdr_waddr;
  logic [P_ENTRY_W-1:0] p_hdr_wdata;
  logic p_data_we;
  logic [PD_IDX_W-1:0] p_data_waddr;
  logic np_we;
  logic [NP_IDX_W-1:0] np_waddr;
  logic [NP_ENTRY_W-1:0] np_hdr_wdata;
  logic [ORDER_W-1:0] np_order_wdata;
  logic p_publish;
  logic p_fwd_publish;
  logic np_publish;
  logic cpl_publish;
  logic p_write;
  logic [SEQ_W-1:0] p_count;
  logic np_pending;
  logic [SEQ_W-1:0] np_seq;
  logic cpl_hdr_we;
  logic [CH_IDX_W-1:0] cpl_hdr_waddr;
  logic [CPL_ENTRY_W-1:0] cpl_hdr_wdata;
  logic cpl_order_we;
  logic [CH_IDX_W-1:0] cpl_order_waddr;
  logic [ORDER_W-1:0] cpl_order_wdata;
  logic cpl_data_we;
  logic [CD_IDX_W-1:0] cpl_data_waddr;
  logic cpl_data_sel_regs;
  logic cpl_lookup_hit;
  logic [ENTRY_IDX_W-1:0] cpl_lookup_idx;
  logic cpl_lookup_pending;
  logic [SEQ_W-1:0] cpl_lookup_seq;
  logic wr_pnp_busy;
  logic wr_cpl_busy;
  logic wr_busy_q;

  logic wr_link_down_q;
  logic down_step;
  logic [GEN_W-1:0] down_gen_q;
  logic [GEN_W-1:0] down_gen_next;
  logic [GEN_W-1:0] down_gray_q;
  logic [GEN_W-1:0] down_gen_rd;
  logic [GEN_W-1:0] cpl_gen_q;
  logic [GEN_W-1:0] cpl_stamp_q;
  logic [GEN_W-1:0] regs_stamp_q[INT_RD_SLOTS];
  logic regs_stamp_wptr_q;
  logic regs_stamp_rptr_q;
  logic regs_stamp_pop;

  // Counts seen by the write half
  logic [PH_CW-1:0] p_hdr_released_wr;
  logic [PD_CW-1:0] p_beat_released_wr;
  logic [NP_CW-1:0] np_released_wr;
  logic [NP_CW-1:0] np_slot_released_wr;
  logic [CH_CW-1:0] cpl_hdr_released_wr;
  logic [CD_CW-1:0] cpl_beat_released_wr;
  logic [SEQ_W-1:0] sent_wr;

  // Read half signals
  logic [PH_CW-1:0] p_published_rd;
  logic [SEQ_W-1:0] p_fwd_published_rd;
  logic [NP_CW-1:0] np_published_rd;
  logic [CH_CW-1:0] cpl_published_rd;
  logic p_hdr_re;
  logic [PH_IDX_W-1:0] p_hdr_raddr;
  logic [P_ENTRY_W-1:0] p_hdr_rdata;
  logic p_data_re;
  logic [PD_IDX_W-1:0] p_data_raddr;
  logic np_hdr_re;
  logic [NP_IDX_W-1:0] np_hdr_raddr;
  logic [NP_ENTRY_W-1:0] np_hdr_rdata;
  logic np_order_re;
  logic [NP_IDX_W-1:0] np_order_raddr;
  logic [ORDER_W-1:0] np_order_rdata;
  logic cpl_hdr_re;
  logic [CH_IDX_W-1:0] cpl_hdr_raddr;
  logic [CPL_ENTRY_W-1:0] cpl_hdr_rdata;
  logic cpl_order_re;
  logic [CH_IDX_W-1:0] cpl_order_raddr;
  logic [ORDER_W-1:0] cpl_order_rdata;
  logic cpl_data_re;
  logic [CD_IDX_W-1:0] cpl_data_raddr;
  logic [1:0] p_hdr_release;
  logic [BEAT_CNT_W-1:0] p_beat_release;
  logic np_retire;
  logic [NP_CW-1:0] np_slot_free;
  logic [NP_IDX_W-1:0] np_head_idx;
  logic np_head_cleared;
  logic [NP_CW-1:0] np_arrived;
  logic cpl_retire;
  logic [CH_IDX_W-1:0] cpl_head_idx;
  logic cpl_head_cleared;
  logic [CH_CW-1:0] cpl_arrived;
  logic cpl_hdr_release;
  logic [BEAT_CNT_W-1:0] cpl_beat_release;
  logic sent_step;
  logic [SEQ_W-1:0] sent_next;
  logic p_idle;
  logic np_idle;
  logic cpl_idle;
  logic p_busy;
  logic np_busy;
  logic cpl_busy;
  logic wr_busy_rd;

  // Posted and non-posted write half
  bn_ord_wr #(
      .DATA_W      (DATA_W),
      .P_HDR_DEPTH (P_HDR_DEPTH),
      .P_DATA_BEATS(P_DATA_BEATS),
      .NP_DEPTH    (NP_DEPTH),
      .SEQ_W       (SEQ_W),
      .GEN_W       (GEN_W),
      .QUIET_CYCLES(QUIET_CYCLES)
  ) u_wr (
      .clk            (wr_clk),
      .rst            (wr_half_rst),
      .p_hdr_free     (ing.p_hdr_free),
      .p_beat_free    (ing.p_beat_free),
      .np_free        (ing.np_free),
      .p_admit        (ing.p_admit),
      .p_admit_beats  (ing.p_admit_beats),
      .np_admit       (ing.np_admit),
      .beat_valid     (ing.beat_valid),
      .beat_sop       (ing.beat_sop),
      .down_step      (down_step),
      .down_gen       (down_gen_q),
      .hdr_valid      (hdr_in.valid),
      .hdr            (hdr_in.hdr),
      .meta           (hdr_in.meta),
      .p_hdr_we       (p_hdr_we),
      .p_hdr_waddr    (p_hdr_waddr),
      .p_hdr_wdata    (p_hdr_wdata),
      .p_data_we      (p_data_we),
      .p_data_waddr   (p_data_waddr),
      .np_we          (np_we),
      .np_waddr       (np_waddr),
      .np_hdr_wdata   (np_hdr_wdata),
      .np_order_wdata (np_order_wdata),
      .p_publish      (p_publish),
      .p_fwd_publish  (p_fwd_publish),
      .np_publish     (np_publish),
      .p_hdr_released (p_hdr_released_wr),
      .p_beat_released(p_beat_released_wr),
      .np_released    (np_released_wr),
      .np_freed       (np_slot_released_wr),
      .p_write        (p_write),
      .p_count        (p_count),
      .sent_count     (sent_wr),
      .np_pending     (np_pending),
      .np_seq         (np_seq),
      .busy           (wr_pnp_busy),
      .np_claimed     (wr_np_claimed)
  );

  // Completion write half
  bn_ord_wr_cpl #(
      .DATA_W        (DATA_W),
      .NUM_RIDS      (NUM_RIDS),
      .CPL_HDR_DEPTH (CPL_HDR_DEPTH),
      .CPL_DATA_BEATS(CPL_DATA_BEATS),
      .SEQ_W         (SEQ_W)
  ) u_wr_cpl (
      .clk           (wr_clk),
      .rst           (wr_rst),
      .run           (wr_run),
      .npt_valid     (cpl_npt.valid),
      .npt_ready     (cpl_npt.ready),
      .npt_hdr       (cpl_npt.hdr),
      .npt_meta      (cpl_npt.meta),
      .npt_sop       (cpl_npt.sop),
      .npt_eop       (cpl_npt.eop),
      .npt_dw_count  (cpl_npt.dw_count),
      .regs_valid    (cpl_regs.valid),
      .regs_ready    (cpl_regs.ready),
      .regs_hdr      (cpl_regs.hdr),
      .regs_meta     (cpl_regs.meta),
      .regs_sop      (cpl_regs.sop),
      .regs_eop      (cpl_regs.eop),
      .regs_dw_count (cpl_regs.dw_count),
      .rid_valid     (wr_regs_cfg.rid_valid),
      .rid_value     (wr_regs_cfg.rid_value),
      .hdr_we        (cpl_hdr_we),
      .hdr_waddr     (cpl_hdr_waddr),
      .hdr_wdata     (cpl_hdr_wdata),
      .order_we      (cpl_order_we),
      .order_waddr   (cpl_order_waddr),
      .order_wdata   (cpl_order_wdata),
      .data_we       (cpl_data_we),
      .data_waddr    (cpl_data_waddr),
      .data_sel_regs (cpl_data_sel_regs),
      .publish       (cpl_publish),
      .hdr_released  (cpl_hdr_released_wr),
      .beat_released (cpl_beat_released_wr),
      .lookup_hit    (cpl_lookup_hit),
      .lookup_idx    (cpl_lookup_idx),
      .lookup_pending(cpl_lookup_pending),
      .lookup_seq    (cpl_lookup_seq),
      .p_count       (p_count),
      .stamp         (cpl_stamp_q),
      .regs_stamp    (regs_stamp_q[regs_stamp_rptr_q]),
      .busy          (wr_cpl_busy)
  );

  // Stamp each completion with its requester's link-down count as seen here
  // The count lags the requester's down level in this clock by two more edges, so a completion
  // taken before this side has acted on a down, as in the first edges after this clock returns
  // from a stop, keeps the earlier count and is dropped in the requester's clock.
  always_ff @(posedge wr_clk) begin
    if (wr_rst) begin
      cpl_gen_q   <= '0;
      cpl_stamp_q <= '0;
    end else begin
      cpl_gen_q   <= wr_cpl_gen;
      cpl_stamp_q <= cpl_gen_q;
    end
  end

  // Stamp the register file's answers with the count at their read
  // The register file answers its peer reads in order, each in the cycle it takes the read, so
  // an answer that waits in its slot through a down of the requester keeps the earlier count.
  assign regs_stamp_pop = cpl_regs.valid && cpl_regs.ready;

  always_ff @(posedge wr_clk) begin
    if (wr_rst) begin
      regs_stamp_wptr_q <= 1'b0;
      regs_stamp_rptr_q <= 1'b0;
    end else begin
      regs_stamp_wptr_q <= regs_stamp_wptr_q ^ wr_regs_read;
      regs_stamp_rptr_q <= regs_stamp_rptr_q ^ regs_stamp_pop;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_regs_read) begin
      regs_stamp_q[regs_stamp_wptr_q] <= cpl_stamp_q;
    end
  end

  // Last posted write per requester
  bn_ord_ido #(
      .NUM_RIDS(NUM_RIDS),
      .SEQ_W   (SEQ_W)
  ) u_ido (
      .clk        (wr_clk),
      .rst        (wr_half_rst),
      .p_write    (p_write),
      .p_rid_hit  (hdr_in.meta.rid_hit),
      .p_rid_idx  (hdr_in.meta.rid_idx),
      .tbl_wr     (wr_regs_cfg.rid_tbl_wr),
      .sent_count (sent_wr),
      .p_count    (p_count),
      .np_rid_hit (hdr_in.meta.rid_hit),
      .np_rid_idx (hdr_in.meta.rid_idx),
      .np_pending (np_pending),
      .np_seq     (np_seq),
      .cpl_rid_hit(cpl_lookup_hit),
      .cpl_rid_idx(cpl_lookup_idx),
      .cpl_pending(cpl_lookup_pending),
      .cpl_seq    (cpl_lookup_seq)
  );

  assign wr_ing_req = p_data_we;
  assign wr_egr_req = cpl_data_we;

  // Count the link downs of the requester side
  // The non-posted entries carry the count of their admission, and the read half discards those
  // of an earlier count, so a request taken before a down never leaves, however late its entry
  // arrives or the down is seen. Like the published counts, the count is cleared by the hold
  // handshake and stands still while the half is held, and a down lasts far longer than the
  // crossing, so the Gray code changes one bit at a time.
  assign down_step = wr_run && wr_link_down && !wr_link_down_q;
  assign down_gen_next = down_gen_q + GEN_W'(down_step);

  always_ff @(posedge wr_clk) begin
    if (wr_clear) begin
      wr_link_down_q <= 1'b1;
      down_gen_q <= '0;
      down_gray_q <= '0;
    end else if (wr_run) begin
      wr_link_down_q <= wr_link_down;
      down_gen_q <= down_gen_next;
      down_gray_q <= down_gen_next ^ (down_gen_next >> 1);
    end
  end

  bn_ord_gray_sync #(
      .WIDTH(GEN_W)
  ) u_down_pub_sync (
      .clk  (rd_clk),
      .rst  (rd_rst),
      .gray (down_gray_q),
      .count(down_gen_rd)
  );

  assign wr_down_gen = down_gen_q;
  assign rd_down_gen = down_gen_rd;

  // Published counts toward the read half
  logic [PH_CW-1:0] p_pub_gray;
  logic [SEQ_W-1:0] p_fwd_pub_gray;
  logic [NP_CW-1:0] np_pub_gray;
  logic [CH_CW-1:0] cpl_pub_gray;

  bn_ord_gray #(
      .WIDTH(PH_CW),
      .ADD_W(1)
  ) u_p_pub (
      .clk  (wr_clk),
      .run  (wr_run),
      .clear(wr_clear),
      .add  (p_publish),
      .gray (p_pub_gray)
  );

  bn_ord_gray #(
      .WIDTH(SEQ_W),
      .ADD_W(1)
  ) u_p_fwd_pub (
      .clk  (wr_clk),
      .run  (wr_run),
      .clear(wr_clear),
      .add  (p_fwd_publish),
      .gray (p_fwd_pub_gray)
  );

  bn_ord_gray #(
      .WIDTH(NP_CW),
      .ADD_W(1)
  ) u_np_pub (
      .clk  (wr_clk),
      .run  (wr_run),
      .clear(wr_clear),
      .add  (np_publish),
      .gray (np_pub_gray)
  );

  bn_ord_gray #(
      .WIDTH(CH_CW),
      .ADD_W(1)
  ) u_cpl_pub (
      .clk  (wr_clk),
      .run  (wr_run),
      .clear(wr_clear),
      .add  (cpl_publish),
      .gray (cpl_pub_gray)
  );

  bn_ord_gray_sync #(
      .WIDTH(PH_CW)
  ) u_p_pub_sync (
      .clk  (rd_clk),
      .rst  (rd_rst),
      .gray (p_pub_gray),
      .count(p_published_rd)
  );

  bn_ord_gray_sync #(
      .WIDTH(SEQ_W)
  ) u_p_fwd_pub_sync (
      .clk  (rd_clk),
      .rst  (rd_rst),
      .gray (p_fwd_pub_gray),
      .count(p_fwd_published_rd)
  );

  bn_ord_gray_sync #(
      .WIDTH(NP_CW)
  ) u_np_pub_sync (
      .clk  (rd_clk),
      .rst  (rd_rst),
      .gray (np_pub_gray),
      .count(np_published_rd)
  );

  bn_ord_gray_sync #(
      .WIDTH(CH_CW)
  ) u_cpl_pub_sync (
      .clk  (rd_clk),
      .rst  (rd_rst),
      .gray (cpl_pub_gray),
      .count(cpl_published_rd)
  );

  // Released counts and the sent count toward the write half
  logic [PH_CW-1:0] p_hdr_rel_gray;
  logic [PD_CW-1:0] p_beat_rel_gray;
  logic [NP_CW-1:0] np_rel_gray;
  logic [NP_CW-1:0] np_slot_rel_gray;
  logic [CH_CW-1:0] cpl_hdr_rel_gray;
  logic [CD_CW-1:0] cpl_beat_rel_gray;
  logic [SEQ_W-1:0] sent_gray;

  bn_ord_gray #(
      .WIDTH(PH_CW),
      .ADD_W(2)
  ) u_p_hdr_rel (
      .clk  (rd_clk),
      .run  (rd_run),
      .clear(rd_clear),
      .add  (p_hdr_release),
      .gray (p_hdr_rel_gray)
  );

  bn_ord_gray #(
      .WIDTH(PD_CW),
      .ADD_W(BEAT_CNT_W)
  ) u_p_beat_rel (
      .clk  (rd_clk),
      .run  (rd_run),
      .clear(rd_clear),
      .add  (p_beat_release),
      .gray (p_beat_rel_gray)
  );

  bn_ord_gray #(
      .WIDTH(NP_CW),
      .ADD_W(1)
  ) u_np_rel (
      .clk  (rd_clk),
      .run  (rd_run),
      .clear(rd_clear),
      .add  (np_retire),
      .gray (np_rel_gray)
  );

  // Slots free for admission, which lag the retired count while refusals hold theirs
  bn_ord_gray #(
      .WIDTH(NP_CW),
      .ADD_W(NP_CW)
  ) u_np_slot_rel (
      .clk  (rd_clk),
      .run  (rd_run),
      .clear(rd_clear),
      .add  (np_slot_free),
      .gray (np_slot_rel_gray)
  );

  bn_ord_gray #(
      .WIDTH(CH_CW),
      .ADD_W(1)
  ) u_cpl_hdr_rel (
      .clk  (rd_clk),
      .run  (rd_run),
      .clear(rd_clear),
      .add  (cpl_hdr_release),
      .gray (cpl_hdr_rel_gray)
  );

  bn_ord_gray #(
      .WIDTH(CD_CW),
      .ADD_W(BEAT_CNT_W)
  ) u_cpl_beat_rel (
      .clk  (rd_clk),
      .run  (rd_run),
      .clear(rd_clear),
      .add  (cpl_beat_release),
      .gray (cpl_beat_rel_gray)
  );

  bn_ord_gray #(
      .WIDTH(SEQ_W),
      .ADD_W(1)
  ) u_sent (
      .clk  (rd_clk),
      .run  (rd_run),
      .clear(rd_clear),
      .add  (sent_step),
      .gray (sent_gray)
  );

  bn_ord_gray_sync #(
      .WIDTH(PH_CW)
  ) u_p_hdr_rel_sync (
      .clk  (wr_clk),
      .rst  (wr_rst),
      .gray (p_hdr_rel_gray),
      .count(p_hdr_released_wr)
  );

  bn_ord_gray_sync #(
      .WIDTH(PD_CW)
  ) u_p_beat_rel_sync (
      .clk  (wr_clk),
      .rst  (wr_rst),
      .gray (p_beat_rel_gray),
      .count(p_beat_released_wr)
  );

  bn_ord_gray_sync #(
      .WIDTH(NP_CW)
  ) u_np_rel_sync (
      .clk  (wr_clk),
      .rst  (wr_rst),
      .gray (np_rel_gray),
      .count(np_released_wr)
  );

  bn_ord_gray_sync #(
      .WIDTH(NP_CW)
  ) u_np_slot_rel_sync (
      .clk  (wr_clk),
      .rst  (wr_rst),
      .gray (np_slot_rel_gray),
      .count(np_slot_released_wr)
  );

  bn_ord_gray_sync #(
      .WIDTH(CH_CW)
  ) u_cpl_hdr_rel_sync (
      .clk  (wr_clk),
      .rst  (wr_rst),
      .gray (cpl_hdr_rel_gray),
      .count(cpl_hdr_released_wr)
  );

  bn_ord_gray_sync #(
      .WIDTH(CD_CW)
  ) u_cpl_beat_rel_sync (
      .clk  (wr_clk),
      .rst  (wr_rst),
      .gray (cpl_beat_rel_gray),
      .count(cpl_beat_released_wr)
  );

  bn_ord_gray_sync #(
      .WIDTH(SEQ_W)
  ) u_sent_sync (
      .clk  (wr_clk),
      .rst  (wr_rst),
      .gray (sent_gray),
      .count(sent_wr)
  );

  // Queue storage
  bn_rf_2c #(
      .DEPTH(P_HDR_DEPTH),
      .WIDTH(P_ENTRY_W)
  ) u_p_hdr_array (
      .wclk (wr_clk),
      .we   (p_hdr_we),
      .waddr(p_hdr_waddr),
      .wdata(p_hdr_wdata),
      .rclk (rd_clk),
      .re   (p_hdr_re),
      .raddr(p_hdr_raddr),
      .rdata(p_hdr_rdata)
  );

  bn_rf_2c #(
      .DEPTH(P_DATA_BEATS),
      .WIDTH(DATA_W),
      .MACRO(1'b1)
  ) u_p_data_array (
      .wclk (wr_clk_ing),
      .we   (p_data_we),
      .waddr(p_data_waddr),
      .wdata(ing.beat_data),
      .rclk (rd_clk_egr),
      .re   (p_data_re),
      .raddr(p_data_raddr),
      .rdata(p_out.data)
  );

  bn_rf_2c #(
      .DEPTH(NP_DEPTH),
      .WIDTH(NP_ENTRY_W)
  ) u_np_hdr_array (
      .wclk (wr_clk),
      .we   (np_we),
      .waddr(np_waddr),
      .wdata(np_hdr_wdata),
      .rclk (rd_clk),
      .re   (np_hdr_re),
      .raddr(np_hdr_raddr),
      .rdata(np_hdr_rdata)
  );

  bn_rf_2c #(
      .DEPTH(NP_DEPTH),
      .WIDTH(ORDER_W)
  ) u_np_order_array (
      .wclk (wr_clk),
      .we   (np_we),
      .waddr(np_waddr),
      .wdata(np_order_wdata),
      .rclk (rd_clk),
      .re   (np_order_re),
      .raddr(np_order_raddr),
      .rdata(np_order_rdata)
  );

  bn_rf_2c #(
      .DEPTH(CPL_HDR_DEPTH),
      .WIDTH(CPL_ENTRY_W)
  ) u_cpl_hdr_array (
      .wclk (wr_clk),
      .we   (cpl_hdr_we),
      .waddr(cpl_hdr_waddr),
      .wdata(cpl_hdr_wdata),
      .rclk (rd_clk),
      .re   (cpl_hdr_re),
      .raddr(cpl_hdr_raddr),
      .rdata(cpl_hdr_rdata)
  );

  bn_rf_2c #(
      .DEPTH(CPL_HDR_DEPTH),
      .WIDTH(ORDER_W)
  ) u_cpl_order_array (
      .wclk (wr_clk),
      .we   (cpl_order_we),
      .waddr(cpl_order_waddr),
      .wdata(cpl_order_wdata),
      .rclk (rd_clk),
      .re   (cpl_order_re),
      .raddr(cpl_order_raddr),
      .rdata(cpl_order_rdata)
  );

  bn_rf_2c #(
      .DEPTH(CPL_DATA_BEATS),
      .WIDTH(DATA_W),
      .MACRO(1'b1)
  ) u_cpl_data_array (
      .wclk (wr_clk_egr),
      .we   (cpl_data_we),
      .waddr(cpl_data_waddr),
      .wdata(cpl_data_sel_regs ? cpl_regs.data : cpl_npt.data),
      .rclk (rd_clk_egr),
      .re   (cpl_data_re),
      .raddr(cpl_data_raddr),
      .rdata(cpl_out.data)
  );

  // Egress credits
  bn_credit u_credit (
      .clk       (rd_clk),
      .rst       (rd_rst),
      .link_down (rd_contain),
      .limit     (rd_cred),
      .take      (egr.take),
      .take_class(egr.take_class),
      .take_data (egr.take_data),
      .ph_avail  (egr.ph_avail),
      .pd_avail  (egr.pd_avail),
      .nph_avail (egr.nph_avail),
      .cplh_avail(egr.cplh_avail),
      .cpld_avail(egr.cpld_avail)
  );

  // Posted egress
  bn_ord_rd_p #(
      .DATA_W      (DATA_W),
      .P_HDR_DEPTH (P_HDR_DEPTH),
      .P_DATA_BEATS(P_DATA_BEATS),
      .SEQ_W       (SEQ_W)
  ) u_rd_p (
      .clk          (rd_clk),
      .rst          (rd_half_rst),
      .stopping     (rd_stopping),
      .published    (p_published_rd),
      .fwd_published(p_fwd_published_rd),
      .hdr_re       (p_hdr_re),
      .hdr_raddr    (p_hdr_raddr),
      .hdr_rdata    (p_hdr_rdata),
      .data_re      (p_data_re),
      .data_raddr   (p_data_raddr),
      .out_valid    (p_out.valid),
      .out_ready    (p_out.ready),
      .out_hdr      (p_out.hdr),
      .out_meta     (p_out.meta),
      .out_sop      (p_out.sop),
      .out_eop      (p_out.eop),
      .out_dw_count (p_out.dw_count),
      .ph_avail     (egr.ph_avail),
      .pd_avail     (egr.pd_avail),
      .contain      (rd_contain),
      .bus_master_en(rd_cfg.bus_master_en),
      .p_sent       (egr.p_sent),
      .hdr_release  (p_hdr_release),
      .beat_release (p_beat_release),
      .sent_step    (sent_step),
      .sent_next    (sent_next),
      .drop         (rd_drop),
      .idle         (p_idle),
      .busy         (p_busy)
  );

  // Non-posted egress
  bn_ord_clr #(
      .DEPTH(NP_DEPTH),
      .SEQ_W(SEQ_W)
  ) u_np_clr (
      .clk         (rd_clk),
      .rst         (rd_half_rst),
      .published   (np_published_rd),
      .order_re    (np_order_re),
      .order_raddr (np_order_raddr),
      .order_rdata (np_order_rdata),
      .sent_step   (sent_step),
      .sent_next   (sent_next),
      .arrived     (np_arrived),
      .retire      (np_retire),
      .head_idx    (np_head_idx),
      .head_cleared(np_head_cleared)
  );

  bn_ord_rd_np #(
      .NP_DEPTH(NP_DEPTH),
      .GEN_W   (GEN_W)
  ) u_rd_np (
      .clk           (rd_clk),
      .rst           (rd_half_rst),
      .side_rst      (rd_rst),
      .stopping      (rd_stopping),
      .published     (np_published_rd),
      .arrived       (np_arrived),
      .hdr_re        (np_hdr_re),
      .hdr_raddr     (np_hdr_raddr),
      .hdr_rdata     (np_hdr_rdata),
      .head_idx      (np_head_idx),
      .head_cleared  (np_head_cleared),
      .retire        (np_retire),
      .slot_free     (np_slot_free),
      .alloc_valid   (alloc.valid),
      .alloc_ready   (alloc.ready),
      .alloc_refuse  (alloc.refuse),
      .alloc_hdr     (alloc.hdr),
      .alloc_tag     (alloc.tag),
      .refuse_done   (alloc.refuse_done),
      .slot_avail    (int_rd_slot.avail),
      .slot_take     (int_rd_slot.take),
      .tag_live      (alloc.tag_live),
      .cancel        (alloc.cancel),
      .cancel_tag    (alloc.cancel_tag),
      .int_drop      (egr.np_int_drop),
      .out_valid     (np_out.valid),
      .out_ready     (np_out.ready),
      .out_hdr       (np_out.hdr),
      .out_meta      (np_out.meta),
      .nph_avail     (egr.nph_avail),
      .contain       (rd_contain),
      .bus_master_en (rd_cfg.bus_master_en),
      .requester_down(rd_requester_down),
      .down_gen      (down_gen_rd),
      .idle          (np_idle),
      .busy          (np_busy)
  );

  assign np_out.data = '0;
  assign np_out.sop = 1'b1;
  assign np_out.eop = 1'b1;
  assign np_out.dw_count = '0;

  // Completion egress
  bn_ord_clr #(
      .DEPTH(CPL_HDR_DEPTH),
      .SEQ_W(SEQ_W)
  ) u_cpl_clr (
      .clk         (rd_clk),
      .rst         (rd_half_rst),
      .published   (cpl_published_rd),
      .order_re    (cpl_order_re),
      .order_raddr (cpl_order_raddr),
      .order_rdata (cpl_order_rdata),
      .sent_step   (sent_step),
      .sent_next   (sent_next),
      .arrived     (cpl_arrived),
      .retire      (cpl_retire),
      .head_idx    (cpl_head_idx),
      .head_cleared(cpl_head_cleared)
  );

  bn_ord_rd_cpl #(
      .DATA_W        (DATA_W),
      .CPL_HDR_DEPTH (CPL_HDR_DEPTH),
      .CPL_DATA_BEATS(CPL_DATA_BEATS)
  ) u_rd_cpl (
      .clk          (rd_clk),
      .rst          (rd_half_rst),
      .stopping     (rd_stopping),
      .published    (cpl_published_rd),
      .arrived      (cpl_arrived),
      .hdr_re       (cpl_hdr_re),
      .hdr_raddr    (cpl_hdr_raddr),
      .hdr_rdata    (cpl_hdr_rdata),
      .data_re      (cpl_data_re),
      .data_raddr   (cpl_data_raddr),
      .head_idx     (cpl_head_idx),
      .head_cleared (cpl_head_cleared),
      .retire       (cpl_retire),
      .out_valid    (cpl_out.valid),
      .out_ready    (cpl_out.ready),
      .out_hdr      (cpl_out.hdr),
      .out_meta     (cpl_out.meta),
      .out_sop      (cpl_out.sop),
      .out_eop      (cpl_out.eop),
      .out_dw_count (cpl_out.dw_count),
      .cplh_avail   (egr.cplh_avail),
      .cpld_avail   (egr.cpld_avail),
      .contain      (rd_contain),
      .requester_gen(rd_cpl_gen),
      .hdr_release  (cpl_hdr_release),
      .beat_release (cpl_beat_release),
      .idle         (cpl_idle),
      .busy         (cpl_busy)
  );

  assign rd_egr_req  = p_data_re || cpl_data_re;
  assign rd_boundary = p_idle && np_idle && cpl_idle;

  // Queued toward the read side in either half
  always_ff @(posedge wr_clk) begin
    if (wr_rst) begin
      wr_busy_q <= 1'b0;
    end else begin
      wr_busy_q <= wr_pnp_busy || wr_cpl_busy;
    end
  end

  bn_sync #(
      .WIDTH(1)
  ) u_busy_sync (
      .clk (rd_clk),
      .rst (rd_rst),
      .din (wr_busy_q),
      .dout(wr_busy_rd)
  );

  // Count the read half only while it runs, because a held half has lost its queues and its
  // published counts can be stale until the write half's own handshake clears them. Ignore the
  // write half while its reset is caught, because its flops are not reset until its clock runs.
  assign rd_queued = (rd_run && (p_busy || np_busy || cpl_busy)) || (wr_busy_rd && !rd_peer_rst);

  // Reads of the write side's hosts that the read half holds, until a tag grant, a peer slot or
  // a refusal takes them on
  assign rd_np_owed = rd_run && np_busy;

endmodule

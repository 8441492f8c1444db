// Bernina-NTB top level

module bn_top
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned NUM_TAGS = 64,
    parameter int unsigned NUM_SEGS = 32,
    parameter int unsigned NUM_RIDS = 32,
    parameter int unsigned CBUF_BYTES = 32768,
    parameter int unsigned P_HDR_DEPTH = 8,
    parameter int unsigned P_DATA_BEATS = MAX_PAYLOAD_BYTES * 8 / DATA_W + 8,
    parameter int unsigned NP_DEPTH = 8,
    parameter int unsigned CPL_HDR_DEPTH = 8,
    parameter int unsigned CPL_DATA_BEATS = MAX_PAYLOAD_BYTES * 8 / DATA_W + 8,
    parameter logic [23:0] CPL_TIMEOUT_RESET = CPL_TIMEOUT_RESET_DEFAULT,
    localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1)
) (
    // Side A clock and reset
    input logic a_clk,
    input logic a_rst_n,

    // Side A receive stream
    input  logic [   HDR_W-1:0] a_rx_hdr,
    input  logic [  DATA_W-1:0] a_rx_data,
    input  logic                a_rx_sop,
    input  logic                a_rx_eop,
    input  logic [DW_CNT_W-1:0] a_rx_dw_count,
    input  logic [         2:0] a_rx_bar,
    input  logic                a_rx_p_valid,
    output logic                a_rx_p_ready,
    input  logic                a_rx_np_valid,
    output logic                a_rx_np_ready,
    input  logic                a_rx_cpl_valid,
    output logic                a_rx_cpl_ready,

    // Side A transmit stream
    output logic [   HDR_W-1:0] a_tx_hdr,
    output logic [  DATA_W-1:0] a_tx_data,
    output logic                a_tx_sop,
    output logic                a_tx_eop,
    output logic [DW_CNT_W-1:0] a_tx_dw_count,
    output logic                a_tx_p_valid,
    input  logic                a_tx_p_ready,
    output logic                a_tx_np_valid,
    input  logic                a_tx_np_ready,
    output logic                a_tx_cpl_valid,
    input  logic                a_tx_cpl_ready,

    // Side A transmit credit limits
    input logic [ CRED_HDR_W-1:0] a_cred_ph_limit,
    input logic [CRED_DATA_W-1:0] a_cred_pd_limit,
    input logic [ CRED_HDR_W-1:0] a_cred_nph_limit,
    input logic [CRED_DATA_W-1:0] a_cred_npd_limit,
    input logic [ CRED_HDR_W-1:0] a_cred_cplh_limit,
    input logic [CRED_DATA_W-1:0] a_cred_cpld_limit,
    input logic                   a_cred_ph_inf,
    input logic                   a_cred_pd_inf,
    input logic                   a_cred_nph_inf,
    input logic                   a_cred_npd_inf,
    input logic                   a_cred_cplh_inf,
    input logic                   a_cred_cpld_inf,

    // Side A sideband
    input  logic [           1:0] a_link_state,
    output logic                  a_l1_permit,
    output logic                  a_wake,
    output logic                  a_msix_valid,
    output logic [MSIX_VEC_W-1:0] a_msix_vector,
    input  logic                  a_msix_ready,
    output logic                  a_err_valid,
    output logic [           2:0] a_err_type,
    output logic [     HDR_W-1:0] a_err_hdr,
    input  logic                  a_err_ready,
    input  logic [          15:0] a_func_id,
    input  logic                  a_bus_master_en,
    input  logic [           2:0] a_max_payload,
    input  logic [           2:0] a_max_read_req,
    input  logic                  a_ro_en,
    input  logic                  a_ido_en,
    input  logic                  a_tag10_en,

    // Side B clock and reset
    input logic b_clk,
    input logic b_rst_n,

    // Side B receive stream
    input  logic [   HDR_W-1:0] b_rx_hdr,
    input  logic [  DATA_W-1:0] b_rx_data,
    input  logic                b_rx_sop,
    input  logic                b_rx_eop,
    input  logic [DW_CNT_W-1:0] b_rx_dw_count,
    input  logic [         2:0] b_rx_bar,
    input  logic                b_rx_p_valid,
    output logic                b_rx_p_ready,
    input  logic                b_rx_np_valid,
    output logic                b_rx_np_ready,
    input  logic                b_rx_cpl_valid,
    output logic                b_rx_cpl_ready,

    // Side B transmit stream
    output logic [   HDR_W-1:0] b_tx_hdr,
    output logic [  DATA_W-1:0] b_tx_data,
    output logic                b_tx_sop,
    output logic                b_tx_eop,
    output logic [DW_CNT_W-1:0] b_tx_dw_count,
    output logic                b_tx_p_valid,
    input  logic                b_tx_p_ready,
    output logic                b_tx_np_valid,
    input  logic                b_tx_np_ready,
    output logic                b_tx_cpl_valid,
    input  logic                b_tx_cpl_ready,

    // Side B transmit credit limits
    input logic [ CRED_HDR_W-1:0] b_cred_ph_limit,
    input logic [CRED_DATA_W-1:0] b_cred_pd_limit,
    input logic [ CRED_HDR_W-1:0] b_cred_nph_limit,
    input logic [CRED_DATA_W-1:0] b_cred_npd_limit,
    input logic [ CRED_HDR_W-1:0] b_cred_cplh_limit,
    input logic [CRED_DATA_W-1:0] b_cred_cpld_limit,
    input logic                   b_cred_ph_inf,
    input logic                   b_cred_pd_inf,
    input logic                   b_cred_nph_inf,
    input logic                   b_cred_npd_inf,
    input logic                   b_cred_cplh_inf,
    input logic                   b_cred_cpld_inf,

    // Side B sideband
    input  logic [           1:0] b_link_state,
    output logic                  b_l1_permit,
    output logic                  b_wake,
    output logic                  b_msix_valid,
    output logic [MSIX_VEC_W-1:0] b_msix_vector,
    input  logic                  b_msix_ready,
    output logic                  b_err_valid,
    output logic [           2:0] b_err_type,
    output logic [     HDR_W-1:0] b_err_hdr,
    input  logic                  b_err_ready,
    input  logic [          15:0] b_func_id,
    input  logic                  b_bus_master_en,
    input  logic [           2:0] b_max_payload,
    input  logic [           2:0] b_max_read_req,
    input  logic                  b_ro_en,
    input  logic                  b_ido_en,
    input  logic                  b_tag10_en
);

  localparam int unsigned NUM_ING_REQ = 3;
  localparam int unsigned NUM_EGR_REQ = 5;

  // Resets
  logic a_rst;
  logic b_rst;

  bn_rst_sync u_rst_sync_a (
      .clk        (a_clk),
      .rst_n_async(a_rst_n),
      .rst        (a_rst)
  );

  bn_rst_sync u_rst_sync_b (
      .clk        (b_clk),
      .rst_n_async(b_rst_n),
      .rst        (b_rst)
  );

  // Flat ports into structs
  bn_ctrl_cfg_t a_cfg;
  bn_ctrl_cfg_t b_cfg;
  bn_cred_limit_t a_cred;
  bn_cred_limit_t b_cred;
  bn_link_e a_link;
  bn_link_e b_link;

  assign a_cfg = '{
          func_id: a_func_id,
          bus_master_en: a_bus_master_en,
          max_payload: a_max_payload,
          max_read_req: a_max_read_req,
          ro_en: a_ro_en,
          ido_en: a_ido_en,
          tag10_en: a_tag10_en
      };

  assign b_cfg = '{
          func_id: b_func_id,
          bus_master_en: b_bus_master_en,
          max_payload: b_max_payload,
          max_read_req: b_max_read_req,
          ro_en: b_ro_en,
          ido_en: b_ido_en,
          tag10_en: b_tag10_en
      };

  assign a_cred = '{
          ph_limit: a_cred_ph_limit,
          pd_limit: a_cred_pd_limit,
          nph_limit: a_cred_nph_limit,
          npd_limit: a_cred_npd_limit,
          cplh_limit: a_cred_cplh_limit,
          cpld_limit: a_cred_cpld_limit,
          ph_inf: a_cred_ph_inf,
          pd_inf: a_cred_pd_inf,
          nph_inf: a_cred_nph_inf,
          npd_inf: a_cred_npd_inf,
          cplh_inf: a_cred_cplh_inf,
          cpld_inf: a_cred_cpld_inf
      };

  assign b_cred = '{
          ph_limit: b_cred_ph_limit,
          pd_limit: b_cred_pd_limit,
          nph_limit: b_cred_nph_limit,
          npd_limit: b_cred_npd_limit,
          cplh_limit: b_cred_cplh_limit,
          cpld_limit: b_cred_cpld_limit,
          ph_inf: b_cred_ph_inf,
          pd_inf: b_cred_pd_inf,
          nph_inf: b_cred_nph_inf,
          npd_inf: b_cred_npd_inf,
          cplh_inf: b_cred_cplh_inf,
          cpld_inf: b_cred_cpld_inf
      };

  assign a_link = bn_link_e'(a_link_state);
  assign b_link = bn_link_e'(b_link_state);

  // Controller streams
  bn_tlp_if #(.DATA_W(DATA_W)) a_rx_port ();
  bn_tlp_if #(.DATA_W(DATA_W)) b_rx_port ();
  bn_tlp_if #(.DATA_W(DATA_W)) a_tx_port ();
  bn_tlp_if #(.DATA_W(DATA_W)) b_tx_port ();

  assign a_rx_port.hdr = a_rx_hdr;
  assign a_rx_port.data = a_rx_data;
  assign a_rx_port.sop = a_rx_sop;
  assign a_rx_port.eop = a_rx_eop;
  assign a_rx_port.dw_count = a_rx_dw_count;
  assign a_rx_port.bar = bn_bar_e'(a_rx_bar);
  assign a_rx_port.p_valid = a_rx_p_valid;
  assign a_rx_port.np_valid = a_rx_np_valid;
  assign a_rx_port.cpl_valid = a_rx_cpl_valid;
  assign a_rx_p_ready = a_rx_port.p_ready;
  assign a_rx_np_ready = a_rx_port.np_ready;
  assign a_rx_cpl_ready = a_rx_port.cpl_ready;

  assign b_rx_port.hdr = b_rx_hdr;
  assign b_rx_port.data = b_rx_data;
  assign b_rx_port.sop = b_rx_sop;
  assign b_rx_port.eop = b_rx_eop;
  assign b_rx_port.dw_count = b_rx_dw_count;
  assign b_rx_port.bar = bn_bar_e'(b_rx_bar);
  assign b_rx_port.p_valid = b_rx_p_valid;
  assign b_rx_port.np_valid = b_rx_np_valid;
  assign b_rx_port.cpl_valid = b_rx_cpl_valid;
  assign b_rx_p_ready = b_rx_port.p_ready;
  assign b_rx_np_ready = b_rx_port.np_ready;
  assign b_rx_cpl_ready = b_rx_port.cpl_ready;

  assign a_tx_hdr = a_tx_port.hdr;
  assign a_tx_data = a_tx_port.data;
  assign a_tx_sop = a_tx_port.sop;
  assign a_tx_eop = a_tx_port.eop;
  assign a_tx_dw_count = a_tx_port.dw_count;
  assign a_tx_p_valid = a_tx_port.p_valid;
  assign a_tx_np_valid = a_tx_port.np_valid;
  assign a_tx_cpl_valid = a_tx_port.cpl_valid;
  assign a_tx_port.p_ready = a_tx_p_ready;
  assign a_tx_port.np_ready = a_tx_np_ready;
  assign a_tx_port.cpl_ready = a_tx_cpl_ready;

  assign b_tx_hdr = b_tx_port.hdr;
  assign b_tx_data = b_tx_port.data;
  assign b_tx_sop = b_tx_port.sop;
  assign b_tx_eop = b_tx_port.eop;
  assign b_tx_dw_count = b_tx_port.dw_count;
  assign b_tx_p_valid = b_tx_port.p_valid;
  assign b_tx_np_valid = b_tx_port.np_valid;
  assign b_tx_cpl_valid = b_tx_port.cpl_valid;
  assign b_tx_port.p_ready = b_tx_p_ready;
  assign b_tx_port.np_ready = b_tx_np_ready;
  assign b_tx_port.cpl_ready = b_tx_cpl_ready;

  // Unit connections of side A
  bn_cfg_if #(
      .NUM_SEGS(NUM_SEGS),
      .NUM_RIDS(NUM_RIDS)
  ) a_regs_cfg ();
  bn_hdr_if a_rx_hdr_bus ();
  bn_hdr_if a_xlat_hdr_bus ();
  bn_hdr_if a_int_op ();
  bn_slot_if a_gen_slot ();
  bn_slot_if a_int_rd_slot ();
  bn_beat_if #(.DATA_W(DATA_W)) a_cpl_in ();
  bn_beat_if #(.DATA_W(DATA_W)) a_reg_rsp ();

  // Unit connections of side B
  bn_cfg_if #(
      .NUM_SEGS(NUM_SEGS),
      .NUM_RIDS(NUM_RIDS)
  ) b_regs_cfg ();
  bn_hdr_if b_rx_hdr_bus ();
  bn_hdr_if b_xlat_hdr_bus ();
  bn_hdr_if b_int_op ();
  bn_slot_if b_gen_slot ();
  bn_slot_if b_int_rd_slot ();
  bn_beat_if #(.DATA_W(DATA_W)) b_cpl_in ();
  bn_beat_if #(.DATA_W(DATA_W)) b_reg_rsp ();

  // Direction A to B
  bn_ingress_if #(.DATA_W(DATA_W)) ab_ingress ();
  bn_beat_if #(.DATA_W(DATA_W)) ab_cpl_from_npt ();
  bn_beat_if #(.DATA_W(DATA_W)) ab_cpl_from_regs ();
  bn_beat_if #(.DATA_W(DATA_W)) ab_p_out ();
  bn_beat_if #(.DATA_W(DATA_W)) ab_np_out ();
  bn_beat_if #(.DATA_W(DATA_W)) ab_cpl_out ();
  bn_egress_if ab_egress ();
  bn_npt_alloc_if ab_alloc ();

  // Direction B to A
  bn_ingress_if #(.DATA_W(DATA_W)) ba_ingress ();
  bn_beat_if #(.DATA_W(DATA_W)) ba_cpl_from_npt ();
  bn_beat_if #(.DATA_W(DATA_W)) ba_cpl_from_regs ();
  bn_beat_if #(.DATA_W(DATA_W)) ba_p_out ();
  bn_beat_if #(.DATA_W(DATA_W)) ba_np_out ();
  bn_beat_if #(.DATA_W(DATA_W)) ba_cpl_out ();
  bn_egress_if ba_egress ();
  bn_npt_alloc_if ba_alloc ();

  // Gated clocks and their requests
  logic a_clk_ing;
  logic a_clk_egr;
  logic b_clk_ing;
  logic b_clk_egr;
  logic a_ing_en;
  logic a_egr_en;
  logic b_ing_en;
  logic b_egr_en;
  logic a_rx_ing_req;
  logic b_rx_ing_req;
  logic ab_wr_ing_req;
  logic ba_wr_ing_req;
  logic ab_wr_egr_req;
  logic ba_wr_egr_req;
  logic ab_rd_egr_req;
  logic ba_rd_egr_req;
  logic ab_npt_ing_req;
  logic ba_npt_ing_req;
  logic ab_npt_egr_req;
  logic ba_npt_egr_req;
  logic a_tx_egr_req;
  logic b_tx_egr_req;
  logic a_regs_egr_req;
  logic b_regs_egr_req;

  // Containment, status and events
  logic a_contain;
  logic b_contain;
  logic ab_rd_queued;
  logic ba_rd_queued;
  logic ab_rd_drop;
  logic ba_rd_drop;
  logic ab_npt_quarantine;
  logic ba_npt_quarantine;
  logic ab_npt_tags_busy;
  logic ba_npt_tags_busy;
  logic ab_npt_cpl_held;
  logic ba_npt_cpl_held;
  logic ab_wr_np_claimed;
  logic ba_wr_np_claimed;
  logic ab_rd_np_owed;
  logic ba_rd_np_owed;
  logic a_reads_owed;
  logic b_reads_owed;
  logic a_tx_gen_pending;
  logic a_tx_held;
  logic b_tx_gen_pending;
  logic b_tx_held;
  logic a_tx_p_lost;
  logic b_tx_p_lost;
  logic a_msix_pending;
  logic b_msix_pending;
  bn_err_evt_t ab_npt_err;
  bn_err_evt_t ba_npt_err;
  bn_pm_busy_t a_pm_busy;
  bn_pm_busy_t b_pm_busy;

  // Cross-domain status
  logic a_link_down_q;
  logic b_link_down_q;
  logic a_link_down_in_b;
  logic b_link_down_in_a;
  logic a_down_in_b;
  logic b_down_in_a;
  logic a_rst_in_b;
  logic b_rst_in_a;
  logic [DOWN_GEN_W-1:0] a_down_gen;
  logic [DOWN_GEN_W-1:0] b_down_gen;
  logic [DOWN_GEN_W-1:0] a_down_gen_in_b;
  logic [DOWN_GEN_W-1:0] b_down_gen_in_a;
  logic a_peer_read;
  logic b_peer_read;
  logic a_rst_held_in_b;
  logic b_rst_held_in_a;
  logic ab_quarantine_sync;
  logic ba_quarantine_sync;
  logic ab_quarantine_in_a;
  logic ba_quarantine_in_b;
  logic [6:0] a_peer_cfg_raw;
  logic [6:0] b_peer_cfg_raw;
  logic [6:0] a_peer_cfg_sync;
  logic [6:0] b_peer_cfg_sync;
  bn_ctrl_cfg_t a_peer_cfg;
  bn_ctrl_cfg_t b_peer_cfg;

  // Register the link state before it crosses
  always_ff @(posedge a_clk) begin
    if (a_rst) begin
      a_link_down_q <= 1'b1;
    end else begin
      a_link_down_q <= (a_link == LINK_DOWN);
    end
  end

  always_ff @(posedge b_clk) begin
    if (b_rst) begin
      b_link_down_q <= 1'b1;
    end else begin
      b_link_down_q <= (b_link == LINK_DOWN);
    end
  end

  bn_sync u_sync_to_a (
      .clk (a_clk),
      .rst (a_rst),
      .din (ab_npt_quarantine),
      .dout(ab_quarantine_sync)
  );

  bn_sync u_sync_to_b (
      .clk (b_clk),
      .rst (b_rst),
      .din (ba_npt_quarantine),
      .dout(ba_quarantine_sync)
  );

  // Catch each side's link down in the other clock
  // A down that starts and ends while the other clock is stopped still shows there when that
  // clock returns, so its units orphan, purge and discard as for any down.
  bn_catch u_catch_down_to_a (
      .clk      (a_clk),
      .rst      (a_rst),
      .peer_in  (b_link_down_q),
      .peer_seen(b_link_down_in_a),
      .peer_held()
  );

  bn_catch u_catch_down_to_b (
      .clk      (b_clk),
      .rst      (b_rst),
      .peer_in  (a_link_down_q),
      .peer_seen(a_link_down_in_b),
      .peer_held()
  );

  // Catch each side's reset in the other clock. A reset that starts and ends while
  // the other clock is stopped still shows there when it returns, so reads of the
  // reset side's hosts are orphaned. The chain itself goes back to the reset side's
  // crossing halves, which wait for it to clear before they trust the other halves.
  bn_catch u_catch_rst_to_a (
      .clk      (a_clk),
      .rst      (a_rst),
      .peer_in  (b_rst),
      .peer_seen(b_rst_in_a),
      .peer_held(b_rst_held_in_a)
  );

  bn_catch u_catch_rst_to_b (
      .clk      (b_clk),
      .rst      (b_rst),
      .peer_in  (a_rst),
      .peer_seen(a_rst_in_b),
      .peer_held(a_rst_held_in_b)
  );

  // Treat a side as down while its link is down or its logic is in reset. The reset and the
  // link state cross as separate registers and are combined here, because an OR ahead of a
  // synchronizer could be sampled mid-glitch.
  assign a_down_in_b = a_rst_in_b || a_link_down_in_b;
  assign b_down_in_a = b_rst_in_a || b_link_down_in_a;

  // Note each peer register read that a register file takes
  assign a_peer_read = a_int_op.valid && (a_int_op.meta.cls == CLS_NP);
  assign b_peer_read = b_int_op.valid && (b_int_op.meta.cls == CLS_NP);

  // Force the other side's status to its reset values while its reset is caught. Its flops hold
  // no reset state until its clock has run. The mask and the status are both flops of this clock,
  // so the terms change only at its edges.
  assign ab_quarantine_in_a = ab_quarantine_sync || b_rst_in_a;
  assign ba_quarantine_in_b = ba_quarantine_sync || a_rst_in_b;

  // Quasi-static configuration of the other side, changed by software only while idle
  // The ports come from the controller's own registers and cross unregistered, because a
  // register on the other side's clock would hold a stale size while that clock is stopped.
  assign a_peer_cfg_raw = {b_cfg.bus_master_en, b_cfg.max_payload, b_cfg.max_read_req};
  assign b_peer_cfg_raw = {a_cfg.bus_master_en, a_cfg.max_payload, a_cfg.max_read_req};

  bn_sync #(
      .WIDTH(7)
  ) u_sync_cfg_to_a (
      .clk (a_clk),
      .rst (a_rst),
      .din (a_peer_cfg_raw),
      .dout(a_peer_cfg_sync)
  );

  bn_sync #(
      .WIDTH(7)
  ) u_sync_cfg_to_b (
      .clk (b_clk),
      .rst (b_rst),
      .din (b_peer_cfg_raw),
      .dout(b_peer_cfg_sync)
  );

  assign a_peer_cfg = '{
          func_id: b_cfg.func_id,
          bus_master_en: a_peer_cfg_sync[6],
          max_payload: a_peer_cfg_sync[5:3],
          max_read_req: a_peer_cfg_sync[2:0],
          ro_en: 1'b0,
          ido_en: 1'b0,
          tag10_en: 1'b0
      };

  assign b_peer_cfg = '{
          func_id: a_cfg.func_id,
          bus_master_en: b_peer_cfg_sync[6],
          max_payload: b_peer_cfg_sync[5:3],
          max_read_req: b_peer_cfg_sync[2:0],
          ro_en: 1'b0,
          ido_en: 1'b0,
          tag10_en: 1'b0
      };

  // Side A ingress
  bn_rx #(
      .DATA_W  (DATA_W),
      .NUM_SEGS(NUM_SEGS),
      .NUM_RIDS(NUM_RIDS)
  ) u_rx_a (
      .clk            (a_clk),
      .rst            (a_rst),
      .rx             (a_rx_port.dst),
      .cfg            (a_cfg),
      .peer_cfg       (a_peer_cfg),
      .peer_down      (b_down_in_a),
      .peer_quarantine(ab_quarantine_in_a),
      .regs_cfg       (a_regs_cfg.user),
      .ing            (ab_ingress.rx),
      .gen_slot       (a_gen_slot.taker),
      .cpl_out        (a_cpl_in.src),
      .hdr_out        (a_rx_hdr_bus.src),
      .ing_req        (a_rx_ing_req)
  );

  bn_xlat #(
      .NUM_SEGS(NUM_SEGS),
      .NUM_RIDS(NUM_RIDS)
  ) u_xlat_a (
      .clk     (a_clk),
      .rst     (a_rst),
      .regs_cfg(a_regs_cfg.user),
      .hdr_in  (a_rx_hdr_bus.dst),
      .hdr_out (a_xlat_hdr_bus.src)
  );

  bn_regs #(
      .DATA_W(DATA_W),
      .NUM_SEGS(NUM_SEGS),
      .NUM_RIDS(NUM_RIDS),
      .NUM_TAGS(NUM_TAGS),
      .CPL_TIMEOUT_RESET(CPL_TIMEOUT_RESET)
  ) u_regs_a (
      .clk         (a_clk),
      .rst         (a_rst),
      .cfg         (a_cfg),
      .link        (a_link),
      .peer_down   (b_down_in_a),
      .regs_cfg    (a_regs_cfg.regs),
      .local_in    (a_xlat_hdr_bus.dst),
      .int_in      (a_int_op.dst),
      .rsp_out     (a_reg_rsp.src),
      .int_cpl_out (ab_cpl_from_regs.src),
      .int_rd_slot (a_int_rd_slot.giver),
      .npt_err     (ba_npt_err),
      .egress_drop (ba_rd_drop),
      .egress_lost (a_tx_p_lost),
      .msix_valid  (a_msix_valid),
      .msix_vector (a_msix_vector),
      .msix_ready  (a_msix_ready),
      .err_valid   (a_err_valid),
      .err_type    (a_err_type),
      .err_hdr     (a_err_hdr),
      .err_ready   (a_err_ready),
      .msix_pending(a_msix_pending),
      .egr_req     (a_regs_egr_req)
  );

  // Side A egress
  bn_tx #(
      .DATA_W(DATA_W)
  ) u_tx_a (
      .clk        (a_clk),
      .rst        (a_rst),
      .clk_egr    (a_clk_egr),
      .cfg        (a_cfg),
      .link       (a_link),
      .tx         (a_tx_port.src),
      .p_in       (ba_p_out.dst),
      .np_in      (ba_np_out.dst),
      .cpl_in     (ba_cpl_out.dst),
      .egr        (ba_egress.tx),
      .tags       (ba_alloc.tx),
      .peer_down  (b_down_in_a),
      .hdr_in     (a_xlat_hdr_bus.dst),
      .gen_slot   (a_gen_slot.giver),
      .rsp_in     (a_reg_rsp.dst),
      .int_op     (a_int_op.src),
      .gen_pending(a_tx_gen_pending),
      .held       (a_tx_held),
      .p_lost     (a_tx_p_lost),
      .egr_req    (a_tx_egr_req)
  );

  // Reads of B's hosts issued on A's link
  bn_npt #(
      .DATA_W        (DATA_W),
      .NUM_TAGS      (NUM_TAGS),
      .CBUF_BYTES    (CBUF_BYTES),
      .NP_DEPTH      (NP_DEPTH),
      .RESET_PRESCALE(CPL_TIMEOUT_RESET)
  ) u_npt_ba (
      .clk           (a_clk),
      .rst           (a_rst),
      .clk_ing       (a_clk_ing),
      .clk_egr       (a_clk_egr),
      .regs_cfg      (a_regs_cfg.user),
      .func_id       (a_cfg.func_id),
      .link_contain  (a_contain),
      .requester_down(b_down_in_a),
      .alloc         (ba_alloc.npt),
      .cpl_in        (a_cpl_in.dst),
      .cpl_out       (ab_cpl_from_npt.src),
      .quarantine    (ba_npt_quarantine),
      .tags_busy     (ba_npt_tags_busy),
      .cpl_held      (ba_npt_cpl_held),
      .err           (ba_npt_err),
      .ing_req       (ba_npt_ing_req),
      .egr_req       (ba_npt_egr_req)
  );

  // Side B ingress
  bn_rx #(
      .DATA_W  (DATA_W),
      .NUM_SEGS(NUM_SEGS),
      .NUM_RIDS(NUM_RIDS)
  ) u_rx_b (
      .clk            (b_clk),
      .rst            (b_rst),
      .rx             (b_rx_port.dst),
      .cfg            (b_cfg),
      .peer_cfg       (b_peer_cfg),
      .peer_down      (a_down_in_b),
      .peer_quarantine(ba_quarantine_in_b),
      .regs_cfg       (b_regs_cfg.user),
      .ing            (ba_ingress.rx),
      .gen_slot       (b_gen_slot.taker),
      .cpl_out        (b_cpl_in.src),
      .hdr_out        (b_rx_hdr_bus.src),
      .ing_req        (b_rx_ing_req)
  );

  bn_xlat #(
      .NUM_SEGS(NUM_SEGS),
      .NUM_RIDS(NUM_RIDS)
  ) u_xlat_b (
      .clk     (b_clk),
      .rst     (b_rst),
      .regs_cfg(b_regs_cfg.user),
      .hdr_in  (b_rx_hdr_bus.dst),
      .hdr_out (b_xlat_hdr_bus.src)
  );

  bn_regs #(
      .DATA_W(DATA_W),
      .NUM_SEGS(NUM_SEGS),
      .NUM_RIDS(NUM_RIDS),
      .NUM_TAGS(NUM_TAGS),
      .CPL_TIMEOUT_RESET(CPL_TIMEOUT_RESET)
  ) u_regs_b (
      .clk         (b_clk),
      .rst         (b_rst),
      .cfg         (b_cfg),
      .link        (b_link),
      .peer_down   (a_down_in_b),
      .regs_cfg    (b_regs_cfg.regs),
      .local_in    (b_xlat_hdr_bus.dst),
      .int_in      (b_int_op.dst),
      .rsp_out     (b_reg_rsp.src),
      .int_cpl_out (ba_cpl_from_regs.src),
      .int_rd_slot (b_int_rd_slot.giver),
      .npt_err     (ab_npt_err),
      .egress_drop (ab_rd_drop),
      .egress_lost (b_tx_p_lost),
      .msix_valid  (b_msix_valid),
      .msix_vector (b_msix_vector),
      .msix_ready  (b_msix_ready),
      .err_valid   (b_err_valid),
      .err_type    (b_err_type),
      .err_hdr     (b_err_hdr),
      .err_ready   (b_err_ready),
      .msix_pending(b_msix_pending),
      .egr_req     (b_regs_egr_req)
  );

  // Side B egress
  bn_tx #(
      .DATA_W(DATA_W)
  ) u_tx_b (
      .clk        (b_clk),
      .rst        (b_rst),
      .clk_egr    (b_clk_egr),
      .cfg        (b_cfg),
      .link       (b_link),
      .tx         (b_tx_port.src),
      .p_in       (ab_p_out.dst),
      .np_in      (ab_np_out.dst),
      .cpl_in     (ab_cpl_out.dst),
      .egr        (ab_egress.tx),
      .tags       (ab_alloc.tx),
      .peer_down  (a_down_in_b),
      .hdr_in     (b_xlat_hdr_bus.dst),
      .gen_slot   (b_gen_slot.giver),
      .rsp_in     (b_reg_rsp.dst),
      .int_op     (b_int_op.src),
      .gen_pending(b_tx_gen_pending),
      .held       (b_tx_held),
      .p_lost     (b_tx_p_lost),
      .egr_req    (b_tx_egr_req)
  );

  // Reads of A's hosts issued on B's link
  bn_npt #(
      .DATA_W        (DATA_W),
      .NUM_TAGS      (NUM_TAGS),
      .CBUF_BYTES    (CBUF_BYTES),
      .NP_DEPTH      (NP_DEPTH),
      .RESET_PRESCALE(CPL_TIMEOUT_RESET)
  ) u_npt_ab (
      .clk           (b_clk),
      .rst           (b_rst),
      .clk_ing       (b_clk_ing),
      .clk_egr       (b_clk_egr),
      .regs_cfg      (b_regs_cfg.user),
      .func_id       (b_cfg.func_id),
      .link_contain  (b_contain),
      .requester_down(a_down_in_b),
      .alloc         (ab_alloc.npt),
      .cpl_in        (b_cpl_in.dst),
      .cpl_out       (ba_cpl_from_npt.src),
      .quarantine    (ab_npt_quarantine),
      .tags_busy     (ab_npt_tags_busy),
      .cpl_held      (ab_npt_cpl_held),
      .err           (ab_npt_err),
      .ing_req       (ab_npt_ing_req),
      .egr_req       (ab_npt_egr_req)
  );

  // Queues from A to B
  bn_ord #(
      .DATA_W        (DATA_W),
      .NUM_RIDS      (NUM_RIDS),
      .NUM_SEGS      (NUM_SEGS),
      .P_HDR_DEPTH   (P_HDR_DEPTH),
      .P_DATA_BEATS  (P_DATA_BEATS),
      .NP_DEPTH      (NP_DEPTH),
      .CPL_HDR_DEPTH (CPL_HDR_DEPTH),
      .CPL_DATA_BEATS(CPL_DATA_BEATS)
  ) u_ord_ab (
      .wr_clk           (a_clk),
      .wr_rst           (a_rst),
      .wr_peer_rst      (b_rst_in_a),
      .wr_rd_rst_held   (b_rst_held_in_a),
      .wr_clk_ing       (a_clk_ing),
      .wr_clk_egr       (a_clk_egr),
      .wr_link_down     (a_link_down_q),
      .wr_cpl_gen       (b_down_gen_in_a),
      .wr_regs_read     (a_peer_read),
      .wr_down_gen      (a_down_gen),
      .wr_regs_cfg      (a_regs_cfg.user),
      .ing              (ab_ingress.ord),
      .hdr_in           (a_xlat_hdr_bus.dst),
      .cpl_npt          (ab_cpl_from_npt.dst),
      .cpl_regs         (ab_cpl_from_regs.dst),
      .wr_ing_req       (ab_wr_ing_req),
      .wr_egr_req       (ab_wr_egr_req),
      .wr_np_claimed    (ab_wr_np_claimed),
      .rd_clk           (b_clk),
      .rd_rst           (b_rst),
      .rd_peer_rst      (a_rst_in_b),
      .rd_wr_rst_held   (a_rst_held_in_b),
      .rd_clk_egr       (b_clk_egr),
      .rd_cred          (b_cred),
      .rd_cfg           (b_cfg),
      .rd_contain       (b_contain),
      .rd_requester_down(a_down_in_b),
      .rd_cpl_gen       (b_down_gen),
      .rd_down_gen      (a_down_gen_in_b),
      .p_out            (ab_p_out.src),
      .np_out           (ab_np_out.src),
      .cpl_out          (ab_cpl_out.src),
      .egr              (ab_egress.ord),
      .alloc            (ab_alloc.ord),
      .int_rd_slot      (b_int_rd_slot.taker),
      .rd_queued        (ab_rd_queued),
      .rd_np_owed       (ab_rd_np_owed),
      .rd_drop          (ab_rd_drop),
      .rd_egr_req       (ab_rd_egr_req)
  );

  // Queues from B to A
  bn_ord #(
      .DATA_W        (DATA_W),
      .NUM_RIDS      (NUM_RIDS),
      .NUM_SEGS      (NUM_SEGS),
      .P_HDR_DEPTH   (P_HDR_DEPTH),
      .P_DATA_BEATS  (P_DATA_BEATS),
      .NP_DEPTH      (NP_DEPTH),
      .CPL_HDR_DEPTH (CPL_HDR_DEPTH),
      .CPL_DATA_BEATS(CPL_DATA_BEATS)
  ) u_ord_ba (
      .wr_clk           (b_clk),
      .wr_rst           (b_rst),
      .wr_peer_rst      (a_rst_in_b),
      .wr_rd_rst_held   (a_rst_held_in_b),
      .wr_clk_ing       (b_clk_ing),
      .wr_clk_egr       (b_clk_egr),
      .wr_link_down     (b_link_down_q),
      .wr_cpl_gen       (a_down_gen_in_b),
      .wr_regs_read     (b_peer_read),
      .wr_down_gen      (b_down_gen),
      .wr_regs_cfg      (b_regs_cfg.user),
      .ing              (ba_ingress.ord),
      .hdr_in           (b_xlat_hdr_bus.dst),
      .cpl_npt          (ba_cpl_from_npt.dst),
      .cpl_regs         (ba_cpl_from_regs.dst),
      .wr_ing_req       (ba_wr_ing_req),
      .wr_egr_req       (ba_wr_egr_req),
      .wr_np_claimed    (ba_wr_np_claimed),
      .rd_clk           (a_clk),
      .rd_rst           (a_rst),
      .rd_peer_rst      (b_rst_in_a),
      .rd_wr_rst_held   (b_rst_held_in_a),
      .rd_clk_egr       (a_clk_egr),
      .rd_cred          (a_cred),
      .rd_cfg           (a_cfg),
      .rd_contain       (a_contain),
      .rd_requester_down(b_down_in_a),
      .rd_cpl_gen       (a_down_gen),
      .rd_down_gen      (b_down_gen_in_a),
      .p_out            (ba_p_out.src),
      .np_out           (ba_np_out.src),
      .cpl_out          (ba_cpl_out.src),
      .egr              (ba_egress.ord),
      .alloc            (ba_alloc.ord),
      .int_rd_slot      (a_int_rd_slot.taker),
      .rd_queued        (ba_rd_queued),
      .rd_np_owed       (ba_rd_np_owed),
      .rd_drop          (ba_rd_drop),
      .rd_egr_req       (ba_rd_egr_req)
  );

  // Reads of A's hosts, from their admission at A's receive port until their completions enter
  // the queues toward A
  bn_owed u_owed_a (
      .clk_x        (a_clk),
      .rst_x        (a_rst),
      .np_claimed   (ab_wr_np_claimed),
      .peer_rst_in_x(b_rst_in_a),
      .owed         (a_reads_owed),
      .clk_y        (b_clk),
      .rst_y        (b_rst),
      .np_queued    (ab_rd_np_owed),
      .tags_busy    (ab_npt_tags_busy),
      .cpl_held     (ab_npt_cpl_held),
      .int_take     (ab_np_out.valid && ab_np_out.ready && (ab_np_out.meta.route == ROUTE_INT)),
      .int_given    (b_peer_read),
      .int_dropped  (ab_egress.np_int_drop),
      .int_answer   (ba_cpl_from_regs.valid)
  );

  // Reads of B's hosts, the mirror
  bn_owed u_owed_b (
      .clk_x        (b_clk),
      .rst_x        (b_rst),
      .np_claimed   (ba_wr_np_claimed),
      .peer_rst_in_x(a_rst_in_b),
      .owed         (b_reads_owed),
      .clk_y        (a_clk),
      .rst_y        (a_rst),
      .np_queued    (ba_rd_np_owed),
      .tags_busy    (ba_npt_tags_busy),
      .cpl_held     (ba_npt_cpl_held),
      .int_take     (ba_np_out.valid && ba_np_out.ready && (ba_np_out.meta.route == ROUTE_INT)),
      .int_given    (a_peer_read),
      .int_dropped  (ba_egress.np_int_drop),
      .int_answer   (ab_cpl_from_regs.valid)
  );

  // Power management of side A
  assign a_pm_busy = '{
          queued_toward: ba_rd_queued,
          gen_pending: a_tx_gen_pending,
          msix_pending: a_msix_pending,
          reads_on_link: ba_npt_tags_busy,
          reads_of_hosts: a_reads_owed,
          held_at_port: a_tx_held
      };

  bn_pm #(
      .NUM_ING_REQ(NUM_ING_REQ),
      .NUM_EGR_REQ(NUM_EGR_REQ)
  ) u_pm_a (
      .clk      (a_clk),
      .rst      (a_rst),
      .link     (a_link),
      .regs_cfg (a_regs_cfg.user),
      .busy     (a_pm_busy),
      .ing_req  ({a_rx_ing_req, ab_wr_ing_req, ba_npt_ing_req}),
      .egr_req  ({ba_rd_egr_req, ab_wr_egr_req, ba_npt_egr_req, a_tx_egr_req, a_regs_egr_req}),
      .l1_permit(a_l1_permit),
      .wake     (a_wake),
      .contain  (a_contain),
      .ing_en   (a_ing_en),
      .egr_en   (a_egr_en),
      .clk_ing  (a_clk_ing),
      .clk_egr  (a_clk_egr)
  );

  // Power management of side B
  assign b_pm_busy = '{
          queued_toward: ab_rd_queued,
          gen_pending: b_tx_gen_pending,
          msix_pending: b_msix_pending,
          reads_on_link: ab_npt_tags_busy,
          reads_of_hosts: b_reads_owed,
          held_at_port: b_tx_held
      };

  bn_pm #(
      .NUM_ING_REQ(NUM_ING_REQ),
      .NUM_EGR_REQ(NUM_EGR_REQ)
  ) u_pm_b (
      .clk      (b_clk),
      .rst      (b_rst),
      .link     (b_link),
      .regs_cfg (b_regs_cfg.user),
      .busy     (b_pm_busy),
      .ing_req  ({b_rx_ing_req, ba_wr_ing_req, ab_npt_ing_req}),
      .egr_req  ({ab_rd_egr_req, ba_wr_egr_req, ab_npt_egr_req, b_tx_egr_req, b_regs_egr_req}),
      .l1_permit(b_l1_permit),
      .wake     (b_wake),
      .contain  (b_contain),
      .ing_en   (b_ing_en),
      .egr_en   (b_egr_en),
      .clk_ing  (b_clk_ing),
      .clk_egr  (b_clk_egr)
  );

endmodule

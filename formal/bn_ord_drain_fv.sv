// Local containment harness of bn_ord

module bn_ord_drain_fv
  import bn_pkg::*;
#(
    // Smallest queues the specification allows. The data takes part in no property, so the
    // full bus width costs nothing and gives the fewest beats per TLP.
    parameter int unsigned DATA_W = 512,
    parameter int unsigned NUM_RIDS = 4,
    parameter int unsigned P_HDR_DEPTH = 4,
    parameter int unsigned P_DATA_BEATS = 16,
    parameter int unsigned NP_DEPTH = 8,
    parameter int unsigned CPL_HDR_DEPTH = 6,
    parameter int unsigned CPL_DATA_BEATS = 12,
    // Cycles after the link goes down in which new TLPs still enter the queues
    parameter int unsigned LATE_CYCLES = 4,
    // Cycles after the link goes down by which the queues must be empty, the bound when zero
    parameter int unsigned CHECK_CYCLES = 0,
    // Reads may carry ID-based ordering
    parameter bit NP_IDO = 1'b0,
    // Property groups: queue invariants, the drained state kept for good, drain bound
    parameter logic [2:0] CHECKS = 3'b111,
    // Start at the cycle the link goes down, from any state that meets the queue invariants
    parameter bit FROM_DOWN = 1'b0,
    // Lanes whose drain the bound checks from there: posted and non-posted, completion
    parameter logic [1:0] LANES = 2'b11
) (
    input logic clk,

    // Write-side stimulus
    input logic any_p_admit,
    input logic any_np_admit,
    input logic [3:0] any_beats,
    input logic any_beat,
    input logic [1:0] any_hdr_sel,
    input logic [1:0] any_route,
    input logic any_req,
    input logic any_ido,
    input logic any_ro,
    input logic [1:0] any_len,
    input logic any_cpl,
    input logic any_cpl_data,
    input logic any_cpl_beat,
    input logic any_tbl_wr,
    input logic [NUM_RIDS-1:0] any_rid_valid,
    input logic [NUM_RIDS-1:0][1:0] any_rid_value,

    // Read-side stimulus
    input logic any_p_ready,
    input logic any_np_ready,
    input logic any_cpl_ready,
    input logic any_p_sent,
    input logic any_alloc_ready,
    input logic [1:0] any_alloc_tag,
    input logic [3:0] any_tag_live,
    input logic any_slot,
    input logic any_down
);

  localparam int unsigned MAX_BEATS = MAX_PAYLOAD_BYTES * 8 / DATA_W;
  localparam int unsigned BEAT_CNT_W = $clog2(MAX_BEATS + 1);
  localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1);
  localparam int unsigned META_W = $bits(bn_meta_t);
  localparam int unsigned SEQ_W = $clog2(P_HDR_DEPTH) + 2;
  localparam int unsigned DRAIN_BOUND = P_DATA_BEATS + P_HDR_DEPTH + CPL_DATA_BEATS +
      CPL_HDR_DEPTH + NP_DEPTH + 16;
  localparam int unsigned CHECK_AT = (CHECK_CYCLES == 0) ? DRAIN_BOUND : CHECK_CYCLES;
  localparam int unsigned AGE_W = 7;
  localparam int unsigned GW = 8;
  localparam int unsigned PH_CW = $clog2(P_HDR_DEPTH) + 1;
  localparam int unsigned PD_CW = $clog2(P_DATA_BEATS) + 1;
  localparam int unsigned NP_CW = $clog2(NP_DEPTH) + 1;
  localparam int unsigned CH_CW = $clog2(CPL_HDR_DEPTH) + 1;
  localparam int unsigned CD_CW = $clog2(CPL_DATA_BEATS) + 1;
  localparam int unsigned PH_IDX_W = $clog2(P_HDR_DEPTH);
  localparam int unsigned NP_IDX_W = $clog2(NP_DEPTH);
  localparam int unsigned CH_IDX_W = $clog2(CPL_HDR_DEPTH);
  localparam int unsigned P_ENTRY_W = HDR_W + META_W + BEAT_CNT_W;
  localparam int unsigned CPL_ENTRY_W = HDR_W + META_W + BEAT_CNT_W + DW_CNT_W;
  localparam int unsigned ORDER_W = 2 * SEQ_W + 1;
  localparam logic [1:0] RUN = 2'b00;
  localparam logic [1:0] STOP = 2'b01;
  localparam logic [1:0] CLEAR = 2'b11;
  localparam logic [1:0] READY = 2'b10;
  localparam int unsigned BOOT_RUN = 14;

  initial begin
    if (2 ** PH_IDX_W != P_HDR_DEPTH || 2 ** NP_IDX_W != NP_DEPTH) begin
      $error("bn_ord_drain_fv: the posted and non-posted queues must be powers of two");
    end
  end

  // Reset for the first cycles, then a fixed start-up. The solver begins from these values.
  /* verilator lint_off PROCASSINIT */
  logic [4:0] boot_q = FROM_DOWN ? 5'h1F : 5'h00;
  logic first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic rst;
  logic started;
  logic [4:0] boot_step;

  always_ff @(posedge clk) begin
    if (boot_q != 5'h1F) boot_q <= boot_q + 1'b1;
    first_q <= 1'b0;
  end

  assign rst = (boot_q < 5'd3);
  assign started = !rst;
  assign boot_step = boot_q - 5'd3;

  // Catch each half's reset in the other half's clock, as bn_top does
  logic wr_rst_in_rd;
  logic rd_rst_in_wr;
  logic wr_rst_held;
  logic rd_rst_held;

  bn_catch u_catch_rd_rst (
      .clk      (clk),
      .rst      (rst),
      .peer_in  (rst),
      .peer_seen(rd_rst_in_wr),
      .peer_held(rd_rst_held)
  );

  bn_catch u_catch_wr_rst (
      .clk      (clk),
      .rst      (rst),
      .peer_in  (rst),
      .peer_seen(wr_rst_in_rd),
      .peer_held(wr_rst_held)
  );

  // Interfaces
  bn_cfg_if #(
      .NUM_SEGS(4),
      .NUM_RIDS(NUM_RIDS)
  ) wr_cfg ();
  bn_ingress_if #(.DATA_W(DATA_W)) ing ();
  bn_hdr_if hdr_in ();
  bn_beat_if #(.DATA_W(DATA_W)) cpl_npt ();
  bn_beat_if #(.DATA_W(DATA_W)) cpl_regs ();
  bn_beat_if #(.DATA_W(DATA_W)) p_out ();
  bn_beat_if #(.DATA_W(DATA_W)) np_out ();
  bn_beat_if #(.DATA_W(DATA_W)) cpl_out ();
  bn_egress_if egr ();
  bn_npt_alloc_if alloc ();
  bn_slot_if int_rd_slot ();

  // Clock requests and drop pulses take part in no property
  /* verilator lint_off UNUSEDSIGNAL */
  logic wr_ing_req;
  logic wr_egr_req;
  logic rd_egr_req;
  logic rd_drop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rd_queued;
  logic rd_contain;
  bn_ctrl_cfg_t rd_cfg;
  bn_cred_limit_t rd_cred;

  bn_ord #(
      .DATA_W        (DATA_W),
      .NUM_RIDS      (NUM_RIDS),
      .NUM_SEGS      (4),
      .P_HDR_DEPTH   (P_HDR_DEPTH),
      .P_DATA_BEATS  (P_DATA_BEATS),
      .NP_DEPTH      (NP_DEPTH),
      .CPL_HDR_DEPTH (CPL_HDR_DEPTH),
      .CPL_DATA_BEATS(CPL_DATA_BEATS),
      .QUIET_CYCLES  (2)
  ) dut (
      .wr_clk           (clk),
      .wr_rst           (rst),
      .wr_peer_rst      (rd_rst_in_wr),
      .wr_rd_rst_held   (rd_rst_held),
      .wr_clk_ing       (clk),
      .wr_clk_egr       (clk),
      .wr_regs_cfg      (wr_cfg),
      .ing              (ing),
      .hdr_in           (hdr_in),
      .cpl_npt          (cpl_npt),
      .cpl_regs         (cpl_regs),
      .wr_ing_req       (wr_ing_req),
      .wr_egr_req       (wr_egr_req),
      .rd_clk           (clk),
      .rd_rst           (rst),
      .rd_peer_rst      (wr_rst_in_rd),
      .rd_wr_rst_held   (wr_rst_held),
      .rd_clk_egr       (clk),
      .rd_cred          (rd_cred),
      .rd_cfg           (rd_cfg),
      .rd_contain       (rd_contain),
      .rd_requester_down(1'b0),
      .wr_link_down     (1'b0),
      .p_out            (p_out),
      .np_out           (np_out),
      .cpl_out          (cpl_out),
      .egr              (egr),
      .alloc            (alloc),
      .int_rd_slot      (int_rd_slot),
      .rd_queued        (rd_queued),
      .rd_drop          (rd_drop),
      .rd_egr_req       (rd_egr_req)
  );

  // Traffic waits until both halves run
  logic go;
  /* verilator lint_off PROCASSINIT */
  logic both_ran_q = FROM_DOWN;
  /* verilator lint_on PROCASSINIT */

  assign go = dut.wr_run && dut.rd_run;

  // Link state, down once and for good
  /* verilator lint_off PROCASSINIT */
  logic down_q = FROM_DOWN;
  logic contain_q = 1'b0;
  logic [AGE_W-1:0] age_q = '0;
  /* verilator lint_on PROCASSINIT */
  logic late;

  always_ff @(posedge clk) begin
    if (rst) begin
      both_ran_q <= 1'b0;
      down_q <= 1'b0;
      contain_q <= 1'b0;
      age_q <= '0;
    end else begin
      if (go) both_ran_q <= 1'b1;
      down_q <= down_q || (both_ran_q && any_down);
      contain_q <= down_q;
      if (down_q && age_q != AGE_W'(DRAIN_BOUND + 4)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // Containment follows the link state by one register, as in bn_pm
  assign rd_contain = contain_q;

  // New TLPs enter only until the other side has seen the link go down
  assign late = down_q && age_q >= AGE_W'(LATE_CYCLES);

  // Requester IDs and the table, fixed after reset
  function automatic logic [15:0] req_id(input logic code);
    return {7'd0, code, 8'h00} + 16'h0100;
  endfunction

  logic [NUM_RIDS-1:0] rid_valid_q;
  logic [NUM_RIDS-1:0][1:0] rid_value_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      rid_valid_q <= any_rid_valid;
      rid_value_q <= any_rid_value;
    end
  end

  always_comb begin
    wr_cfg.fwd_en = 1'b1;
    wr_cfg.bar2_en = 1'b1;
    wr_cfg.bar4_en = 1'b1;
    wr_cfg.poison_drop = 1'b0;
    wr_cfg.rid_check_en = 1'b0;
    wr_cfg.bar2_xlat = '0;
    wr_cfg.bar2_limit = '0;
    wr_cfg.bar2_size_log2 = 6'd20;
    wr_cfg.bar4_size_log2 = 6'd20;
    wr_cfg.seg_en = '0;
    wr_cfg.seg_base = '0;
    wr_cfg.rid_valid = rid_valid_q;
    for (int entry = 0; entry < int'(NUM_RIDS); entry++) begin
      wr_cfg.rid_value[entry] = {6'd0, rid_value_q[entry], 8'h00} + 16'h0100;
    end
    wr_cfg.cpl_timeout_prescale = 24'd1;
    wr_cfg.l1_hyst = 8'd1;
    wr_cfg.tbl_wr_commit = 1'b0;
    wr_cfg.rid_tbl_wr = go && any_tbl_wr;
  end

  // Table lookup as bn_xlat does it, lowest index wins
  logic lookup_hit;
  logic [RID_IDX_W-1:0] lookup_idx;

  always_comb begin
    lookup_hit = 1'b0;
    lookup_idx = '0;
    for (int entry = int'(NUM_RIDS) - 1; entry >= 0; entry--) begin
      if (rid_valid_q[entry] && rid_value_q[entry] == {1'b0, any_req}) begin
        lookup_hit = 1'b1;
        lookup_idx = RID_IDX_W'(entry);
      end
    end
  end

  // Ghost counts of the posted and non-posted write side
  logic [GW-1:0] p_adm_q;
  logic [GW-1:0] p_hdr_q;
  logic [GW-1:0] p_wr_q;
  logic [GW-1:0] n_adm_q;
  logic [GW-1:0] n_hdr_q;
  logic [GW-1:0] n_ret_q;
  logic [GW-1:0] beats_owed_q;
  logic [P_HDR_DEPTH-1:0][BEAT_CNT_W-1:0] p_beats_q;

  // Admission from the registered free counts, any payload up to the largest
  logic [BEAT_CNT_W-1:0] admit_beats;

  assign admit_beats = (any_beats > 4'(MAX_BEATS)) ? BEAT_CNT_W'(MAX_BEATS) :
      BEAT_CNT_W'(any_beats);
  assign ing.p_admit = go && !late && any_p_admit && ing.p_hdr_free != '0 &&
      ing.p_beat_free >= 8'(admit_beats);
  assign ing.p_admit_beats = admit_beats;
  assign ing.np_admit = go && !late && any_np_admit && ing.np_free != '0;

  // Payload beats follow admission, at once under containment
  assign ing.beat_valid = go && beats_owed_q != '0 && (any_beat || contain_q);
  assign ing.beat_data = '0;
  assign ing.beat_sop = 1'b1;
  assign ing.beat_eop = 1'b1;

  // Headers follow admission, posted and non-posted in any interleaving, at once
  // under containment with posted first
  logic send_p_hdr;
  logic send_np_hdr;
  bn_route_e p_route;
  bn_route_e np_route;

  assign send_p_hdr = go && p_adm_q != p_hdr_q && (any_hdr_sel == 2'd1 || contain_q);
  assign send_np_hdr = go && n_adm_q != n_hdr_q && !send_p_hdr &&
      (any_hdr_sel == 2'd2 || contain_q);

  always_comb begin
    case (any_route)
      2'd0: p_route = ROUTE_FWD;
      2'd1: p_route = ROUTE_INT;
      default: p_route = ROUTE_DROP;
    endcase
    case (any_route)
      2'd0, 2'd2: np_route = ROUTE_FWD;
      2'd1: np_route = ROUTE_INT;
      default: np_route = ROUTE_LOCAL;
    endcase
  end

  always_comb begin
    hdr_in.valid = send_p_hdr || send_np_hdr;
    hdr_in.hdr = '0;
    hdr_in.meta = '0;
    hdr_in.hdr[9:0] = {8'd0, any_len} + 10'd1;
    hdr_in.hdr[63:48] = req_id(any_req);
    hdr_in.meta.rid_hit = lookup_hit;
    hdr_in.meta.rid_idx = lookup_idx;
    if (send_p_hdr) begin
      hdr_in.hdr[31:24] = 8'h40;
      hdr_in.hdr[18] = any_ido;
      hdr_in.meta.cls = CLS_P;
      hdr_in.meta.route = p_route;
    end else begin
      hdr_in.hdr[31:24] = 8'h00;
      hdr_in.hdr[18] = NP_IDO && any_ido;
      hdr_in.meta.cls = CLS_NP;
      hdr_in.meta.route = np_route;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      p_adm_q <= '0;
      p_hdr_q <= '0;
      p_wr_q <= '0;
      n_adm_q <= '0;
      n_hdr_q <= '0;
      n_ret_q <= '0;
      beats_owed_q <= '0;
      p_beats_q <= '0;
    end else begin
      p_adm_q <= p_adm_q + GW'(ing.p_admit);
      p_hdr_q <= p_hdr_q + GW'(send_p_hdr);
      p_wr_q <= p_wr_q + GW'(dut.p_write);
      n_adm_q <= n_adm_q + GW'(ing.np_admit);
      n_hdr_q <= n_hdr_q + GW'(send_np_hdr);
      n_ret_q <= n_ret_q + GW'(dut.u_wr.np_return);
      beats_owed_q <= beats_owed_q + (ing.p_admit ? GW'(admit_beats) : '0) - GW'(ing.beat_valid);
      if (ing.p_admit) p_beats_q[p_adm_q[PH_IDX_W-1:0]] <= admit_beats;
    end
  end

  // Completions from bn_npt, one TLP at a time, beats at once under containment
  logic cpl_active_q;
  logic cpl_first_q;
  logic cpl_data_q;
  logic [BEAT_CNT_W-1:0] cpl_left_q;
  logic cpl_req_q;
  logic cpl_ido_q;
  logic cpl_ro_q;
  logic [1:0] cpl_len_q;
  logic cpl_take;
  logic cpl_last;

  assign cpl_last = cpl_left_q == BEAT_CNT_W'(1);
  assign cpl_take = cpl_npt.valid && cpl_npt.ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      cpl_active_q <= 1'b0;
      cpl_first_q <= 1'b0;
      cpl_data_q <= 1'b0;
      cpl_left_q <= '0;
      cpl_req_q <= 1'b0;
      cpl_ido_q <= 1'b0;
      cpl_ro_q <= 1'b0;
      cpl_len_q <= '0;
    end else if (!cpl_active_q || (cpl_take && cpl_last)) begin
      cpl_active_q <= go && any_cpl && !late;
      cpl_first_q <= 1'b1;
      cpl_data_q <= any_cpl_data;
      cpl_left_q <= (any_cpl_data && admit_beats != '0) ? admit_beats : BEAT_CNT_W'(1);
      cpl_req_q <= any_req;
      cpl_ido_q <= any_ido;
      cpl_ro_q <= any_ro;
      cpl_len_q <= any_len;
    end else if (cpl_take) begin
      cpl_first_q <= 1'b0;
      cpl_left_q  <= cpl_left_q - 1'b1;
    end
  end

  always_comb begin
    cpl_npt.valid = cpl_active_q && (any_cpl_beat || contain_q);
    cpl_npt.hdr = '0;
    cpl_npt.hdr[31:24] = cpl_data_q ? 8'h4A : 8'h0A;
    cpl_npt.hdr[18] = cpl_ido_q;
    cpl_npt.hdr[13] = cpl_ro_q;
    cpl_npt.hdr[9:0] = {8'd0, cpl_len_q} + 10'd1;
    cpl_npt.hdr[63:48] = req_id(cpl_req_q);
    cpl_npt.meta = '0;
    cpl_npt.meta.cls = CLS_CPL;
    cpl_npt.meta.route = ROUTE_FWD;
    cpl_npt.data = '0;
    cpl_npt.sop = cpl_first_q;
    cpl_npt.eop = cpl_last;
    cpl_npt.dw_count = cpl_data_q ? DW_CNT_W'(DATA_W / DW_BITS) : '0;
  end

  always_comb begin
    cpl_regs.valid = 1'b0;
    cpl_regs.hdr = '0;
    cpl_regs.meta = '0;
    cpl_regs.data = '0;
    cpl_regs.sop = 1'b0;
    cpl_regs.eop = 1'b0;
    cpl_regs.dw_count = '0;
  end

  // Read side: credits and configuration
  always_comb begin
    rd_cred = '0;
    rd_cred.ph_inf = 1'b1;
    rd_cred.pd_inf = 1'b1;
    rd_cred.nph_inf = 1'b1;
    rd_cred.npd_inf = 1'b1;
    rd_cred.cplh_inf = 1'b1;
    rd_cred.cpld_inf = 1'b1;
    rd_cfg = '0;
    rd_cfg.bus_master_en = 1'b1;
  end

  // bn_tx, bn_npt and the peer response slots take every item at once under containment
  logic [GW-1:0] tx_held_q;

  assign p_out.ready = any_p_ready || contain_q;
  assign np_out.ready = any_np_ready || contain_q;
  assign cpl_out.ready = any_cpl_ready || contain_q;
  assign egr.p_sent = !rst && tx_held_q != '0 && (any_p_sent || contain_q);
  assign alloc.ready = any_alloc_ready || contain_q;
  assign alloc.tag = TAG_IDX_W'(any_alloc_tag);

  // bn_npt passes every refusal on at once, so no slot is held
  assign alloc.refuse_done = alloc.valid && alloc.ready && alloc.refuse;
  assign int_rd_slot.avail = any_slot || contain_q;
  assign egr.take = 1'b0;
  assign egr.take_class = CLS_P;
  assign egr.take_data = '0;

  // Any granted tag may leave use in any cycle, as a timeout, a link-down flush or a cancel
  // by bn_tx or bn_ord ends it in the tag table. bn_ord reads neither report of bn_tx, which
  // reach it only through tag_live, so they are left at rest. bn_tx drops no internal read.
  assign alloc.tag_live = MAX_TAGS'(any_tag_live);
  assign alloc.tx_cancel = 1'b0;
  assign alloc.tx_cancel_tag = '0;
  assign alloc.tx_sent = 1'b0;
  assign alloc.tx_sent_tag = '0;
  assign egr.np_int_drop = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) begin
      tx_held_q <= '0;
    end else begin
      tx_held_q <= tx_held_q + GW'(p_out.valid && p_out.ready && p_out.eop) - GW'(egr.p_sent);
    end
  end

  `include "bn_ord_drain_inv.svh"

  // Local containment ends within its bound of the link going down, and the
  // queues are then empty for good
  always_ff @(posedge clk) begin
    if (CHECKS[2] && !rst && age_q >= AGE_W'(CHECK_AT) && LANES == 2'b11) begin
      assert (!rd_queued);
    end
    if (CHECKS[2] && FROM_DOWN && age_q >= AGE_W'(CHECK_AT + 3) && LANES == 2'b11) begin
      assert (drained);
    end
  end

  // The same for one lane. The write half's busy bit reaches rd_queued through a
  // register and two synchronizer stages, so each lane's part of it must clear
  // three cycles ahead of the bound.
  always_ff @(posedge clk) begin
    if (CHECKS[2] && FROM_DOWN && LANES == 2'b01) begin
      if (age_q >= AGE_W'(CHECK_AT - 3)) assert (!dut.wr_pnp_busy);
      if (age_q >= AGE_W'(CHECK_AT)) assert (!dut.p_busy && !dut.np_busy);
      if (age_q >= AGE_W'(CHECK_AT + 3)) assert (drained_pn);
    end
    if (CHECKS[2] && FROM_DOWN && LANES == 2'b10) begin
      if (age_q >= AGE_W'(CHECK_AT - 3)) assert (!dut.wr_cpl_busy);
      if (age_q >= AGE_W'(CHECK_AT)) assert (!dut.cpl_busy);
      if (age_q >= AGE_W'(CHECK_AT + 3)) assert (drained_cpl);
    end
  end

endmodule

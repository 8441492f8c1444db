// Egress arbiter and header rewrite

module bn_tx
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned GEN_SLOTS = 4,
    parameter int unsigned HOLD_DEPTH = 4
) (
    input logic clk,
    input logic rst,
    input logic clk_egr,
    // Only the function ID and the attribute enables are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input bn_ctrl_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input bn_link_e link,

    // Controller transmit stream
    bn_tlp_if.src tx,

    // Streams from the bn_ord read half
    bn_beat_if.dst  p_in,
    bn_beat_if.dst  np_in,
    bn_beat_if.dst  cpl_in,
    bn_egress_if.tx egr,

    // Tags of the held reads, and the side that sent them
    bn_npt_alloc_if.tx tags,
    input logic peer_down,

    // Generated completions
    bn_hdr_if.dst hdr_in,
    bn_slot_if.giver gen_slot,
    bn_beat_if.dst rsp_in,

    // Internal operations toward bn_regs
    bn_hdr_if.src int_op,

    output logic gen_pending,
    output logic held,
    output logic p_lost,
    output logic egr_req
);

  localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1);
  localparam int unsigned NEED_W = $clog2(MAX_PAYLOAD_BYTES / 16 + 1);
  localparam int unsigned NP_DEPTH = 4;
  // A header slot freed by a take is refilled a cycle later, so one-beat TLPs need three
  localparam int unsigned HOLD_HDR_DEPTH = 3;
  localparam int unsigned NUM_SRC = 4;

  // Source order of the arbiter's ports
  typedef enum logic [1:0] {
    SRC_P   = 2'd0,
    SRC_NP  = 2'd1,
    SRC_CPL = 2'd2,
    SRC_GEN = 2'd3
  } src_e;

  logic link_down;

  // Holding buffer ports
  logic p_push;
  logic np_push;
  logic cpl_push;
  logic p_full;
  logic np_full;
  logic cpl_full;
  logic [HDR_W-1:0] p_push_hdr;
  logic [HDR_W-1:0] np_push_hdr;
  logic [HDR_W-1:0] cpl_push_hdr;
  logic [NEED_W-1:0] p_push_need;
  logic [NEED_W-1:0] cpl_push_need;

  logic p_pop;
  logic np_pop;
  logic cpl_pop;
  logic gen_pop;

  // Head and next entry of every source
  logic [NUM_SRC-1:0] head_valid;
  logic [NUM_SRC-1:0][HDR_W-1:0] head_hdr;
  logic [NUM_SRC-1:0][DATA_W-1:0] head_data;
  logic [NUM_SRC-1:0] head_sop;
  logic [NUM_SRC-1:0] head_eop;
  logic [NUM_SRC-1:0][DW_CNT_W-1:0] head_dw_count;
  logic [NUM_SRC-1:0] head_internal;
  logic [NUM_SRC-1:0][NEED_W-1:0] head_need;
  logic [NUM_SRC-1:0] next_valid;
  logic [NUM_SRC-1:0][HDR_W-1:0] next_hdr;
  logic [NUM_SRC-1:0][DATA_W-1:0] next_data;
  logic [NUM_SRC-1:0] next_sop;
  logic [NUM_SRC-1:0] next_eop;
  logic [NUM_SRC-1:0][DW_CNT_W-1:0] next_dw_count;
  logic [NUM_SRC-1:0] next_internal;
  logic [NUM_SRC-1:0][NEED_W-1:0] next_need;

  // Read requests carry no payload, so the data, count and credit fields are left open
  typedef struct packed {
    logic head_data;
    logic [DW_CNT_W-1:0] head_dw_count;
    logic head_need;
    logic next_data;
    logic [DW_CNT_W-1:0] next_dw_count;
    logic next_need;
  } np_unused_t;

  /* verilator lint_off UNUSEDSIGNAL */
  np_unused_t np_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // Completions are never internal at this point
  /* verilator lint_off UNUSEDSIGNAL */
  logic cpl_head_internal;
  logic cpl_next_internal;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [REG_DATA_W-1:0] gen_head_data;
  logic [REG_DATA_W-1:0] gen_next_data;
  logic gen_slots_used;

  // Arbiter state seen here
  logic [NUM_SRC-1:0] taken_src;
  logic taken_eop;
  logic [NUM_SRC-1:0] dropping;
  // Only posted writes are cut off in the middle of a TLP with no beat held
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SRC-1:0] open_src;
  /* verilator lint_on UNUSEDSIGNAL */
  logic arb_busy;
  logic arb_held;

  // Internal hand-off and discards
  logic p_handoff;
  logic np_handoff;
  logic p_drop;
  logic np_drop;
  logic cpl_drop;
  logic gen_drop;
  logic p_dropping;
  logic cpl_dropping;
  logic int_valid_q;
  logic [HDR_W-1:0] int_hdr_q;
  bn_meta_t int_meta_q;
  logic p_sent_q;
  logic p_lost_q;

  // Held requests that may no longer leave
  logic bus_master_off_q;
  logic p_cancel;
  logic np_cancel;
  logic np_head_killed;
  logic np_head_dead;
  logic [TAG_IDX_W-1:0] np_head_tag;
  logic np_cancel_q;
  logic [TAG_IDX_W-1:0] np_cancel_tag_q;
  logic np_int_drop_q;

  // Only the non-posted buffer marks its entries
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][TAG_IDX_W-1:0] unmarked_tag;
  logic [1:0] unmarked_killed;
  logic [1:0] unmarked_dead;
  /* verilator lint_on UNUSEDSIGNAL */

  assign link_down = (link == LINK_DOWN);

  // Rewrite forwarded requests and completions on entry
  function automatic logic [HDR_W-1:0] with_attr_policy(input logic [HDR_W-1:0] hdr,
                                                        input logic ro_en, input logic ido_en);
    logic [HDR_W-1:0] result;
    result = hdr;
    if (!ro_en) begin
      result[13] = 1'b0;
    end
    if (!ido_en) begin
      result[18] = 1'b0;
    end
    // Clear EP on a request without data, which PCIe allows only with a payload
    if (!hdr_has_data(hdr)) begin
      result[14] = 1'b0;
    end
    return result;
  endfunction

  function automatic logic [NEED_W-1:0] data_credits(input logic [HDR_W-1:0] hdr);
    logic [LEN_W:0] len_dw;
    len_dw = hdr_len_dw(hdr);
    return hdr_has_data(hdr) ? NEED_W'((len_dw + (LEN_W + 1)'(3)) >> 2) : '0;
  endfunction

  always_comb begin
    p_push_hdr = p_in.hdr;
    if (p_in.meta.route != ROUTE_INT) begin
      p_push_hdr = with_attr_policy(hdr_with_req_id(p_in.hdr, cfg.func_id), cfg.ro_en, cfg.ido_en);
    end
    np_push_hdr = np_in.hdr;
    if (np_in.meta.route != ROUTE_INT) begin
      np_push_hdr = with_attr_policy(
        hdr_with_req_tag(
          hdr_with_req_id(np_in.hdr, cfg.func_id), 10'(np_in.meta.bridge_tag)
        ),
        cfg.ro_en,
        cfg.ido_en
      );
    end
    cpl_push_hdr =
        cpl_with_ids(cpl_in.hdr, cfg.func_id, cpl_in.meta.orig_req_id, cpl_in.meta.orig_tag);
    if (!hdr_has_data(cpl_in.hdr)) begin
      cpl_push_hdr[14] = 1'b0;
    end
  end

  assign p_push_need = data_credits(p_in.hdr);
  assign cpl_push_need = data_credits(cpl_in.hdr);

  // Accept beats while the holding buffers have room
  assign p_in.ready = !rst && !p_full;
  assign np_in.ready = !rst && !np_full;
  assign cpl_in.ready = !rst && !cpl_full;
  assign p_push = p_in.valid && p_in.ready;
  assign np_push = np_in.valid && np_in.ready;
  assign cpl_push = cpl_in.valid && cpl_in.ready;

  bn_tx_hold #(
      .DEPTH    (HOLD_DEPTH),
      .HDR_DEPTH(HOLD_HDR_DEPTH),
      .PAYLOAD_W(DATA_W),
      .DW_CNT_W (DW_CNT_W),
      .NEED_W   (NEED_W)
  ) u_hold_p (
      .clk          (clk),
      .rst          (rst),
      .clk_egr      (clk_egr),
      .push         (p_push),
      .push_hdr     (p_push_hdr),
      .push_data    (p_in.data),
      .push_sop     (p_in.sop),
      .push_eop     (p_in.eop),
      .push_dw_count(p_in.dw_count),
      .push_internal(p_in.meta.route == ROUTE_INT),
      .push_need    (p_push_need),
      .full         (p_full),
      .push_tag     ('0),
      .kill         (1'b0),
      .tag_live     ('0),
      .head_tag     (unmarked_tag[0]),
      .head_killed  (unmarked_killed[0]),
      .head_dead    (unmarked_dead[0]),
      .pop          (p_pop),
      .head_valid   (head_valid[SRC_P]),
      .head_hdr     (head_hdr[SRC_P]),
      .head_data    (head_data[SRC_P]),
      .head_sop     (head_sop[SRC_P]),
      .head_eop     (head_eop[SRC_P]),
      .head_dw_count(head_dw_count[SRC_P]),
      .head_internal(head_internal[SRC_P]),
      .head_need    (head_need[SRC_P]),
      .next_valid   (next_valid[SRC_P]),
      .next_hdr     (next_hdr[SRC_P]),
      .next_data    (next_data[SRC_P]),
      .next_sop     (next_sop[SRC_P]),
      .next_eop     (next_eop[SRC_P]),
      .next_dw_count(next_dw_count[SRC_P]),
      .next_internal(next_internal[SRC_P]),
      .next_need    (next_need[SRC_P])
  );

  bn_tx_hold #(
      .DEPTH    (NP_DEPTH),
      .HDR_DEPTH(NP_DEPTH),
      .PAYLOAD_W(1),
      .DW_CNT_W (DW_CNT_W),
      .NEED_W   (1),
      .TAGGED   (1'b1)
  ) u_hold_np (
      .clk          (clk),
      .rst          (rst),
      .clk_egr      (clk_egr),
      .push         (np_push),
      .push_hdr     (np_push_hdr),
      .push_data    (1'b0),
      .push_sop     (np_in.sop),
      .push_eop     (np_in.eop),
      .push_dw_count('0),
      .push_internal(np_in.meta.route == ROUTE_INT),
      .push_need    (1'b0),
      .full         (np_full),
      .push_tag     (np_in.meta.bridge_tag),
      .kill         (peer_down),
      .tag_live     (tags.tag_live),
      .head_tag     (np_head_tag),
      .head_killed  (np_head_killed),
      .head_dead    (np_head_dead),
      .pop          (np_pop),
      .head_valid   (head_valid[SRC_NP]),
      .head_hdr     (head_hdr[SRC_NP]),
      .head_data    (np_unused.head_data),
      .head_sop     (head_sop[SRC_NP]),
      .head_eop     (head_eop[SRC_NP]),
      .head_dw_count(np_unused.head_dw_count),
      .head_internal(head_internal[SRC_NP]),
      .head_need    (np_unused.head_need),
      .next_valid   (next_valid[SRC_NP]),
      .next_hdr     (next_hdr[SRC_NP]),
      .next_data    (np_unused.next_data),
      .next_sop     (next_sop[SRC_NP]),
      .next_eop     (next_eop[SRC_NP]),
      .next_dw_count(np_unused.next_dw_count),
      .next_internal(next_internal[SRC_NP]),
      .next_need    (np_unused.next_need)
  );

  bn_tx_hold #(
      .DEPTH    (HOLD_DEPTH),
      .HDR_DEPTH(HOLD_HDR_DEPTH),
      .PAYLOAD_W(DATA_W),
      .DW_CNT_W (DW_CNT_W),
      .NEED_W   (NEED_W)
  ) u_hold_cpl (
      .clk          (clk),
      .rst          (rst),
      .clk_egr      (clk_egr),
      .push         (cpl_push),
      .push_hdr     (cpl_push_hdr),
      .push_data    (cpl_in.data),
      .push_sop     (cpl_in.sop),
      .push_eop     (cpl_in.eop),
      .push_dw_count(cpl_in.dw_count),
      .push_internal(1'b0),
      .push_need    (cpl_push_need),
      .full         (cpl_full),
      .push_tag     ('0),
      .kill         (1'b0),
      .tag_live     ('0),
      .head_tag     (unmarked_tag[1]),
      .head_killed  (unmarked_killed[1]),
      .head_dead    (unmarked_dead[1]),
      .pop          (cpl_pop),
      .head_valid   (head_valid[SRC_CPL]),
      .head_hdr     (head_hdr[SRC_CPL]),
      .head_data    (head_data[SRC_CPL]),
      .head_sop     (head_sop[SRC_CPL]),
      .head_eop     (head_eop[SRC_CPL]),
      .head_dw_count(head_dw_count[SRC_CPL]),
      .head_internal(cpl_head_internal),
      .head_need    (head_need[SRC_CPL]),
      .next_valid   (next_valid[SRC_CPL]),
      .next_hdr     (next_hdr[SRC_CPL]),
      .next_data    (next_data[SRC_CPL]),
      .next_sop     (next_sop[SRC_CPL]),
      .next_eop     (next_eop[SRC_CPL]),
      .next_dw_count(next_dw_count[SRC_CPL]),
      .next_internal(cpl_next_internal),
      .next_need    (next_need[SRC_CPL])
  );

  bn_tx_gen #(
      .GEN_SLOTS(GEN_SLOTS),
      .DW_CNT_W (DW_CNT_W),
      .NEED_W   (NEED_W)
  ) u_gen (
      .clk          (clk),
      .rst          (rst),
      .func_id      (cfg.func_id),
      .hdr_in       (hdr_in),
      .gen_slot     (gen_slot),
      .rsp_valid    (rsp_in.valid),
      .rsp_hdr      (rsp_in.hdr),
      .rsp_data     (rsp_in.data[REG_DATA_W-1:0]),
      .rsp_dw_count (rsp_in.dw_count),
      .rsp_ready    (rsp_in.ready),
      .pop          (gen_pop),
      .head_valid   (head_valid[SRC_GEN]),
      .head_hdr     (head_hdr[SRC_GEN]),
      .head_data    (gen_head_data),
      .head_dw_count(head_dw_count[SRC_GEN]),
      .head_need    (head_need[SRC_GEN]),
      .next_valid   (next_valid[SRC_GEN]),
      .next_hdr     (next_hdr[SRC_GEN]),
      .next_data    (gen_next_data),
      .next_dw_count(next_dw_count[SRC_GEN]),
      .next_need    (next_need[SRC_GEN]),
      .slots_used   (gen_slots_used)
  );

  // Fill the fields that some sources do not have
  assign head_data[SRC_NP] = '0;
  assign head_dw_count[SRC_NP] = '0;
  assign head_need[SRC_NP] = '0;
  assign next_data[SRC_NP] = '0;
  assign next_dw_count[SRC_NP] = '0;
  assign next_need[SRC_NP] = '0;
  assign head_internal[SRC_CPL] = 1'b0;
  assign next_internal[SRC_CPL] = 1'b0;
  assign head_data[SRC_GEN] = DATA_W'(gen_head_data);
  assign next_data[SRC_GEN] = DATA_W'(gen_next_data);
  assign head_sop[SRC_GEN] = 1'b1;
  assign head_eop[SRC_GEN] = 1'b1;
  assign next_sop[SRC_GEN] = 1'b1;
  assign next_eop[SRC_GEN] = 1'b1;
  assign head_internal[SRC_GEN] = 1'b0;
  assign next_internal[SRC_GEN] = 1'b0;

  // Register the bus master enable for the egress checks
  always_ff @(posedge clk) begin
    if (rst) begin
      bus_master_off_q <= 1'b1;
    end else begin
      bus_master_off_q <= !cfg.bus_master_en;
    end
  end

  // Cancel a forwarded request that has not started once bus mastering is off, and a read
  // whose tag left use or whose requester went down
  assign p_cancel = head_valid[SRC_P] && head_sop[SRC_P] && !head_internal[SRC_P] &&
      bus_master_off_q;
  assign np_cancel = head_valid[SRC_NP] &&
      (np_head_killed || (!head_internal[SRC_NP] && (np_head_dead || bus_master_off_q)));

  // Arbitrate and drive the port
  assign dropping = {1'b0, cpl_dropping, np_cancel, p_dropping || p_cancel};

  bn_tx_arb #(
      .DATA_W  (DATA_W),
      .NUM_SRC (NUM_SRC),
      .DW_CNT_W(DW_CNT_W),
      .NEED_W  (NEED_W)
  ) u_arb (
      .clk          (clk),
      .rst          (rst),
      .clk_egr      (clk_egr),
      .link         (link),
      .head_valid   (head_valid),
      .head_hdr     (head_hdr),
      .head_data    (head_data),
      .head_sop     (head_sop),
      .head_eop     (head_eop),
      .head_dw_count(head_dw_count),
      .head_internal(head_internal),
      .head_need    (head_need),
      .next_valid   (next_valid),
      .next_hdr     (next_hdr),
      .next_data    (next_data),
      .next_sop     (next_sop),
      .next_eop     (next_eop),
      .next_dw_count(next_dw_count),
      .next_internal(next_internal),
      .next_need    (next_need),
      .dropping     (dropping),
      .tx           (tx),
      .ph_avail     (egr.ph_avail),
      .pd_avail     (egr.pd_avail),
      .nph_avail    (egr.nph_avail),
      .cplh_avail   (egr.cplh_avail),
      .cpld_avail   (egr.cpld_avail),
      .take         (egr.take),
      .take_class   (egr.take_class),
      .take_data    (egr.take_data),
      .taken_src    (taken_src),
      .taken_eop    (taken_eop),
      .open_src     (open_src),
      .busy         (arb_busy),
      .held         (arb_held)
  );

  // Hand internal operations to bn_regs, posted ones first
  assign p_handoff = head_valid[SRC_P] && head_internal[SRC_P] && !p_dropping;
  assign np_handoff = head_valid[SRC_NP] && head_internal[SRC_NP] && !p_handoff && !np_cancel;

  // Discard what is held toward a link that is down
  assign p_drop = head_valid[SRC_P] && !head_internal[SRC_P] &&
      (link_down || p_dropping || p_cancel);
  assign np_drop = head_valid[SRC_NP] && ((!head_internal[SRC_NP] && link_down) || np_cancel);
  assign cpl_drop = head_valid[SRC_CPL] && (link_down || cpl_dropping);
  assign gen_drop = head_valid[SRC_GEN] && link_down;

  always_ff @(posedge clk) begin
    if (rst) begin
      p_dropping   <= 1'b0;
      cpl_dropping <= 1'b0;
    end else begin
      if (p_drop) begin
        p_dropping <= !head_eop[SRC_P];
      end else if (link_down && open_src[SRC_P]) begin
        p_dropping <= 1'b1;
      end
      // A completion open on the port always has its next beat held, because the read half
      // streams a started completion without gaps, so its first dropped beat sets the flag
      if (cpl_drop) begin
        cpl_dropping <= !head_eop[SRC_CPL];
      end
    end
  end

  // Pop the head that left
  assign p_pop   = taken_src[SRC_P] || p_handoff || p_drop;
  assign np_pop  = taken_src[SRC_NP] || np_handoff || np_drop;
  assign cpl_pop = taken_src[SRC_CPL] || cpl_drop;
  assign gen_pop = taken_src[SRC_GEN] || gen_drop;

  // Report dropped reads, so a tag still in use is returned and a peer slot reused
  always_ff @(posedge clk) begin
    if (rst) begin
      np_cancel_q <= 1'b0;
      np_cancel_tag_q <= '0;
      np_int_drop_q <= 1'b0;
    end else begin
      np_cancel_q <= np_drop && !head_internal[SRC_NP] && !np_head_dead;
      np_cancel_tag_q <= np_head_tag;
      np_int_drop_q <= np_drop && head_internal[SRC_NP];
    end
  end

  assign tags.tx_cancel = np_cancel_q;
  assign tags.tx_cancel_tag = np_cancel_tag_q;

  // Report a read taken at the port in the same cycle, so its tag age restarts before it can
  // time out. An internal read never reaches the port.
  assign tags.tx_sent = taken_src[SRC_NP];
  assign tags.tx_sent_tag = np_head_tag;
  assign egr.np_int_drop = np_int_drop_q;

  // Register the internal operation
  always_ff @(posedge clk) begin
    if (rst) begin
      int_valid_q <= 1'b0;
      p_sent_q    <= 1'b0;
      p_lost_q    <= 1'b0;
    end else begin
      int_valid_q <= p_handoff || np_handoff;
      p_sent_q <= (taken_src[SRC_P] && taken_eop) || p_handoff || (p_drop && head_eop[SRC_P]);
      p_lost_q <= p_drop && head_eop[SRC_P];
    end
  end

  always_ff @(posedge clk) begin
    if (p_handoff || np_handoff) begin
      int_hdr_q <= p_handoff ? head_hdr[SRC_P] : head_hdr[SRC_NP];
      int_meta_q <= '{
          cls: p_handoff ? CLS_P : CLS_NP,
          route: ROUTE_INT,
          bar: BAR_0,
          err_valid: 1'b0,
          err_kind: ERR_UR,
          rid_hit: 1'b0,
          rid_idx: '0,
          orig_req_id: hdr_req_id(p_handoff ? head_hdr[SRC_P] : head_hdr[SRC_NP]),
          orig_tag: hdr_req_tag(p_handoff ? head_hdr[SRC_P] : head_hdr[SRC_NP]),
          bridge_tag: '0,
          no_resv: 1'b0,
          reg_data: p_handoff ? head_data[SRC_P][REG_DATA_W-1:0] : '0
      };
    end
  end

  assign int_op.valid = int_valid_q && !rst;
  assign int_op.hdr = int_hdr_q;
  assign int_op.meta = int_meta_q;
  assign egr.p_sent = p_sent_q && !rst;

  // Count a discarded write once, at its last beat
  assign p_lost = p_lost_q && !rst;

  // Report status to bn_pm, from registered state and the input valids only
  assign gen_pending = gen_slots_used;
  assign egr_req = p_push || np_push || cpl_push || arb_busy;

  // Count every TLP held here as work toward this side, also one that waits for its ready
  assign held = (|head_valid) || arb_held;

endmodule

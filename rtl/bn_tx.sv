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

    // Generated completions
    bn_hdr_if.dst hdr_in,
    bn_slot_if.giver gen_slot,
    bn_beat_if.dst rsp_in,

    // Internal operations toward bn_regs
    bn_hdr_if.src int_op,

    output logic gen_pending,
    output logic egr_req
);

  localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1);
  localparam int unsigned NEED_W = $clog2(MAX_PAYLOAD_BYTES / 16 + 1);
  localparam int unsigned PEND_W = NEED_W + 2;
  localparam int unsigned NP_DEPTH = 4;
  localparam int unsigned NUM_CHAN = 3;

  typedef enum logic [1:0] {
    SRC_P   = 2'd0,
    SRC_NP  = 2'd1,
    SRC_CPL = 2'd2,
    SRC_GEN = 2'd3
  } src_e;

  localparam int unsigned NUM_SRC = 4;

  // A take from the last two cycles may not show in the egress counters yet
  typedef struct packed {
    logic valid;
    bn_class_e cls;
    logic [NEED_W-1:0] data;
  } take_rec_t;

  // Entry that a source would load into the output register
  typedef struct packed {
    logic valid;
    logic [HDR_W-1:0] hdr;
    logic [DATA_W-1:0] data;
    logic sop;
    logic eop;
    logic [DW_CNT_W-1:0] dw_count;
    logic [NEED_W-1:0] need;
  } cand_t;

  logic link_l0;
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

  logic p_head_valid;
  logic [HDR_W-1:0] p_head_hdr;
  logic [DATA_W-1:0] p_head_data;
  logic p_head_sop;
  logic p_head_eop;
  logic [DW_CNT_W-1:0] p_head_dw_count;
  logic p_head_internal;
  logic [NEED_W-1:0] p_head_need;
  logic p_next_valid;
  logic [HDR_W-1:0] p_next_hdr;
  logic [DATA_W-1:0] p_next_data;
  logic p_next_sop;
  logic p_next_eop;
  logic [DW_CNT_W-1:0] p_next_dw_count;
  logic p_next_internal;
  logic [NEED_W-1:0] p_next_need;

  logic np_head_valid;
  logic [HDR_W-1:0] np_head_hdr;
  logic np_head_sop;
  logic np_head_eop;
  logic np_head_internal;
  logic np_next_valid;
  logic [HDR_W-1:0] np_next_hdr;
  logic np_next_sop;
  logic np_next_eop;
  logic np_next_internal;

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

  logic cpl_head_valid;
  logic [HDR_W-1:0] cpl_head_hdr;
  logic [DATA_W-1:0] cpl_head_data;
  logic cpl_head_sop;
  logic cpl_head_eop;
  logic [DW_CNT_W-1:0] cpl_head_dw_count;
  logic [NEED_W-1:0] cpl_head_need;
  logic cpl_next_valid;
  logic [HDR_W-1:0] cpl_next_hdr;
  logic [DATA_W-1:0] cpl_next_data;
  logic cpl_next_sop;
  logic cpl_next_eop;
  logic [DW_CNT_W-1:0] cpl_next_dw_count;
  logic [NEED_W-1:0] cpl_next_need;
  // Completions are never internal at this point
  /* verilator lint_off UNUSEDSIGNAL */
  logic cpl_head_internal;
  logic cpl_next_internal;
  /* verilator lint_on UNUSEDSIGNAL */

  logic gen_head_valid;
  logic [HDR_W-1:0] gen_head_hdr;
  logic [REG_DATA_W-1:0] gen_head_data;
  logic [DW_CNT_W-1:0] gen_head_dw_count;
  logic [NEED_W-1:0] gen_head_need;
  logic gen_next_valid;
  logic [HDR_W-1:0] gen_next_hdr;
  logic [REG_DATA_W-1:0] gen_next_data;
  logic [DW_CNT_W-1:0] gen_next_dw_count;
  logic [NEED_W-1:0] gen_next_need;
  logic gen_slots_used;

  // Output register, control on clk and beat on clk_egr
  logic out_valid;
  src_e out_src;
  logic out_sop;
  logic out_eop;
  logic [NEED_W-1:0] out_need;
  logic in_tlp;
  logic [HDR_W-1:0] out_hdr;
  logic [DATA_W-1:0] out_data;
  logic [DW_CNT_W-1:0] out_dw_count;

  // Registered port state
  logic [NUM_CHAN-1:0] ready_q;
  logic start_ok_q;
  logic out_shown;
  logic port_valid;
  logic [NUM_CHAN-1:0] chan_ready;

  // Arbitration
  logic [1:0] rr_ptr;
  cand_t cand[NUM_SRC];
  logic [NUM_SRC-1:0] cand_internal;
  logic [NUM_SRC-1:0] eligible;
  logic [NUM_SRC-1:0] credit_ok;
  logic sel_any;
  src_e sel_src;
  logic taken;
  logic first_taken;

  // Output register load
  logic cont_mode;
  logic want_load;
  logic out_load;
  src_e load_src;
  cand_t load_cand;
  logic out_valid_next;
  logic in_tlp_next;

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

  // Credit bookkeeping
  take_rec_t take_last;
  logic [PEND_W-1:0] pend_hdr[3];
  logic [PEND_W-1:0] pend_data[3];
  logic [PEND_W-1:0] busy_hdr[3];
  logic [PEND_W-1:0] busy_data[3];

  // Nothing leaves while in reset, even in the first cycle of it
  assign link_l0   = !rst && (link == LINK_L0);
  assign link_down = (link == LINK_DOWN);

  function automatic bn_class_e src_class(input src_e src);
    return (src == SRC_P) ? CLS_P : (src == SRC_NP) ? CLS_NP : CLS_CPL;
  endfunction

  function automatic logic [1:0] src_chan(input src_e src);
    return (src == SRC_GEN) ? 2'(SRC_CPL) : 2'(src);
  endfunction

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
      .pop          (p_pop),
      .head_valid   (p_head_valid),
      .head_hdr     (p_head_hdr),
      .head_data    (p_head_data),
      .head_sop     (p_head_sop),
      .head_eop     (p_head_eop),
      .head_dw_count(p_head_dw_count),
      .head_internal(p_head_internal),
      .head_need    (p_head_need),
      .next_valid   (p_next_valid),
      .next_hdr     (p_next_hdr),
      .next_data    (p_next_data),
      .next_sop     (p_next_sop),
      .next_eop     (p_next_eop),
      .next_dw_count(p_next_dw_count),
      .next_internal(p_next_internal),
      .next_need    (p_next_need)
  );

  bn_tx_hold #(
      .DEPTH    (NP_DEPTH),
      .PAYLOAD_W(1),
      .DW_CNT_W (DW_CNT_W),
      .NEED_W   (1)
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
      .pop          (np_pop),
      .head_valid   (np_head_valid),
      .head_hdr     (np_head_hdr),
      .head_data    (np_unused.head_data),
      .head_sop     (np_head_sop),
      .head_eop     (np_head_eop),
      .head_dw_count(np_unused.head_dw_count),
      .head_internal(np_head_internal),
      .head_need    (np_unused.head_need),
      .next_valid   (np_next_valid),
      .next_hdr     (np_next_hdr),
      .next_data    (np_unused.next_data),
      .next_sop     (np_next_sop),
      .next_eop     (np_next_eop),
      .next_dw_count(np_unused.next_dw_count),
      .next_internal(np_next_internal),
      .next_need    (np_unused.next_need)
  );

  bn_tx_hold #(
      .DEPTH    (HOLD_DEPTH),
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
      .pop          (cpl_pop),
      .head_valid   (cpl_head_valid),
      .head_hdr     (cpl_head_hdr),
      .head_data    (cpl_head_data),
      .head_sop     (cpl_head_sop),
      .head_eop     (cpl_head_eop),
      .head_dw_count(cpl_head_dw_count),
      .head_internal(cpl_head_internal),
      .head_need    (cpl_head_need),
      .next_valid   (cpl_next_valid),
      .next_hdr     (cpl_next_hdr),
      .next_data    (cpl_next_data),
      .next_sop     (cpl_next_sop),
      .next_eop     (cpl_next_eop),
      .next_dw_count(cpl_next_dw_count),
      .next_internal(cpl_next_internal),
      .next_need    (cpl_next_need)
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
      .head_valid   (gen_head_valid),
      .head_hdr     (gen_head_hdr),
      .head_data    (gen_head_data),
      .head_dw_count(gen_head_dw_count),
      .head_need    (gen_head_need),
      .next_valid   (gen_next_valid),
      .next_hdr     (gen_next_hdr),
      .next_data    (gen_next_data),
      .next_dw_count(gen_next_dw_count),
      .next_need    (gen_next_need),
      .slots_used   (gen_slots_used)
  );

  function automatic logic credits_fit(
      input logic [CRED_HDR_W-1:0] hdr_avail, input logic [CRED_DATA_W-1:0] data_avail,
      input logic [PEND_W-1:0] hdr_busy, input logic [PEND_W-1:0] data_busy,
      input logic [NEED_W-1:0] need);
    logic hdr_fit;
    logic data_fit;
    hdr_fit  = {1'b0, hdr_avail} > (CRED_HDR_W + 1)'(hdr_busy);
    data_fit = {1'b0, data_avail} >= (CRED_DATA_W + 1)'(data_busy) + (CRED_DATA_W + 1)'(need);
    return hdr_fit && data_fit;
  endfunction

  // Register the port readies and the link state for the arbiter
  assign chan_ready = {tx.cpl_ready, tx.np_ready, tx.p_ready};

  always_ff @(posedge clk) begin
    if (rst) begin
      ready_q    <= '0;
      start_ok_q <= 1'b0;
    end else begin
      ready_q    <= chan_ready;
      start_ok_q <= (link == LINK_L0);
    end
  end

  // A first beat is shown only if its channel was ready in the cycle before
  assign out_shown = out_valid && (in_tlp || (start_ok_q && ready_q[src_chan(out_src)]));

  // Keep a started TLP on the port in L1, start new ones only in L0
  assign port_valid = !rst && out_shown && (in_tlp ? !link_down : link_l0);
  assign taken = port_valid && chan_ready[src_chan(out_src)];
  assign first_taken = taken && !in_tlp;

  // Offer the head, or the entry behind it while the head sits in the output register
  always_comb begin
    cand[SRC_P] = '{
        valid: p_head_valid,
        hdr: p_head_hdr,
        data: p_head_data,
        sop: p_head_sop,
        eop: p_head_eop,
        dw_count: p_head_dw_count,
        need: p_head_need
    };
    if (out_valid && (out_src == SRC_P)) begin
      cand[SRC_P] = '{
          valid: p_next_valid,
          hdr: p_next_hdr,
          data: p_next_data,
          sop: p_next_sop,
          eop: p_next_eop,
          dw_count: p_next_dw_count,
          need: p_next_need
      };
    end

    cand[SRC_NP] = '{
        valid: np_head_valid,
        hdr: np_head_hdr,
        data: '0,
        sop: np_head_sop,
        eop: np_head_eop,
        dw_count: '0,
        need: '0
    };
    if (out_valid && (out_src == SRC_NP)) begin
      cand[SRC_NP] = '{
          valid: np_next_valid,
          hdr: np_next_hdr,
          data: '0,
          sop: np_next_sop,
          eop: np_next_eop,
          dw_count: '0,
          need: '0
      };
    end

    cand[SRC_CPL] = '{
        valid: cpl_head_valid,
        hdr: cpl_head_hdr,
        data: cpl_head_data,
        sop: cpl_head_sop,
        eop: cpl_head_eop,
        dw_count: cpl_head_dw_count,
        need: cpl_head_need
    };
    if (out_valid && (out_src == SRC_CPL)) begin
      cand[SRC_CPL] = '{
          valid: cpl_next_valid,
          hdr: cpl_next_hdr,
          data: cpl_next_data,
          sop: cpl_next_sop,
          eop: cpl_next_eop,
          dw_count: cpl_next_dw_count,
          need: cpl_next_need
      };
    end

    cand[SRC_GEN] = '{
        valid: gen_head_valid,
        hdr: gen_head_hdr,
        data: DATA_W'(gen_head_data),
        sop: 1'b1,
        eop: 1'b1,
        dw_count: gen_head_dw_count,
        need: gen_head_need
    };
    if (out_valid && (out_src == SRC_GEN)) begin
      cand[SRC_GEN] = '{
          valid: gen_next_valid,
          hdr: gen_next_hdr,
          data: DATA_W'(gen_next_data),
          sop: 1'b1,
          eop: 1'b1,
          dw_count: gen_next_dw_count,
          need: gen_next_need
      };
    end
  end

  // Skip internal operations, which go to bn_regs instead
  assign cand_internal[SRC_P] = (out_valid && (out_src == SRC_P)) ? p_next_internal : p_head_internal;
  assign cand_internal[SRC_NP] =
      (out_valid && (out_src == SRC_NP)) ? np_next_internal : np_head_internal;
  assign cand_internal[SRC_CPL] = 1'b0;
  assign cand_internal[SRC_GEN] = 1'b0;

  // Count a first beat on show as spent, because it can be taken in this cycle
  always_comb begin
    for (int cls = 0; cls < 3; cls++) begin
      busy_hdr[cls]  = pend_hdr[cls];
      busy_data[cls] = pend_data[cls];
      if (out_shown && !in_tlp && (src_class(out_src) == bn_class_e'(cls))) begin
        busy_hdr[cls]  = pend_hdr[cls] + PEND_W'(1);
        busy_data[cls] = pend_data[cls] + PEND_W'(out_need);
      end
    end
  end

  // Check credits per candidate
  assign credit_ok[SRC_P] = credits_fit(
      egr.ph_avail, egr.pd_avail, busy_hdr[CLS_P], busy_data[CLS_P], cand[SRC_P].need
  );
  assign credit_ok[SRC_NP] = credits_fit(
      egr.nph_avail, egr.npd_avail, busy_hdr[CLS_NP], busy_data[CLS_NP], '0
  );
  assign credit_ok[SRC_CPL] = credits_fit(
      egr.cplh_avail, egr.cpld_avail, busy_hdr[CLS_CPL], busy_data[CLS_CPL], cand[SRC_CPL].need
  );
  assign credit_ok[SRC_GEN] = credits_fit(
      egr.cplh_avail, egr.cpld_avail, busy_hdr[CLS_CPL], busy_data[CLS_CPL], cand[SRC_GEN].need
  );

  // Find candidates with a first beat, a channel ready last cycle and credits
  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      eligible[src] = cand[src].valid && cand[src].sop && !cand_internal[src] && start_ok_q &&
          ready_q[src_chan(src_e'(src))] && credit_ok[src];
    end
    eligible[SRC_P]   = eligible[SRC_P] && !p_dropping;
    eligible[SRC_CPL] = eligible[SRC_CPL] && !cpl_dropping;
  end

  // Arbitrate round robin, counting a first beat on show as already sent
  always_comb begin
    logic [1:0] base;
    base = (out_shown && !in_tlp) ? 2'(out_src) + 2'd1 : rr_ptr;
    sel_any = 1'b0;
    sel_src = SRC_P;
    for (int offset = NUM_SRC - 1; offset >= 0; offset--) begin
      logic [1:0] index;
      index = base + 2'(offset);
      if (eligible[index]) begin
        sel_any = 1'b1;
        sel_src = src_e'(index);
      end
    end
  end

  // Pick the beat to load, a continuation while a TLP is open or else the arbiter's choice
  assign cont_mode = (out_shown && !out_eop) || (!out_valid && in_tlp);
  assign load_src  = cont_mode ? out_src : sel_src;
  assign load_cand = cand[load_src];

  // Load an empty register, or replace a first beat that is not on show and so cannot be taken
  always_comb begin
    want_load = 1'b0;
    if (!out_valid) begin
      want_load = in_tlp ? load_cand.valid : sel_any;
    end else if (!out_shown) begin
      want_load = sel_any && (sel_src != out_src);
    end
  end

  // Compute the next output state
  always_comb begin
    out_valid_next = out_valid;
    in_tlp_next = in_tlp;
    out_load = 1'b0;
    if (link_down) begin
      out_valid_next = 1'b0;
      in_tlp_next = 1'b0;
    end else if (taken) begin
      in_tlp_next = !out_eop;
      out_load = cont_mode ? load_cand.valid : sel_any;
      out_valid_next = out_load;
    end else if (want_load) begin
      out_load = 1'b1;
      out_valid_next = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
      out_src   <= SRC_P;
      out_sop   <= 1'b0;
      out_eop   <= 1'b0;
      out_need  <= '0;
      in_tlp    <= 1'b0;
      rr_ptr    <= '0;
    end else begin
      out_valid <= out_valid_next;
      in_tlp    <= in_tlp_next;
      if (out_load) begin
        out_src  <= load_src;
        out_sop  <= load_cand.sop;
        out_eop  <= load_cand.eop;
        out_need <= load_cand.need;
      end
      if (first_taken) begin
        rr_ptr <= 2'(out_src) + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_egr) begin
    if (out_load) begin
      out_hdr      <= load_cand.hdr;
      out_data     <= load_cand.data;
      out_dw_count <= load_cand.dw_count;
    end
  end

  // Drive the port
  assign tx.hdr = out_hdr;
  assign tx.data = out_data;
  assign tx.sop = out_sop;
  assign tx.eop = out_eop;
  assign tx.dw_count = out_dw_count;
  assign tx.bar = BAR_NONE;
  assign tx.p_valid = port_valid && (out_src == SRC_P);
  assign tx.np_valid = port_valid && (out_src == SRC_NP);
  assign tx.cpl_valid = port_valid && ((out_src == SRC_CPL) || (out_src == SRC_GEN));

  // Spend credits with the first beat
  assign egr.take = first_taken && out_sop;
  assign egr.take_class = src_class(out_src);
  assign egr.take_data = CRED_DATA_W'(out_need);

  // Register the credits of this take and the last one per class, so none is spent twice
  always_ff @(posedge clk) begin
    if (rst) begin
      take_last <= '0;
      for (int cls = 0; cls < 3; cls++) begin
        pend_hdr[cls]  <= '0;
        pend_data[cls] <= '0;
      end
    end else begin
      take_last <= '{valid: egr.take, cls: egr.take_class, data: out_need};
      for (int cls = 0; cls < 3; cls++) begin
        pend_hdr[cls] <= PEND_W'(egr.take && (egr.take_class == bn_class_e'(cls))) +
            PEND_W'(take_last.valid && (take_last.cls == bn_class_e'(cls)));
        pend_data[cls] <= (egr.take && (egr.take_class == bn_class_e'(cls)) ? PEND_W'(out_need) : '0) +
            (take_last.valid && (take_last.cls == bn_class_e'(cls)) ? PEND_W'(take_last.data) : '0);
      end
    end
  end

  // Hand internal operations to bn_regs, posted ones first
  assign p_handoff = p_head_valid && p_head_internal && !p_dropping;
  assign np_handoff = np_head_valid && np_head_internal && !p_handoff;

  // Discard what is held toward a link that is down
  assign p_drop = p_head_valid && !p_head_internal && (link_down || p_dropping);
  assign np_drop = np_head_valid && !np_head_internal && link_down;
  assign cpl_drop = cpl_head_valid && (link_down || cpl_dropping);
  assign gen_drop = gen_head_valid && link_down;

  always_ff @(posedge clk) begin
    if (rst) begin
      p_dropping   <= 1'b0;
      cpl_dropping <= 1'b0;
    end else begin
      if (p_drop) begin
        p_dropping <= !p_head_eop;
      end else if (link_down && in_tlp && (out_src == SRC_P)) begin
        p_dropping <= 1'b1;
      end
      if (cpl_drop) begin
        cpl_dropping <= !cpl_head_eop;
      end else if (link_down && in_tlp && (out_src == SRC_CPL)) begin
        cpl_dropping <= 1'b1;
      end
    end
  end

  // Pop the head that left
  assign p_pop   = (taken && (out_src == SRC_P)) || p_handoff || p_drop;
  assign np_pop  = (taken && (out_src == SRC_NP)) || np_handoff || np_drop;
  assign cpl_pop = (taken && (out_src == SRC_CPL)) || cpl_drop;
  assign gen_pop = (taken && (out_src == SRC_GEN)) || gen_drop;

  // Register the internal operation
  always_ff @(posedge clk) begin
    if (rst) begin
      int_valid_q <= 1'b0;
      p_sent_q    <= 1'b0;
    end else begin
      int_valid_q <= p_handoff || np_handoff;
      p_sent_q <= (taken && (out_src == SRC_P) && out_eop) || p_handoff || (p_drop && p_head_eop);
    end
  end

  always_ff @(posedge clk) begin
    if (p_handoff || np_handoff) begin
      int_hdr_q <= p_handoff ? p_head_hdr : np_head_hdr;
      int_meta_q <= '{
          cls: p_handoff ? CLS_P : CLS_NP,
          route: ROUTE_INT,
          bar: BAR_0,
          err_valid: 1'b0,
          err_kind: ERR_UR,
          rid_hit: 1'b0,
          rid_idx: '0,
          orig_req_id: hdr_req_id(p_handoff ? p_head_hdr : np_head_hdr),
          orig_tag: hdr_req_tag(p_handoff ? p_head_hdr : np_head_hdr),
          bridge_tag: '0,
          no_resv: 1'b0,
          reg_data: p_handoff ? p_head_data[REG_DATA_W-1:0] : '0
      };
    end
  end

  assign int_op.valid = int_valid_q && !rst;
  assign int_op.hdr = int_hdr_q;
  assign int_op.meta = int_meta_q;
  assign egr.p_sent = p_sent_q && !rst;

  // Report status to bn_pm, from registered state and the input valids only
  assign gen_pending = gen_slots_used;
  assign egr_req = p_push || np_push || cpl_push || out_shown || want_load;

endmodule

// Ingress header decode

module bn_rx_dec
  import bn_pkg::*;
(
    input logic clk,
    input logic rst,
    bn_cfg_if.user regs_cfg,
    input logic [LEN_W:0] mps_dw,
    input logic [LEN_W:0] mrrs_dw,
    input logic peer_down,
    input logic peer_quarantine,
    input logic start,
    input bn_class_e start_cls,
    input logic [HDR_W-1:0] start_hdr,
    input logic [REG_DATA_W-1:0] start_data_lo,
    input bn_bar_e start_bar,
    input logic peer_held,
    input logic start_hold,
    input logic tlp_end,
    input logic len_bad,
    bn_hdr_if.src hdr_out,
    output logic hold_release,
    output logic busy
);

  localparam int unsigned ADDR_W = 64;
  localparam logic [LEN_W:0] PAGE_DW = (LEN_W + 1)'(1024);

  // BAR2 window mask, registered from the size field
  logic [ADDR_W-1:0] bar2_mask_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      bar2_mask_q <= '0;
    end else begin
      for (int bit_index = 0; bit_index < ADDR_W; bit_index++) begin
        bar2_mask_q[bit_index] <= 6'(bit_index) < regs_cfg.bar2_size_log2;
      end
    end
  end

  // First decode stage, from the first beat at the port
  logic [2:0] fmt;
  logic [4:0] tlp_type;
  logic [LEN_W:0] len;
  logic [3:0] first_be;
  logic [3:0] last_be;
  logic [ADDR_W-1:0] addr;
  logic [ADDR_W-1:0] bar2_offset;
  logic known_type;
  bn_class_e type_cls;

  assign fmt = hdr_fmt(start_hdr);
  assign tlp_type = hdr_type(start_hdr);
  assign len = hdr_len_dw(start_hdr);
  assign first_be = hdr_first_be(start_hdr);
  assign last_be = hdr_last_be(start_hdr);
  assign addr = hdr_addr(start_hdr);
  assign bar2_offset = addr & bar2_mask_q;

  // Channel each type must arrive on
  always_comb begin
    known_type = 1'b1;
    type_cls   = CLS_NP;
    if (tlp_type == TYPE_MEM) begin
      type_cls = fmt[1] ? CLS_P : CLS_NP;
    end else if (tlp_type[4:3] == TYPE_MSG_HI) begin
      type_cls = CLS_P;
    end else if (tlp_type == TYPE_CPL || tlp_type == TYPE_CPL_LK) begin
      type_cls = CLS_CPL;
    end else if (tlp_type != TYPE_MEM_LK && tlp_type != TYPE_IO && tlp_type != TYPE_CFG0 &&
                 tlp_type != TYPE_CFG1 && tlp_type != TYPE_FETCH_ADD &&
                 tlp_type != TYPE_SWAP && tlp_type != TYPE_CAS) begin
      known_type = 1'b0;
    end
  end

  logic a_valid_q;
  logic a_done_q;
  logic a_len_bad_q;
  logic [HDR_W-1:0] a_hdr_q;
  bn_class_e a_cls_q;
  bn_bar_e a_bar_q;
  logic [REG_DATA_W-1:0] a_reg_data_q;
  logic a_hold_q;
  logic a_prefix_q;
  logic a_chan_bad_q;
  logic a_mem_rd_q;
  logic a_mem_wr_q;
  logic a_cpl_4dw_q;
  logic a_cpl_lk_q;
  logic a_cross_page_q;
  logic a_be_bad_q;
  logic a_too_long_q;
  logic a_bar0_shape_ok_q;
  logic a_bar0_peer_q;
  logic a_bar2_high_q;
  logic [32:0] a_bar2_end_q;
  logic a_poisoned_q;
  logic a_peer_gone_q;
  logic a_no_resv_q;
  logic a_quarantine_q;

  // Second stage fires once the last beat has been counted
  logic b_fire;
  logic b_len_bad;

  assign b_fire = a_valid_q && (a_done_q || (tlp_end && !start));
  assign b_len_bad = a_done_q ? a_len_bad_q : len_bad;

  always_ff @(posedge clk) begin
    if (rst) begin
      a_valid_q <= 1'b0;
      a_done_q <= 1'b0;
      a_len_bad_q <= 1'b0;
    end else if (start) begin
      a_valid_q <= 1'b1;
      a_done_q <= tlp_end;
      a_len_bad_q <= len_bad;
    end else if (b_fire) begin
      a_valid_q <= 1'b0;
      a_done_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      a_hdr_q <= '0;
      a_cls_q <= CLS_P;
      a_bar_q <= BAR_NONE;
      a_reg_data_q <= '0;
      a_hold_q <= 1'b0;
      a_prefix_q <= 1'b0;
      a_chan_bad_q <= 1'b0;
      a_mem_rd_q <= 1'b0;
      a_mem_wr_q <= 1'b0;
      a_cpl_4dw_q <= 1'b0;
      a_cpl_lk_q <= 1'b0;
      a_cross_page_q <= 1'b0;
      a_be_bad_q <= 1'b0;
      a_too_long_q <= 1'b0;
      a_bar0_shape_ok_q <= 1'b0;
      a_bar0_peer_q <= 1'b0;
      a_bar2_high_q <= 1'b0;
      a_bar2_end_q <= '0;
      a_poisoned_q <= 1'b0;
      a_peer_gone_q <= 1'b0;
      a_no_resv_q <= 1'b0;
      a_quarantine_q <= 1'b0;
    end else if (start) begin
      a_hdr_q <= start_hdr;
      a_cls_q <= start_cls;
      a_bar_q <= start_bar;
      a_hold_q <= start_hold;

      // Format and type
      a_prefix_q <= fmt[2];
      a_chan_bad_q <= !fmt[2] && (known_type ? (type_cls != start_cls) : (start_cls == CLS_CPL));
      a_mem_rd_q <= !fmt[2] && (tlp_type == TYPE_MEM) && !fmt[1];
      a_mem_wr_q <= !fmt[2] && (tlp_type == TYPE_MEM) && fmt[1];
      a_cpl_4dw_q <= (tlp_type == TYPE_CPL || tlp_type == TYPE_CPL_LK) && fmt[0];
      a_cpl_lk_q <= tlp_type == TYPE_CPL_LK;
      a_poisoned_q <= hdr_ep(start_hdr);

      // Page crossing and byte enables
      a_cross_page_q <= ((LEN_W + 1)'(addr[11:2]) + len) > PAGE_DW;
      a_be_bad_q <= (len == 1) ? (last_be != 4'd0) : (first_be == 4'd0 || last_be == 4'd0);

      // Length against the egress side
      a_too_long_q <= fmt[1] ? (len > mps_dw) : (len > mrrs_dw);

      // BAR0 accesses are one dword, or two dwords 8-byte aligned
      a_bar0_shape_ok_q <= (len == 1) || (len == 2 && !addr[2]);
      a_bar0_peer_q <= addr[12];
      if (start_bar == BAR_0 && !fmt[2] && fmt[1] && tlp_type == TYPE_MEM) begin
        a_reg_data_q <= {(len == 2) ? start_data_lo[63:32] : 32'd0, start_data_lo[31:0]};
      end else begin
        a_reg_data_q <= '0;
      end

      // BAR2 last byte against the limit, compared in the next stage
      a_bar2_high_q  <= bar2_offset[63:32] != '0;
      a_bar2_end_q   <= {1'b0, bar2_offset[31:0]} + 33'({len, 2'b00});

      // Peer state at the header
      a_peer_gone_q  <= peer_held || peer_down;
      a_no_resv_q    <= peer_held;
      a_quarantine_q <= peer_quarantine;
    end else if (peer_held) begin
      // The hold clears every reservation, so a TLP admitted before it is lost however
      // late its last beat comes. Its header must not meet the admission of a later TLP.
      a_no_resv_q <= 1'b1;
    end
  end

  // Outcome in priority order
  logic fwd_window;
  logic internal_op;
  logic is_request;
  logic bar2_past;
  logic malformed;
  logic unsupported;
  logic peer_bad;
  logic quarantined;
  logic poisoned_wr;
  logic emit;
  bn_route_e route;
  logic err_valid;
  bn_err_e err_kind;

  assign fwd_window = (a_bar_q == BAR_2) || (a_bar_q == BAR_4);
  assign internal_op = (a_bar_q == BAR_0) && a_bar0_peer_q;
  assign is_request = a_mem_rd_q || a_mem_wr_q;
  assign bar2_past = a_bar2_high_q || (a_bar2_end_q > {1'b0, regs_cfg.bar2_limit});

  // A segment is a whole number of 4 KB pages, so a request that passes the page
  // check cannot run past its BAR4 segment end and needs no check of its own.
  assign malformed = a_prefix_q || a_chan_bad_q || b_len_bad ||
      (is_request && (a_cross_page_q || a_be_bad_q));
  assign unsupported = !is_request || a_too_long_q ||
      !(a_bar_q == BAR_0 || fwd_window) ||
      ((a_bar_q == BAR_0) && !a_bar0_shape_ok_q) ||
      ((a_bar_q == BAR_2) && bar2_past);
  assign peer_bad = (fwd_window || internal_op) && a_peer_gone_q;
  assign quarantined = fwd_window && (a_cls_q == CLS_NP) && a_quarantine_q;
  assign poisoned_wr = a_mem_wr_q && a_poisoned_q;

  always_comb begin
    emit = 1'b1;
    route = ROUTE_DROP;
    err_valid = 1'b1;
    err_kind = ERR_MALFORMED;
    if (a_cls_q == CLS_CPL) begin
      // Completions leave here only to log what was dropped or flagged
      err_valid = a_prefix_q || a_chan_bad_q || a_cpl_4dw_q || b_len_bad || a_cpl_lk_q;
      err_kind = (a_prefix_q || a_chan_bad_q || a_cpl_4dw_q || b_len_bad) ?
          ERR_MALFORMED : ERR_UNEXP_CPL;
      emit = err_valid;
    end else if (malformed) begin
      err_kind = ERR_MALFORMED;
    end else if (unsupported) begin
      route = (a_cls_q == CLS_NP) ? ROUTE_GEN_UR : ROUTE_DROP;
      err_kind = ERR_UR;
    end else if (peer_bad) begin
      route = (a_cls_q == CLS_NP) ? ROUTE_GEN_UR : ROUTE_DROP;
      err_kind = (a_cls_q == CLS_NP) ? ERR_UR : ERR_PEER_DROP;
    end else if (quarantined) begin
      route = ROUTE_GEN_UR;
      err_kind = ERR_UR;
    end else if (poisoned_wr) begin
      route = (fwd_window && !regs_cfg.poison_drop) ? ROUTE_FWD : ROUTE_DROP;
      err_kind = ERR_POISONED;
    end else begin
      err_valid = 1'b0;
      if (a_bar_q == BAR_0) begin
        route = a_bar0_peer_q ? ROUTE_INT : ROUTE_LOCAL;
      end else begin
        route = ROUTE_FWD;
      end
    end
  end

  // Output register
  logic out_hold_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      hdr_out.valid <= 1'b0;
      hdr_out.hdr <= '0;
      hdr_out.meta <= '0;
      out_hold_q <= 1'b0;
    end else begin
      hdr_out.valid <= b_fire && emit;
      if (b_fire) begin
        hdr_out.hdr <= a_hdr_q;
        hdr_out.meta <= '0;
        hdr_out.meta.cls <= a_cls_q;
        hdr_out.meta.route <= route;
        hdr_out.meta.bar <= a_bar_q;
        hdr_out.meta.err_valid <= err_valid;
        hdr_out.meta.err_kind <= err_valid ? err_kind : ERR_UR;
        hdr_out.meta.reg_data <= a_reg_data_q;
        hdr_out.meta.no_resv <= a_no_resv_q || peer_held;
        out_hold_q <= a_hold_q;
      end
    end
  end

  // A held write that will not reach the registers releases the hold itself
  assign hold_release = hdr_out.valid && out_hold_q && (hdr_out.meta.route != ROUTE_LOCAL);

  // Stay busy while the header is in the three stages of bn_xlat or its log slot,
  // which take it up to four cycles past the output register
  localparam int unsigned XLAT_CYCLES = 4;

  logic [XLAT_CYCLES-1:0] xlat_trail_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      xlat_trail_q <= '0;
    end else begin
      xlat_trail_q <= {xlat_trail_q[XLAT_CYCLES-2:0], hdr_out.valid};
    end
  end

  assign busy = a_valid_q || hdr_out.valid || (xlat_trail_q != '0);

endmodule

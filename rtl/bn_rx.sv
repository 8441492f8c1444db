// Ingress receive port

module bn_rx
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W   = 512,
    // Table sizes come in through the configuration interface, kept for a uniform instance
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_SEGS = 32,
    parameter int unsigned NUM_RIDS = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst,
    bn_tlp_if.dst rx,
    input bn_ctrl_cfg_t cfg,
    input bn_ctrl_cfg_t peer_cfg,
    input logic peer_down,
    input logic peer_quarantine,
    bn_cfg_if.user regs_cfg,
    bn_ingress_if.rx ing,
    bn_slot_if.taker gen_slot,
    bn_beat_if.src cpl_out,
    bn_hdr_if.src hdr_out,
    output logic ing_req
);

  localparam int unsigned DW_PER_BEAT = DATA_W / DW_BITS;
  localparam int unsigned BEAT_SHIFT = $clog2(DW_PER_BEAT);
  localparam int unsigned DW_CNT_W = $clog2(DW_PER_BEAT + 1);
  localparam int unsigned MAX_BEATS = MAX_PAYLOAD_BYTES * 8 / DATA_W;
  localparam int unsigned BEAT_CNT_W = $clog2(MAX_BEATS + 1);
  localparam int unsigned BEAT_IDX_W = BEAT_CNT_W + 1;
  localparam int unsigned FREE_W = 8;
  localparam int unsigned ACC_W = LEN_W + 2;

  // Egress-side limits, quasi-static
  logic [LEN_W:0] mps_dw_q;
  logic [LEN_W:0] mrrs_dw_q;
  logic [BEAT_CNT_W-1:0] mps_beats_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      mps_dw_q <= (LEN_W + 1)'(32);
      mrrs_dw_q <= (LEN_W + 1)'(32);
      mps_beats_q <= BEAT_CNT_W'(128 * 8 / DATA_W);
    end else begin
      case (peer_cfg.max_payload)
        3'd0: begin
          mps_dw_q <= (LEN_W + 1)'(32);
          mps_beats_q <= BEAT_CNT_W'(128 * 8 / DATA_W);
        end
        3'd1: begin
          mps_dw_q <= (LEN_W + 1)'(64);
          mps_beats_q <= BEAT_CNT_W'(256 * 8 / DATA_W);
        end
        default: begin
          mps_dw_q <= (LEN_W + 1)'(128);
          mps_beats_q <= BEAT_CNT_W'(MAX_BEATS);
        end
      endcase
      case (peer_cfg.max_read_req)
        3'd0: mrrs_dw_q <= (LEN_W + 1)'(32);
        3'd1: mrrs_dw_q <= (LEN_W + 1)'(64);
        3'd2: mrrs_dw_q <= (LEN_W + 1)'(128);
        3'd3: mrrs_dw_q <= (LEN_W + 1)'(256);
        3'd4: mrrs_dw_q <= (LEN_W + 1)'(512);
        default: mrrs_dw_q <= (LEN_W + 1)'(1024);
      endcase
    end
  end

  // Port state
  logic open_q;
  bn_class_e open_cls_q;
  logic hold_q;
  logic log_gap_q;
  logic [BEAT_CNT_W-1:0] pad_left_q;
  logic [BEAT_CNT_W-1:0] p_resv_q;
  logic [BEAT_IDX_W-1:0] p_idx_q;
  logic hold_release;

  // Readies from registers only
  logic p_space;
  logic p_idle_ready;
  logic np_idle_ready;
  logic cpl_idle_ready;

  assign p_space = (ing.p_hdr_free != '0) && (ing.p_beat_free >= FREE_W'(mps_beats_q));
  assign p_idle_ready = !open_q && !hold_q && !log_gap_q && (pad_left_q == '0) &&
      (ing.peer_held || p_space);
  assign np_idle_ready = !open_q && !hold_q && !log_gap_q && gen_slot.avail &&
      (ing.peer_held || (ing.np_free != '0));
  assign cpl_idle_ready = !open_q && !hold_q && !log_gap_q;

  assign rx.p_ready = !rst && ((open_q && (open_cls_q == CLS_P)) || p_idle_ready);
  assign rx.np_ready = !rst && ((open_q && (open_cls_q == CLS_NP)) || np_idle_ready);
  assign rx.cpl_ready = !rst && cpl_out.ready && ((open_q && (open_cls_q == CLS_CPL)) ||
      cpl_idle_ready);

  // Beats taken at the port
  logic p_take;
  logic np_take;
  logic cpl_take;
  logic take;
  bn_class_e take_cls;
  logic beat_start;
  logic land;

  assign p_take = rx.p_valid && rx.p_ready;
  assign np_take = rx.np_valid && rx.np_ready;
  assign cpl_take = rx.cpl_valid && rx.cpl_ready;
  assign take = p_take || np_take || cpl_take;
  assign take_cls = p_take ? CLS_P : (np_take ? CLS_NP : CLS_CPL);

  // A beat without a start of TLP outside an open TLP is ignored
  assign beat_start = take && !open_q && rx.sop;
  assign land = beat_start || (take && open_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      open_q <= 1'b0;
      open_cls_q <= CLS_P;
    end else if (land) begin
      open_q <= !rx.eop;
      open_cls_q <= take_cls;
    end
  end

  // First-beat decode at the port
  logic [LEN_W:0] port_len;
  logic [2:0] port_fmt;
  logic [4:0] port_type;
  logic [12:2] port_offset;
  logic port_mem_wr;
  logic port_held_reg;
  logic port_cpl_fwd;
  logic [BEAT_CNT_W-1:0] port_resv_beats;

  assign port_len = hdr_len_dw(rx.hdr);
  assign port_offset = hdr_is_4dw(rx.hdr) ? rx.hdr[108:98] : rx.hdr[76:66];
  assign port_fmt = hdr_fmt(rx.hdr);
  assign port_type = hdr_type(rx.hdr);
  assign port_mem_wr = (port_fmt == FMT_3DW_D || port_fmt == FMT_4DW_D) && (port_type == TYPE_MEM);
  assign port_cpl_fwd = (port_fmt == FMT_3DW_ND || port_fmt == FMT_3DW_D) &&
      (port_type == TYPE_CPL);

  // Reserve payload only for a write whose payload can reach the queue
  always_comb begin
    port_resv_beats = '0;
    if (port_mem_wr && (port_len <= mps_dw_q)) begin
      port_resv_beats = BEAT_CNT_W'((port_len + (LEN_W + 1)'(DW_PER_BEAT - 1)) >> BEAT_SHIFT);
    end
  end

  // Local writes to CTRL, 0x010-0x01F and 0x400-0x7FF hold every ready until committed
  assign port_held_reg = (rx.bar == BAR_0) && port_mem_wr && (port_offset[12] == 1'b0) &&
      ((port_offset[11:2] == 10'h002) || (port_offset[11:4] == 8'h01) ||
       (port_offset[11:10] == 2'b01));

  // Admission
  assign ing.p_admit = p_take && beat_start && !ing.peer_held;
  assign ing.p_admit_beats = ing.p_admit ? port_resv_beats : '0;
  assign ing.np_admit = np_take && beat_start && !ing.peer_held;
  assign gen_slot.take = np_take && beat_start;

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_q <= 1'b0;
    end else if (p_take && beat_start && port_held_reg) begin
      hold_q <= 1'b1;
    end else if (regs_cfg.tbl_wr_commit || hold_release) begin
      hold_q <= 1'b0;
    end
  end

  // A forwarded poisoned write is logged by a second header after its own, so
  // leave one cycle free behind a single-beat one.
  always_ff @(posedge clk) begin
    if (rst) begin
      log_gap_q <= 1'b0;
    end else begin
      log_gap_q <= p_take && beat_start && port_mem_wr && hdr_ep(rx.hdr) &&
          (rx.bar == BAR_2 || rx.bar == BAR_4);
    end
  end

  // Payload beat numbering against the reservation
  logic [BEAT_IDX_W-1:0] beat_idx;
  logic [BEAT_CNT_W-1:0] beat_resv;
  logic beat_in_resv;

  assign beat_idx = beat_start ? '0 : p_idx_q;
  assign beat_resv = beat_start ? ing.p_admit_beats : p_resv_q;
  assign beat_in_resv = beat_idx < BEAT_IDX_W'(beat_resv);

  always_ff @(posedge clk) begin
    if (rst) begin
      p_resv_q <= '0;
      p_idx_q  <= '0;
    end else if (p_take && land) begin
      p_resv_q <= beat_resv;
      if (beat_idx != '1) begin
        p_idx_q <= beat_idx + 1'b1;
      end
    end
  end

  // Payload dword count against Length, at the port
  logic [ACC_W-1:0] acc_q;
  logic acc_over_q;
  logic [LEN_W:0] expect_q;
  logic [ACC_W-1:0] acc_sum;
  logic acc_over;
  logic [LEN_W:0] expect_dw;
  logic len_bad;

  assign acc_sum   = (beat_start ? '0 : acc_q) + ACC_W'(rx.dw_count);
  assign acc_over  = (!beat_start && acc_over_q) || acc_sum[ACC_W-1];
  assign expect_dw = beat_start ? (hdr_has_data(rx.hdr) ? port_len : '0) : expect_q;
  assign len_bad   = acc_over || (acc_sum[LEN_W:0] != expect_dw);

  always_ff @(posedge clk) begin
    if (rst) begin
      acc_q <= '0;
      acc_over_q <= 1'b0;
      expect_q <= '0;
    end else if (land) begin
      acc_q <= acc_sum;
      acc_over_q <= acc_over;
      expect_q <= expect_dw;
    end
  end

  // Landing register, on the free-running clock
  logic lnd_valid_q;
  bn_class_e lnd_cls_q;
  logic lnd_sop_q;
  logic lnd_eop_q;
  logic [DATA_W-1:0] lnd_data_q;
  logic [DW_CNT_W-1:0] lnd_dw_count_q;
  logic [HDR_W-1:0] lnd_hdr_q;
  bn_bar_e lnd_bar_q;
  logic lnd_cpl_fwd_q;
  logic lnd_len_bad_q;
  logic lnd_write_q;
  logic lnd_wsop_q;
  logic lnd_weop_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      lnd_valid_q <= 1'b0;
    end else begin
      lnd_valid_q <= land;
    end
  end

  // The landed fields are not reset. Only the landed valid qualifies them, and the first beat
  // that lands after reset opens a TLP and so writes every field in the cycle it raises that
  // valid.
  always_ff @(posedge clk) begin
    if (land) begin
      lnd_cls_q <= take_cls;
      lnd_sop_q <= beat_start;
      lnd_eop_q <= rx.eop;
      lnd_data_q <= rx.data;
      lnd_dw_count_q <= rx.dw_count;
      lnd_len_bad_q <= rx.eop && len_bad;
      lnd_write_q <= p_take && beat_in_resv;
      lnd_wsop_q <= beat_idx == '0;
      lnd_weop_q <= beat_idx == BEAT_IDX_W'(beat_resv - 1'b1);
    end
    if (beat_start) begin
      lnd_hdr_q <= rx.hdr;
      lnd_bar_q <= rx.bar;
      lnd_cpl_fwd_q <= cpl_take && port_cpl_fwd;
    end
  end

  // Pad a posted TLP that ended before its reserved beats
  always_ff @(posedge clk) begin
    if (rst) begin
      pad_left_q <= '0;
    end else if (p_take && land && rx.eop && beat_in_resv &&
                 (beat_idx != BEAT_IDX_W'(beat_resv - 1'b1))) begin
      pad_left_q <= BEAT_CNT_W'(BEAT_IDX_W'(beat_resv) - beat_idx - 1'b1);
    end else if ((pad_left_q != '0) && !(lnd_valid_q && lnd_write_q)) begin
      pad_left_q <= pad_left_q - 1'b1;
    end
  end

  // Posted payload into the reserved queue space
  logic pad_beat;

  assign pad_beat = (pad_left_q != '0) && !(lnd_valid_q && lnd_write_q);
  assign ing.beat_valid = !rst && ((lnd_valid_q && lnd_write_q) || pad_beat);
  assign ing.beat_data = lnd_data_q;
  assign ing.beat_sop = lnd_valid_q && lnd_write_q && lnd_wsop_q;
  assign ing.beat_eop = (lnd_valid_q && lnd_write_q) ? lnd_weop_q : (pad_left_q == 1);

  // Completion beats toward bn_npt
  always_comb begin
    cpl_out.valid = !rst && lnd_valid_q && (lnd_cls_q == CLS_CPL) && lnd_cpl_fwd_q;
    cpl_out.hdr = lnd_hdr_q;
    cpl_out.data = lnd_data_q;
    cpl_out.sop = lnd_sop_q;
    cpl_out.eop = lnd_eop_q;
    cpl_out.dw_count = lnd_dw_count_q;
    cpl_out.meta = '0;
    cpl_out.meta.cls = CLS_CPL;
    cpl_out.meta.route = ROUTE_FWD;
    cpl_out.meta.bar = lnd_bar_q;
    cpl_out.meta.err_kind = ERR_MALFORMED;
    cpl_out.meta.err_valid = lnd_len_bad_q;
  end

  // Request the gated clock and hold off L1 while any stage carries a TLP
  logic dec_busy;

  assign ing_req = lnd_valid_q || (pad_left_q != '0) || dec_busy;

  // Header decode
  bn_rx_dec u_dec (
      .clk            (clk),
      .rst            (rst),
      .regs_cfg       (regs_cfg),
      .mps_dw         (mps_dw_q),
      .mrrs_dw        (mrrs_dw_q),
      .peer_down      (peer_down),
      .peer_quarantine(peer_quarantine),
      .start          (beat_start),
      .start_cls      (take_cls),
      .start_hdr      (rx.hdr),
      .start_data_lo  (rx.data[REG_DATA_W-1:0]),
      .start_bar      (rx.bar),
      .peer_held      (ing.peer_held),
      .start_hold     (p_take && port_held_reg),
      .tlp_end        (land && rx.eop),
      .len_bad        (len_bad),
      .hdr_out        (hdr_out),
      .hold_release   (hold_release),
      .busy           (dec_busy)
  );

  // Own configuration and the upper peer fields are not needed at ingress
  logic unused_cfg;
  assign unused_cfg = ^{cfg, peer_cfg.func_id, peer_cfg.bus_master_en, peer_cfg.ro_en,
                        peer_cfg.ido_en, peer_cfg.tag10_en};

endmodule

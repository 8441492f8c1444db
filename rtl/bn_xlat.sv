// Ingress address translation

module bn_xlat
  import bn_pkg::*;
#(
    parameter int unsigned NUM_SEGS = 32,
    parameter int unsigned NUM_RIDS = 32
) (
    input logic clk,
    input logic rst,
    bn_cfg_if.user regs_cfg,
    bn_hdr_if.dst hdr_in,
    bn_hdr_if.src hdr_out
);

  localparam int unsigned ADDR_W = 64;
  localparam int unsigned PAGE_BITS = 12;
  localparam int unsigned SEG_BITS = $clog2(NUM_SEGS);
  localparam int unsigned SEG_W = (SEG_BITS > 0) ? SEG_BITS : 1;
  localparam int unsigned RID_W = (NUM_RIDS > 1) ? $clog2(NUM_RIDS) : 1;
  localparam int unsigned SHIFT_W = 6;

  // Segment select is a bit field of the offset
  if ((1 << SEG_BITS) != NUM_SEGS) begin : g_seg_count
    $error("NUM_SEGS must be a power of two");
  end

  // Window masks and segment shift, registered from the size fields
  logic [ADDR_W-1:PAGE_BITS] bar2_mask_q;
  logic [ADDR_W-1:PAGE_BITS] bar4_mask_q;
  logic [ADDR_W-1:PAGE_BITS] seg_mask_q;
  logic [SHIFT_W-1:0] seg_shift_q;
  logic [SHIFT_W-1:0] seg_shift;

  // Segments are never smaller than a page
  always_comb begin
    if (regs_cfg.bar4_size_log2 >= SHIFT_W'(PAGE_BITS + SEG_BITS)) begin
      seg_shift = regs_cfg.bar4_size_log2 - SHIFT_W'(SEG_BITS);
    end else begin
      seg_shift = SHIFT_W'(PAGE_BITS);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      bar2_mask_q <= '0;
      bar4_mask_q <= '0;
      seg_mask_q  <= '0;
      seg_shift_q <= SHIFT_W'(PAGE_BITS);
    end else begin
      for (int bit_index = PAGE_BITS; bit_index < ADDR_W; bit_index++) begin
        bar2_mask_q[bit_index] <= SHIFT_W'(bit_index) < regs_cfg.bar2_size_log2;
        bar4_mask_q[bit_index] <= SHIFT_W'(bit_index) < regs_cfg.bar4_size_log2;
        seg_mask_q[bit_index]  <= SHIFT_W'(bit_index) < seg_shift;
      end
      seg_shift_q <= seg_shift;
    end
  end

  // Requester-ID compare, segment index and window offset
  logic in_4dw;
  logic [ADDR_W-1:PAGE_BITS] in_page;
  logic [ADDR_W-1:PAGE_BITS] bar4_offset;
  logic [SEG_W-1:0] seg_number;
  logic in_candidate;

  assign in_4dw = hdr_is_4dw(hdr_in.hdr);
  assign in_page = in_4dw ? {hdr_in.hdr[95:64], hdr_in.hdr[127:108]} : {32'd0, hdr_in.hdr[95:76]};
  assign bar4_offset = in_page & bar4_mask_q;
  assign seg_number = SEG_W'(bar4_offset >> (seg_shift_q - SHIFT_W'(PAGE_BITS)));

  // Only a window request that rx has not already failed may be turned into a UR here
  assign in_candidate = (hdr_in.meta.cls != CLS_CPL) &&
      (hdr_in.meta.bar == BAR_2 || hdr_in.meta.bar == BAR_4) &&
      !(hdr_in.meta.err_valid &&
        (hdr_in.meta.err_kind == ERR_MALFORMED || hdr_in.meta.err_kind == ERR_UR));

  logic s1_valid_q;
  logic [HDR_W-1:0] s1_hdr_q;
  bn_meta_t s1_meta_q;
  logic s1_candidate_q;
  logic [NUM_RIDS-1:0] s1_rid_match_q;
  logic [SEG_W-1:0] s1_seg_q;
  logic [ADDR_W-1:PAGE_BITS] s1_offset_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid_q <= 1'b0;
      s1_hdr_q <= '0;
      s1_meta_q <= '0;
      s1_candidate_q <= 1'b0;
      s1_rid_match_q <= '0;
      s1_seg_q <= '0;
      s1_offset_q <= '0;
    end else begin
      s1_valid_q <= hdr_in.valid;
      s1_hdr_q <= hdr_in.hdr;
      s1_meta_q <= hdr_in.meta;
      s1_candidate_q <= hdr_in.valid && in_candidate;
      for (int rid_index = 0; rid_index < NUM_RIDS; rid_index++) begin
        s1_rid_match_q[rid_index] <= regs_cfg.rid_valid[rid_index] &&
            (regs_cfg.rid_value[rid_index] == hdr_req_id(hdr_in.hdr));
      end
      s1_seg_q <= seg_number;
      if (hdr_in.meta.bar == BAR_2) begin
        s1_offset_q <= in_page & bar2_mask_q;
      end else begin
        s1_offset_q <= bar4_offset & seg_mask_q;
      end
    end
  end

  // Lowest matching entry, base select and low half of the add
  logic rid_hit;
  logic [RID_W-1:0] rid_idx;
  logic [ADDR_W-1:PAGE_BITS] base;
  logic window_en;
  logic xlat_ur;
  logic [32:PAGE_BITS] sum_low;

  always_comb begin
    rid_hit = 1'b0;
    rid_idx = '0;
    for (int rid_index = NUM_RIDS - 1; rid_index >= 0; rid_index--) begin
      if (s1_rid_match_q[rid_index]) begin
        rid_hit = 1'b1;
        rid_idx = RID_W'(rid_index);
      end
    end
  end

  always_comb begin
    if (s1_meta_q.bar == BAR_2) begin
      base = regs_cfg.bar2_xlat;
      window_en = regs_cfg.bar2_en;
    end else begin
      base = regs_cfg.seg_base[s1_seg_q];
      window_en = regs_cfg.bar4_en && regs_cfg.seg_en[s1_seg_q];
    end
  end

  assign xlat_ur = s1_candidate_q &&
      (!regs_cfg.fwd_en || !window_en || (regs_cfg.rid_check_en && !rid_hit));
  assign sum_low = {1'b0, base[31:PAGE_BITS]} + {1'b0, s1_offset_q[31:PAGE_BITS]};

  logic s2_valid_q;
  logic [HDR_W-1:0] s2_hdr_q;
  bn_meta_t s2_meta_q;
  logic [31:PAGE_BITS] s2_sum_low_q;
  logic s2_carry_q;
  logic [ADDR_W-1:32] s2_base_high_q;
  logic [ADDR_W-1:32] s2_offset_high_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid_q <= 1'b0;
      s2_hdr_q <= '0;
      s2_meta_q <= '0;
      s2_sum_low_q <= '0;
      s2_carry_q <= 1'b0;
      s2_base_high_q <= '0;
      s2_offset_high_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_hdr_q <= s1_hdr_q;
      s2_meta_q <= s1_meta_q;
      s2_meta_q.rid_hit <= rid_hit;
      s2_meta_q.rid_idx <= RID_IDX_W'(rid_idx);
      if (xlat_ur) begin
        s2_meta_q.route <= (s1_meta_q.cls == CLS_NP) ? ROUTE_GEN_UR : ROUTE_DROP;
        s2_meta_q.err_valid <= 1'b1;
        s2_meta_q.err_kind <= ERR_UR;
      end
      s2_sum_low_q <= sum_low[31:PAGE_BITS];
      s2_carry_q <= sum_low[32];
      s2_base_high_q <= base[ADDR_W-1:32];
      s2_offset_high_q <= s1_offset_q[ADDR_W-1:32];
    end
  end

  // High half of the add and the 3DW/4DW rewrite
  logic [ADDR_W-1:32] sum_high;
  logic [ ADDR_W-1:0] xlat_addr;

  assign sum_high  = s2_base_high_q + s2_offset_high_q + (ADDR_W - 32)'(s2_carry_q);
  assign xlat_addr = {sum_high, s2_sum_low_q, hdr_addr(s2_hdr_q) [PAGE_BITS-1:0]};

  // A forwarded poisoned write leaves translated and without its error, and a
  // log-only copy as received follows in the next cycle, because the error
  // report must carry the header as received. rx keeps that cycle free.
  logic poisoned_fwd;
  logic log_valid_q;
  logic [HDR_W-1:0] log_hdr_q;
  bn_meta_t log_meta_q;

  assign poisoned_fwd = s2_valid_q && (s2_meta_q.cls == CLS_P) &&
      (s2_meta_q.route == ROUTE_FWD) && s2_meta_q.err_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      hdr_out.valid <= 1'b0;
      hdr_out.hdr <= '0;
      hdr_out.meta <= '0;
      log_valid_q <= 1'b0;
      log_hdr_q <= '0;
      log_meta_q <= '0;
    end else if (log_valid_q) begin
      hdr_out.valid <= 1'b1;
      hdr_out.hdr   <= log_hdr_q;
      hdr_out.meta  <= log_meta_q;
      log_valid_q   <= 1'b0;
    end else begin
      hdr_out.valid <= s2_valid_q;
      hdr_out.meta  <= s2_meta_q;
      if (s2_meta_q.cls != CLS_CPL && s2_meta_q.route == ROUTE_FWD) begin
        hdr_out.hdr <= hdr_with_addr(s2_hdr_q, xlat_addr);
      end else begin
        hdr_out.hdr <= s2_hdr_q;
      end
      log_valid_q <= poisoned_fwd;
      log_hdr_q   <= s2_hdr_q;
      log_meta_q  <= s2_meta_q;
      if (poisoned_fwd) begin
        hdr_out.meta.err_valid <= 1'b0;
        hdr_out.meta.err_kind <= ERR_UR;
        log_meta_q.cls <= CLS_CPL;
        log_meta_q.route <= ROUTE_DROP;
      end
    end
  end

endmodule

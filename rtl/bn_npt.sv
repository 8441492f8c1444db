// Non-posted tracker

module bn_npt
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned NUM_TAGS = 64,
    parameter int unsigned CBUF_BYTES = 32768,
    // Non-posted queue depth toward this side's link, which sizes the refusal queue
    parameter int unsigned NP_DEPTH = 8,
    // Reset value of the CPL_TIMEOUT prescale, which times the post-reset quarantine
    parameter logic [23:0] RESET_PRESCALE = CPL_TIMEOUT_RESET_DEFAULT
) (
    input logic clk,
    input logic rst,
    input logic clk_ing,
    input logic clk_egr,

    bn_cfg_if.user regs_cfg,
    input logic [15:0] func_id,
    input logic link_contain,
    input logic requester_down,

    bn_npt_alloc_if.npt alloc,
    bn_beat_if.dst      cpl_in,
    bn_beat_if.src      cpl_out,

    output logic        quarantine,
    output logic        tags_busy,
    output logic        cpl_held,
    output bn_err_evt_t err,
    output logic        ing_req,
    output logic        egr_req
);

  localparam int unsigned NUM_LINES = CBUF_BYTES * 8 / DATA_W;
  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned LINE_IDX_W = $clog2(NUM_LINES);
  localparam int unsigned PTR_W = LINE_IDX_W + 1;
  localparam int unsigned MAX_READ_LINES = (4096 / LINE_BYTES + 1) * (LINE_BYTES * 8 / DATA_W);
  localparam int unsigned LINE_CNT_W = $clog2(
      ((NUM_LINES > MAX_READ_LINES) ? NUM_LINES : MAX_READ_LINES) + 1
  );
  localparam int unsigned HDR_CNT_W = LINE_CNT_W;
  localparam int unsigned ENTRY_W = 128;
  localparam int unsigned AGE_LIMIT = 8;

  // Reject sizes the pointers and banks cannot represent
  if ((NUM_TAGS & (NUM_TAGS - 1)) != 0 || NUM_TAGS < 4 || NUM_TAGS > MAX_TAGS) begin : g_bad_tags
    $error("bn_npt: NUM_TAGS must be a power of two from 4 to %0d", MAX_TAGS);
  end
  if ((NUM_LINES & (NUM_LINES - 1)) != 0 || NUM_LINES < 4) begin : g_bad_lines
    $error("bn_npt: CBUF_BYTES must give a power-of-two number of lines");
  end
  if (NP_DEPTH < 2) begin : g_bad_np_depth
    $error("bn_npt: NP_DEPTH must be at least 2");
  end
  if (DATA_W < 64 || DATA_W > 512) begin : g_bad_width
    $error("bn_npt: DATA_W must be 64 to 512");
  end

  logic                  tick;
  logic                  refuse_take;
  logic [          95:0] refuse_hdr;
  logic                  refuse_sent;
  logic [     TAG_W-1:0] early_tag;
  logic                  early_busy;
  logic [    BCNT_W-1:0] early_bytes;
  logic [LINE_CNT_W-1:0] early_lines;
  logic [ HDR_CNT_W-1:0] early_hdrs;
  logic [          15:0] early_req_id;
  logic [           9:0] early_orig_tag;
  logic [     TAG_W-1:0] late_tag;
  logic                  late_busy;
  logic                  late_orphan;
  logic                  update_valid;
  logic                  update_end;
  logic [     TAG_W-1:0] update_tag;
  logic [    BCNT_W-1:0] update_bytes;
  logic [LINE_CNT_W-1:0] update_lines;
  logic [ HDR_CNT_W-1:0] update_hdrs;
  logic [LINE_CNT_W-1:0] claim_return;
  logic [LINE_CNT_W-1:0] drain_lines;
  logic                  drain_hdr;
  logic [     PTR_W-1:0] hdr_alloc_ptr;
  logic [     PTR_W-1:0] commit_ptr;
  logic                  synth_valid;
  logic [     TAG_W-1:0] synth_tag;
  logic [     PTR_W-1:0] synth_snap;
  logic                  synth_orphan;
  logic                  synth_pop;
  logic [     TAG_W-1:0] synth_hdr_tag;
  logic [     HDR_W-1:0] synth_hdr;
  logic                  synth_drop_valid;
  logic [     TAG_W-1:0] synth_drop_tag;
  logic                  synth_sent_valid;
  logic [     TAG_W-1:0] synth_sent_tag;
  logic                  timeout_stall;
  logic                  timeout_valid;
  logic [     HDR_W-1:0] timeout_hdr;
  logic                  owed_any;
  logic                  line_wr_valid;
  logic [LINE_IDX_W-1:0] line_wr_idx;
  logic [    DATA_W-1:0] line_wr_data;
  logic                  line_rd_valid;
  logic [LINE_IDX_W-1:0] line_rd_idx;
  logic [    DATA_W-1:0] line_rd_data;
  logic [           1:0] line_bank_free;
  logic                  hdr_wr_valid;
  logic [LINE_IDX_W-1:0] hdr_wr_idx;
  logic [   ENTRY_W-1:0] hdr_wr_data;
  logic                  hdr_rd_valid;
  logic [LINE_IDX_W-1:0] hdr_rd_idx;
  logic [   ENTRY_W-1:0] hdr_rd_data;
  logic [           1:0] hdr_bank_free;
  logic                  unexp_valid;
  logic [     HDR_W-1:0] unexp_hdr;
  logic                  ingress_busy;
  logic                  drain_busy;

  // Timeout reports wait here when an unexpected completion takes the port
  logic [     HDR_W-1:0] held_hdr_q       [2];
  logic [           1:0] held_head_q;
  logic [           1:0] held_tail_q;
  logic                  held_valid;

  bn_npt_timer #(
      .RESET_PRESCALE(RESET_PRESCALE),
      .AGE_LIMIT     (AGE_LIMIT)
  ) u_timer (
      .clk             (clk),
      .rst             (rst),
      .prescale        (regs_cfg.cpl_timeout_prescale),
      .tick            (tick),
      .reset_quarantine(quarantine)
  );

  bn_npt_tags #(
      .DATA_W    (DATA_W),
      .NUM_TAGS  (NUM_TAGS),
      .NUM_LINES (NUM_LINES),
      .LINE_CNT_W(LINE_CNT_W),
      .HDR_CNT_W (HDR_CNT_W),
      .AGE_LIMIT (AGE_LIMIT)
  ) u_tags (
      .clk             (clk),
      .rst             (rst),
      .tick            (tick),
      .link_contain    (link_contain),
      .requester_down  (requester_down),
      .func_id         (func_id),
      .alloc           (alloc),
      .refuse_take     (refuse_take),
      .refuse_hdr      (refuse_hdr),
      .refuse_sent     (refuse_sent),
      .early_tag       (early_tag),
      .early_busy      (early_busy),
      .early_bytes     (early_bytes),
      .early_lines     (early_lines),
      .early_hdrs      (early_hdrs),
      .early_req_id    (early_req_id),
      .early_orig_tag  (early_orig_tag),
      .late_tag        (late_tag),
      .late_busy       (late_busy),
      .late_orphan     (late_orphan),
      .update_valid    (update_valid),
      .update_end      (update_end),
      .update_tag      (update_tag),
      .update_bytes    (update_bytes),
      .update_lines    (update_lines),
      .update_hdrs     (update_hdrs),
      .claim_return    (claim_return),
      .drain_lines     (drain_lines),
      .drain_hdr       (drain_hdr),
      .hdr_alloc_ptr   (hdr_alloc_ptr),
      .synth_valid     (synth_valid),
      .synth_tag       (synth_tag),
      .synth_snap      (synth_snap),
      .synth_orphan    (synth_orphan),
      .synth_pop       (synth_pop),
      .synth_hdr_tag   (synth_hdr_tag),
      .synth_hdr       (synth_hdr),
      .synth_drop_valid(synth_drop_valid),
      .synth_drop_tag  (synth_drop_tag),
      .synth_sent_valid(synth_sent_valid),
      .synth_sent_tag  (synth_sent_tag),
      .timeout_stall   (timeout_stall),
      .timeout_valid   (timeout_valid),
      .timeout_hdr     (timeout_hdr),
      .tags_busy       (tags_busy),
      .owed_any        (owed_any)
  );

  bn_npt_ingress #(
      .DATA_W    (DATA_W),
      .NUM_TAGS  (NUM_TAGS),
      .NUM_LINES (NUM_LINES),
      .LINE_CNT_W(LINE_CNT_W),
      .HDR_CNT_W (HDR_CNT_W),
      .ENTRY_W   (ENTRY_W)
  ) u_ingress (
      .clk           (clk),
      .rst           (rst),
      .clk_ing       (clk_ing),
      .cpl_in        (cpl_in),
      .early_tag     (early_tag),
      .early_busy    (early_busy),
      .early_bytes   (early_bytes),
      .early_lines   (early_lines),
      .early_hdrs    (early_hdrs),
      .early_req_id  (early_req_id),
      .early_orig_tag(early_orig_tag),
      .late_tag      (late_tag),
      .late_busy     (late_busy),
      .late_orphan   (late_orphan),
      .update_valid  (update_valid),
      .update_end    (update_end),
      .update_tag    (update_tag),
      .update_bytes  (update_bytes),
      .update_lines  (update_lines),
      .update_hdrs   (update_hdrs),
      .claim_return  (claim_return),
      .line_wr_valid (line_wr_valid),
      .line_wr_idx   (line_wr_idx),
      .line_wr_data  (line_wr_data),
      .hdr_wr_valid  (hdr_wr_valid),
      .hdr_wr_idx    (hdr_wr_idx),
      .hdr_wr_data   (hdr_wr_data),
      .hdr_alloc_ptr (hdr_alloc_ptr),
      .commit_ptr    (commit_ptr),
      .unexp_valid   (unexp_valid),
      .unexp_hdr     (unexp_hdr),
      .busy          (ingress_busy),
      .ing_req       (ing_req)
  );

  bn_npt_cbuf #(
      .DATA_W   (DATA_W),
      .NUM_LINES(NUM_LINES),
      .ENTRY_W  (ENTRY_W)
  ) u_cbuf (
      .clk           (clk),
      .rst           (rst),
      .line_wr_valid (line_wr_valid),
      .line_wr_idx   (line_wr_idx),
      .line_wr_data  (line_wr_data),
      .line_rd_valid (line_rd_valid),
      .line_rd_idx   (line_rd_idx),
      .line_rd_data  (line_rd_data),
      .line_bank_free(line_bank_free),
      .hdr_wr_valid  (hdr_wr_valid),
      .hdr_wr_idx    (hdr_wr_idx),
      .hdr_wr_data   (hdr_wr_data),
      .hdr_rd_valid  (hdr_rd_valid),
      .hdr_rd_idx    (hdr_rd_idx),
      .hdr_rd_data   (hdr_rd_data),
      .hdr_bank_free (hdr_bank_free)
  );

  bn_npt_drain #(
      .DATA_W      (DATA_W),
      .NUM_TAGS    (NUM_TAGS),
      .NUM_LINES   (NUM_LINES),
      .LINE_CNT_W  (LINE_CNT_W),
      .ENTRY_W     (ENTRY_W),
      .REFUSE_DEPTH(NP_DEPTH)
  ) u_drain (
      .clk             (clk),
      .rst             (rst),
      .clk_egr         (clk_egr),
      .requester_down  (requester_down),
      .refuse_take     (refuse_take),
      .refuse_hdr      (refuse_hdr),
      .refuse_done     (refuse_sent),
      .hdr_alloc_ptr   (hdr_alloc_ptr),
      .commit_ptr      (commit_ptr),
      .hdr_rd_valid    (hdr_rd_valid),
      .hdr_rd_idx      (hdr_rd_idx),
      .hdr_rd_data     (hdr_rd_data),
      .hdr_bank_free   (hdr_bank_free),
      .line_rd_valid   (line_rd_valid),
      .line_rd_idx     (line_rd_idx),
      .line_rd_data    (line_rd_data),
      .line_bank_free  (line_bank_free),
      .drain_lines     (drain_lines),
      .drain_hdr       (drain_hdr),
      .synth_valid     (synth_valid),
      .synth_tag       (synth_tag),
      .synth_snap      (synth_snap),
      .synth_orphan    (synth_orphan),
      .synth_pop       (synth_pop),
      .synth_hdr_tag   (synth_hdr_tag),
      .synth_hdr       (synth_hdr),
      .synth_drop_valid(synth_drop_valid),
      .synth_drop_tag  (synth_drop_tag),
      .synth_sent_valid(synth_sent_valid),
      .synth_sent_tag  (synth_sent_tag),
      .cpl_out         (cpl_out),
      .busy            (drain_busy),
      .egr_req         (egr_req)
  );

  // Report unexpected completions first and hold timeouts behind them
  assign held_valid = (held_head_q != held_tail_q);
  assign timeout_stall = held_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      err <= '0;
      held_head_q <= '0;
      held_tail_q <= '0;
      held_hdr_q[0] <= '0;
      held_hdr_q[1] <= '0;
    end else begin
      err.valid <= 1'b0;
      if (unexp_valid) begin
        err <= '{valid: 1'b1, kind: ERR_UNEXP_CPL, hdr: unexp_hdr};
      end else if (held_valid) begin
        err <= '{valid: 1'b1, kind: ERR_CPL_TIMEOUT, hdr: held_hdr_q[held_head_q[0]]};
        held_head_q <= held_head_q + 2'd1;
      end else if (timeout_valid) begin
        err <= '{valid: 1'b1, kind: ERR_CPL_TIMEOUT, hdr: timeout_hdr};
      end
      if (timeout_valid && (unexp_valid || held_valid)) begin
        held_hdr_q[held_tail_q[0]] <= timeout_hdr;
        held_tail_q <= held_tail_q + 2'd1;
      end
    end
  end

  // Register the held level, because it crosses to the requester side's clock
  always_ff @(posedge clk) begin
    if (rst) begin
      cpl_held <= 1'b0;
    end else begin
      cpl_held <= owed_any || ingress_busy || drain_busy;
    end
  end

endmodule

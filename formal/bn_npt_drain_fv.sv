// Delivery harness of bn_npt

module bn_npt_drain_fv
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned NUM_TAGS = 4,
    parameter int unsigned CBUF_BYTES = 128,
    parameter int unsigned NP_DEPTH = 8,
    // Ready cycles allowed beyond buffer beats, tags and refused reads
    parameter int unsigned SLACK = 32,
    // Property groups: delivery bound, refusals taken at once, cover
    parameter logic [2:0] CHECKS = 3'b001,
    parameter int unsigned COVER_CYCLES = 24
) (
    input logic clk,

    input logic any_alloc,
    input logic [1:0] any_len,
    input logic any_cpl,
    input logic [1:0] any_tag,
    input logic [1:0] any_part,
    input logic any_status_bad,
    input logic any_stray,
    input logic any_out_ready,
    input logic any_contain,
    input logic any_refuse,
    input logic any_sent,
    input logic [1:0] any_sent_tag,
    input logic any_drop,
    input logic [1:0] any_drop_tag
);

  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned NUM_LINES = CBUF_BYTES * 8 / DATA_W;
  localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1);
  localparam int unsigned DELIVERY_BOUND = NUM_LINES + NUM_TAGS + NP_DEPTH + SLACK;
  localparam int unsigned COUNT_W = $clog2(DELIVERY_BOUND + 2);
  localparam int unsigned REFUSED_W = $clog2(NP_DEPTH + 1);

  // Reset for the first cycles. The solver begins from this value.
  /* verilator lint_off PROCASSINIT */
  logic [1:0] start_q = '0;
  /* verilator lint_on PROCASSINIT */
  logic rst;

  always_ff @(posedge clk) begin
    if (start_q != 2'd3) start_q <= start_q + 1'b1;
  end

  assign rst = (start_q != 2'd3);

  bn_cfg_if #(
      .NUM_SEGS(4),
      .NUM_RIDS(4)
  ) regs_cfg ();
  bn_npt_alloc_if alloc ();
  bn_beat_if #(.DATA_W(DATA_W)) cpl_in ();
  bn_beat_if #(.DATA_W(DATA_W)) cpl_out ();

  logic link_contain;
  logic cpl_held;

  // Status, error reports and clock requests take part in no property
  /* verilator lint_off UNUSEDSIGNAL */
  logic quarantine;
  logic tags_busy;
  bn_err_evt_t err;
  logic ing_req;
  logic egr_req;
  /* verilator lint_on UNUSEDSIGNAL */

  bn_npt #(
      .DATA_W        (DATA_W),
      .NUM_TAGS      (NUM_TAGS),
      .CBUF_BYTES    (CBUF_BYTES),
      .NP_DEPTH      (NP_DEPTH),
      .RESET_PRESCALE(24'd1)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .clk_ing       (clk),
      .clk_egr       (clk),
      .regs_cfg      (regs_cfg),
      .func_id       (16'h0100),
      .link_contain  (link_contain),
      .requester_down(1'b0),
      .alloc         (alloc),
      .cpl_in        (cpl_in),
      .cpl_out       (cpl_out),
      .quarantine    (quarantine),
      .tags_busy     (tags_busy),
      .cpl_held      (cpl_held),
      .err           (err),
      .ing_req       (ing_req),
      .egr_req       (egr_req)
  );

  always_comb begin
    regs_cfg.fwd_en = 1'b1;
    regs_cfg.bar2_en = 1'b1;
    regs_cfg.bar4_en = 1'b1;
    regs_cfg.poison_drop = 1'b0;
    regs_cfg.rid_check_en = 1'b0;
    regs_cfg.bar2_xlat = '0;
    regs_cfg.bar2_limit = '0;
    regs_cfg.bar2_size_log2 = 6'd20;
    regs_cfg.bar4_size_log2 = 6'd20;
    regs_cfg.seg_en = '0;
    regs_cfg.seg_base = '0;
    regs_cfg.rid_valid = '0;
    regs_cfg.rid_value = '0;
    regs_cfg.cpl_timeout_prescale = 24'd1;
    regs_cfg.l1_hyst = 8'd1;
    regs_cfg.tbl_wr_commit = 1'b0;
    regs_cfg.rid_tbl_wr = 1'b0;
  end

  // Link down, held once raised
  logic contain_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      contain_q <= 1'b0;
    end else if (any_contain) begin
      contain_q <= 1'b1;
    end
  end

  assign link_contain = contain_q;

  // Reads from bn_ord, held until taken. Under containment every read is
  // refused, one already waiting for a tag included, at most NP_DEPTH in all
  // and with any gaps between them. The refuse run instead refuses reads at any
  // time, as with bus mastering off, and holds a non-posted slot for each
  // refusal until bn_npt reports it sent on, as bn_ord does.
  localparam bit SLOTS = CHECKS[1];

  logic req_valid_q;
  logic refuse_q;
  logic [1:0] req_len_q;
  logic [7:0] req_serial_q;
  logic [REFUSED_W-1:0] refused_q;
  logic [REFUSED_W-1:0] held_q;
  logic [REFUSED_W-1:0] held_next;
  logic refuse_open;
  logic refuse_new;
  logic req_done;
  logic grant;
  logic [TAG_W-1:0] grant_tag;

  assign req_done = alloc.valid && alloc.ready;
  assign grant = req_done && !alloc.refuse;
  assign grant_tag = alloc.tag[TAG_W-1:0];
  assign held_next = held_q + REFUSED_W'(req_done && alloc.refuse) - REFUSED_W'(alloc.refuse_done);
  assign refuse_open = SLOTS ? (held_next < REFUSED_W'(NP_DEPTH)) : (refused_q != REFUSED_W'(NP_DEPTH));
  assign refuse_new = link_contain || (SLOTS && any_refuse);

  always_ff @(posedge clk) begin
    if (rst) begin
      held_q <= '0;
    end else begin
      held_q <= held_next;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      req_valid_q <= 1'b0;
      refuse_q <= 1'b0;
      req_len_q <= '0;
      req_serial_q <= '0;
      refused_q <= '0;
    end else if (!req_valid_q || req_done) begin
      req_valid_q <= any_alloc && (SLOTS ? refuse_open : (!link_contain || refuse_open));
      refuse_q <= refuse_new;
      req_len_q <= any_len;
      req_serial_q <= req_serial_q + 8'(req_done);
      refused_q <= refused_q + REFUSED_W'(link_contain && any_alloc && refuse_open);
    end else if (link_contain && !refuse_q) begin
      refuse_q <= 1'b1;
      refused_q <= refused_q + 1'b1;
    end
  end

  // bn_ord withdraws no read here
  logic ord_cancel;
  logic [TAG_IDX_W-1:0] ord_cancel_tag;

  assign ord_cancel = 1'b0;
  assign ord_cancel_tag = '0;

  `include "bn_fv_tx_reads.svh"

  always_comb begin
    alloc.valid = req_valid_q;
    alloc.refuse = refuse_q;
    alloc.cancel = ord_cancel;
    alloc.cancel_tag = ord_cancel_tag;
    alloc.hdr = '0;
    alloc.hdr[31:24] = 8'h00;
    alloc.hdr[9:0] = {8'd0, req_len_q} + 10'd1;
    alloc.hdr[63:48] = 16'h0100;
    alloc.hdr[47:40] = req_serial_q;
    alloc.hdr[39:36] = (req_len_q == 2'd0) ? 4'h0 : 4'hF;
    alloc.hdr[35:32] = 4'hF;
  end

  // Completer on the link: remaining dwords of every granted tag
  logic [NUM_TAGS-1:0] asked_q;
  logic [2:0] rem_q[NUM_TAGS];
  logic [2:0] part;
  logic [TAG_W-1:0] cpl_tag_sel;
  logic send_cpl;
  logic send_last;

  assign cpl_tag_sel = any_tag[TAG_W-1:0];
  assign part = (3'(any_part) + 3'd1 > rem_q[cpl_tag_sel]) ? rem_q[cpl_tag_sel] :
      3'(any_part) + 3'd1;

  // Answer an asked tag, or send a stray completion. Nothing arrives once the link is down.
  assign send_cpl = !rst && !link_contain && any_cpl && (asked_q[cpl_tag_sel] || any_stray);
  assign send_last = any_status_bad || part == rem_q[cpl_tag_sel];

  always_comb begin
    cpl_in.valid = send_cpl;
    cpl_in.sop   = 1'b1;
    cpl_in.eop   = 1'b1;
    cpl_in.data  = '0;
    cpl_in.meta  = '0;
    if (any_status_bad || !asked_q[cpl_tag_sel]) begin
      cpl_in.hdr = cpl_make(1'b0, CPL_UR, 16'h0200, 12'd4, 16'h0100, 10'(cpl_tag_sel), 7'd0, 10'd0,
                            3'd0, 3'd0);
      cpl_in.dw_count = '0;
    end else begin
      cpl_in.hdr = cpl_make(
        1'b1,
        CPL_SC,
        16'h0200,
        {
          7'd0, rem_q[cpl_tag_sel], 2'b00
        },
        16'h0100,
        10'(cpl_tag_sel),
        7'd0,
        {
          7'd0, part
        },
        3'd0,
        3'd0
      );
      cpl_in.dw_count = DW_CNT_W'(part);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      asked_q <= '0;
      for (int tag = 0; tag < int'(NUM_TAGS); tag++) begin
        rem_q[tag] <= '0;
      end
    end else begin
      if (send_cpl && asked_q[cpl_tag_sel]) begin
        rem_q[cpl_tag_sel] <= rem_q[cpl_tag_sel] - part;
        if (send_last) begin
          asked_q[cpl_tag_sel] <= 1'b0;
        end
      end
      if (grant) begin
        asked_q[grant_tag] <= 1'b1;
        rem_q[grant_tag]   <= 3'(req_len_q) + 3'd1;
      end
      if (link_contain) begin
        asked_q <= '0;
      end
    end
  end

  assign cpl_out.ready = any_out_ready;

  // Count the ready cycles in which an owed completion is still held
  logic [COUNT_W-1:0] owed_ready_q;

  always_ff @(posedge clk) begin
    if (rst || !link_contain) begin
      owed_ready_q <= '0;
    end else if (cpl_out.ready && cpl_held && owed_ready_q != COUNT_W'(DELIVERY_BOUND + 1)) begin
      owed_ready_q <= owed_ready_q + 1'b1;
    end
  end

  // Delivery ends within its bound of such cycles
  always_ff @(posedge clk) begin
    if (CHECKS[0] && !rst) begin
      assert (owed_ready_q <= COUNT_W'(DELIVERY_BOUND));
    end
  end

  // A refused read is taken at once, whatever the output does, and the refusal
  // queue never overflows
  always_ff @(posedge clk) begin
    if (CHECKS[1] && !rst) begin
      if (alloc.valid && alloc.refuse) begin
        assert (alloc.ready);
      end
      if (dut.u_drain.refuse_take) begin
        assert (dut.u_drain.refuse_count_q < REFUSED_W'(NP_DEPTH));
      end
    end
  end

  // A delivery that takes many ready cycles, and a drop report of bn_tx for a busy tag in
  // the cycle of the flush
  localparam logic [2:0] TAG_BUSY = 3'd1;
  logic contain_seen_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      contain_seen_q <= 1'b0;
    end else begin
      contain_seen_q <= link_contain;
    end
  end

  always_ff @(posedge clk) begin
    if (CHECKS[2] && !rst) begin
      cover (owed_ready_q == COUNT_W'(COVER_CYCLES) && cpl_held);
      cover (alloc.tx_cancel && link_contain && !contain_seen_q &&
             dut.u_tags.state_q[tx_cancel_tag_q] == TAG_BUSY);
    end
  end

endmodule

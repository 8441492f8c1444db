// Proof harness of bn_npt

module bn_npt_fv
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned NUM_TAGS = 4,
    parameter int unsigned CBUF_BYTES = 128,
    parameter bit CONTAIN = 1'b0,
    parameter bit COVER = 1'b0,
    parameter int unsigned FREE_BOUND = 28,
    // One cycle of the slack is the register on cpl_held
    parameter int unsigned DRAIN_SLACK = 5,
    // Property groups: tag ownership, return bound
    parameter logic [1:0] CHECKS = 2'b11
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
    input logic any_cancel,
    input logic [TAG_IDX_W-1:0] any_cancel_tag,
    input logic any_sent,
    input logic [1:0] any_sent_tag,
    input logic any_drop,
    input logic [1:0] any_drop_tag
);

  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned NUM_LINES = CBUF_BYTES * 8 / DATA_W;
  localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1);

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
    end else if (CONTAIN && any_contain) begin
      contain_q <= 1'b1;
    end
  end

  assign link_contain = contain_q;

  // Read requests from bn_ord, held until granted
  logic req_valid_q;
  logic [1:0] req_len_q;
  logic [7:0] req_serial_q;
  logic grant;
  logic [TAG_W-1:0] grant_tag;

  assign grant = alloc.valid && alloc.ready && !alloc.refuse;
  assign grant_tag = alloc.tag[TAG_W-1:0];

  always_ff @(posedge clk) begin
    if (rst) begin
      req_valid_q <= 1'b0;
      req_len_q <= '0;
      req_serial_q <= '0;
    end else if (!req_valid_q || (alloc.valid && alloc.ready)) begin
      req_valid_q <= any_alloc && !link_contain;
      req_len_q <= any_len;
      req_serial_q <= req_serial_q + 8'(alloc.valid && alloc.ready);
    end
  end

  // Reads withdrawn in bn_ord, any tag in any cycle
  logic ord_cancel;
  logic [TAG_IDX_W-1:0] ord_cancel_tag;

  assign ord_cancel = any_cancel;
  assign ord_cancel_tag = any_cancel_tag;

  `include "bn_fv_tx_reads.svh"

  always_comb begin
    alloc.valid = req_valid_q;
    alloc.refuse = 1'b0;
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
  logic [NUM_TAGS-1:0] owned_q;
  logic [NUM_TAGS-1:0] asked_q;
  logic [2:0] rem_q[NUM_TAGS];
  logic [2:0] part;
  logic [TAG_W-1:0] cpl_tag_sel;
  logic send_cpl;
  logic send_last;

  assign cpl_tag_sel = any_tag[TAG_W-1:0];
  assign part = (3'(any_part) + 3'd1 > rem_q[cpl_tag_sel]) ? rem_q[cpl_tag_sel] :
      3'(any_part) + 3'd1;

  // Answer an asked tag, or send a stray completion for a tag never asked
  assign send_cpl = !rst && !link_contain && any_cpl &&
      (asked_q[cpl_tag_sel] || (any_stray && !owned_q[cpl_tag_sel]));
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

  // Tag ownership: every tag starts quarantined after reset
  logic end_push;
  logic release_push;
  logic [TAG_W-1:0] end_tag;
  logic [TAG_W-1:0] release_tag;

  assign end_push = dut.u_tags.end_push;
  assign end_tag = dut.u_tags.update_tag;
  assign release_push = dut.u_tags.release_valid;
  assign release_tag = dut.u_tags.release_tag;

  always_ff @(posedge clk) begin
    if (rst) begin
      owned_q <= '1;
    end else begin
      if (end_push) owned_q[end_tag] <= 1'b0;
      if (release_push) owned_q[release_tag] <= 1'b0;
      if (grant) owned_q[grant_tag] <= 1'b1;
    end
  end

  // A tag is granted only from the free list and freed exactly once
  always_ff @(posedge clk) begin
    if (!rst && CHECKS[0]) begin
      if (grant) begin
        assert (!owned_q[grant_tag]);
      end
      if (end_push) begin
        assert (owned_q[end_tag]);
      end
      if (release_push) begin
        assert (owned_q[release_tag]);
      end
      if (end_push && release_push) begin
        assert (end_tag != release_tag);
      end
    end
  end

  // Owned and free tags add up to NUM_TAGS
  logic [TAG_W:0] owned_count;
  logic [TAG_W:0] free_count;

  always_comb begin
    owned_count = '0;
    for (int tag = 0; tag < int'(NUM_TAGS); tag++) begin
      owned_count = owned_count + (TAG_W + 1)'(owned_q[tag]);
    end
  end

  assign free_count = dut.u_tags.free_tail_q - dut.u_tags.free_head_q;

  always_ff @(posedge clk) begin
    if (!rst && CHECKS[0]) begin
      assert (owned_count + free_count == (TAG_W + 1)'(NUM_TAGS));
    end
  end

  // Induction invariants: a tag is owned exactly when its state is not free,
  // and the free list holds every free tag once, in its valid slots
  localparam logic [2:0] TAG_FREE = 3'd0;
  logic [TAG_W:0] free_state_count;
  logic [TAG_W-1:0] listed[NUM_TAGS];

  always_comb begin
    free_state_count = '0;
    for (int tag = 0; tag < int'(NUM_TAGS); tag++) begin
      free_state_count = free_state_count +
          (TAG_W + 1)'(dut.u_tags.state_q[tag] == TAG_FREE);
    end
    for (int pos = 0; pos < int'(NUM_TAGS); pos++) begin
      listed[pos] = dut.u_tags.free_list_q[TAG_W'(dut.u_tags.free_head_q) + TAG_W'(pos)];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst && CHECKS[0]) begin
      assert (free_state_count == free_count);
      for (int tag = 0; tag < int'(NUM_TAGS); tag++) begin
        assert (owned_q[tag] == (dut.u_tags.state_q[tag] != TAG_FREE));
      end
      for (int pos = 0; pos < int'(NUM_TAGS); pos++) begin
        if ((TAG_W + 1)'(pos) < free_count) begin
          assert (dut.u_tags.state_q[listed[pos]] == TAG_FREE);
          for (int other = 0; other < pos; other++) begin
            assert (listed[pos] != listed[other]);
          end
        end
      end
    end
  end

  // With the output always taken, every owned tag returns within its bound of its grant or of
  // the departure of its read
  logic [7:0] owned_age_q[NUM_TAGS];
  logic fair_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      fair_q <= 1'b1;
    end else if (!any_out_ready) begin
      fair_q <= 1'b0;
    end
  end

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_age
    always_ff @(posedge clk) begin
      if (rst || !owned_q[tag] || (grant && grant_tag == TAG_W'(tag)) ||
          (send_read && send_tag == TAG_W'(tag))) begin
        owned_age_q[tag] <= '0;
      end else if (owned_age_q[tag] != 8'hFF) begin
        owned_age_q[tag] <= owned_age_q[tag] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst && fair_q && !CONTAIN && CHECKS[1]) begin
        assert (owned_age_q[tag] <= 8'(FREE_BOUND));
      end
    end
  end

  // A read that left times out no sooner than AGE_LIMIT - 1 ticks later, one tick a cycle here
  localparam logic [2:0] TAG_BUSY = 3'd1;
  localparam logic [2:0] TAG_PEND = 3'd2;
  localparam int unsigned AGE_LIMIT = 8;
  logic [NUM_TAGS-1:0] left_q;
  logic [NUM_TAGS-1:0] was_busy_q;
  logic [7:0] since_left_q[NUM_TAGS];

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_left
    always_ff @(posedge clk) begin
      if (rst) begin
        left_q[tag] <= 1'b0;
        was_busy_q[tag] <= 1'b0;
        since_left_q[tag] <= '0;
      end else begin
        was_busy_q[tag] <= (dut.u_tags.state_q[tag] == TAG_BUSY);
        if (send_read && send_tag == TAG_W'(tag)) begin
          left_q[tag] <= 1'b1;
          since_left_q[tag] <= '0;
        end else begin
          if (grant && grant_tag == TAG_W'(tag)) left_q[tag] <= 1'b0;
          if (since_left_q[tag] != 8'hFF) since_left_q[tag] <= since_left_q[tag] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst && CHECKS[1] && was_busy_q[tag] && dut.u_tags.state_q[tag] == TAG_PEND &&
          !dut.u_tags.cause_ur_q[tag] && left_q[tag]) begin
        assert (since_left_q[tag] >= 8'(AGE_LIMIT - 1));
      end
    end
  end

  // A read that bn_tx drops at least a cycle before its tag times out ends with the UR
  // completion of the cancel, never with a timeout
  logic [NUM_TAGS-1:0] dropped_q;

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_dropped
    always_ff @(posedge clk) begin
      if (rst || (grant && grant_tag == TAG_W'(tag))) begin
        dropped_q[tag] <= 1'b0;
      end else if (drop_read && drop_tag == TAG_W'(tag) && dut.u_tags.state_q[tag] == TAG_BUSY &&
                   dut.u_tags.age_q[tag] != 4'(AGE_LIMIT)) begin
        dropped_q[tag] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst && CHECKS[1] && dropped_q[tag] && dut.u_tags.state_q[tag] == TAG_PEND) begin
        assert (dut.u_tags.cause_ur_q[tag]);
      end
    end
  end

  // Delivery after link down within stored lines plus NUM_TAGS ready cycles
  logic [7:0] ready_cycles_q;

  always_ff @(posedge clk) begin
    if (rst || !link_contain) begin
      ready_cycles_q <= '0;
    end else if (cpl_out.ready && ready_cycles_q != 8'hFF) begin
      ready_cycles_q <= ready_cycles_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (CONTAIN && !rst && ready_cycles_q > 8'(NUM_LINES + NUM_TAGS + DRAIN_SLACK)) begin
      assert (!cpl_held);
    end
  end

  // A tag ended by its completion
  logic ended_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      ended_q <= 1'b0;
    end else if (end_push) begin
      ended_q <= 1'b1;
    end
  end

  // Traffic: every tag and buffer line in use at once, a tag ended by its
  // completion and granted again, the free list index wrapped, and a drop
  // report of bn_tx in the cycle its tag times out and in the cycle after
  if (COVER) begin : g_cover
    logic [3:0] grants_q;
    logic all_owned_q;

    always_ff @(posedge clk) begin
      if (rst) begin
        grants_q <= '0;
        all_owned_q <= 1'b0;
      end else begin
        if (grant && grants_q != 4'hF) grants_q <= grants_q + 1'b1;
        if (free_count == '0) all_owned_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst) begin
        cover (all_owned_q && dut.u_tags.free_lines_q == '0);
        cover (ended_q && grant);
        cover (grants_q >= 4'(NUM_TAGS + 1));
        cover (send_read && dut.u_tags.age_q[send_tag] == 4'(AGE_LIMIT));
        cover (tx_cancel_q && dut.u_tags.state_q[tx_cancel_tag_q] == TAG_BUSY &&
               dut.u_tags.age_q[tx_cancel_tag_q] == 4'(AGE_LIMIT));
        cover (tx_cancel_q && dut.u_tags.state_q[tx_cancel_tag_q] == TAG_PEND &&
               !dut.u_tags.cause_ur_q[tx_cancel_tag_q]);
      end
    end
  end

endmodule

// Completion drain toward the requester

module bn_npt_drain
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned NUM_TAGS = 64,
    parameter int unsigned NUM_LINES = 512,
    parameter int unsigned LINE_CNT_W = 12,
    parameter int unsigned ENTRY_W = 128,
    parameter int unsigned REFUSE_DEPTH = 8,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned LINE_IDX_W = $clog2(NUM_LINES),
    localparam int unsigned PTR_W = LINE_IDX_W + 1,
    localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1)
) (
    input logic clk,
    input logic rst,
    input logic clk_egr,
    input logic requester_down,

    // Refused reads
    input  logic        refuse_take,
    input  logic [95:0] refuse_hdr,
    output logic        refuse_done,

    // Stored completions
    input  logic [     PTR_W-1:0] hdr_alloc_ptr,
    input  logic [     PTR_W-1:0] commit_ptr,
    output logic                  hdr_rd_valid,
    output logic [LINE_IDX_W-1:0] hdr_rd_idx,
    input  logic [   ENTRY_W-1:0] hdr_rd_data,
    input  logic [           1:0] hdr_bank_free,
    output logic                  line_rd_valid,
    output logic [LINE_IDX_W-1:0] line_rd_idx,
    input  logic [    DATA_W-1:0] line_rd_data,
    input  logic [           1:0] line_bank_free,
    output logic [LINE_CNT_W-1:0] drain_lines,
    output logic                  drain_hdr,

    // Synthesized completions
    input  logic             synth_valid,
    input  logic [TAG_W-1:0] synth_tag,
    input  logic [PTR_W-1:0] synth_snap,
    input  logic             synth_orphan,
    output logic             synth_pop,
    output logic [TAG_W-1:0] synth_hdr_tag,
    input  logic [HDR_W-1:0] synth_hdr,
    output logic             synth_drop_valid,
    output logic [TAG_W-1:0] synth_drop_tag,
    output logic             synth_sent_valid,
    output logic [TAG_W-1:0] synth_sent_tag,

    bn_beat_if.src cpl_out,

    // Status
    output logic busy,
    output logic egr_req
);

  localparam int unsigned DW_PER_BEAT = DATA_W / DW_BITS;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_PTR_W = 2;
  localparam int unsigned REFUSE_IDX_W = $clog2(REFUSE_DEPTH);
  localparam int unsigned REFUSE_CNT_W = $clog2(REFUSE_DEPTH + 1);
  localparam int unsigned PREFETCH_DEPTH = 2;

  // Requester departure
  logic                    req_down_q;
  logic                    rise;

  // Refused reads waiting for their UR completion
  logic [            95:0] refuse_q        [  REFUSE_DEPTH];
  logic [REFUSE_IDX_W-1:0] refuse_rp_q;
  logic [REFUSE_IDX_W-1:0] refuse_wp_q;
  logic [REFUSE_CNT_W-1:0] refuse_count_q;
  logic                    refuse_valid;
  logic                    refuse_pop;
  logic                    refuse_turn_q;
  logic                    refuse_first;

  // Header prefetch
  logic [     ENTRY_W-1:0] prefetch_q      [PREFETCH_DEPTH];
  logic [             1:0] prefetch_head_q;
  logic [             1:0] prefetch_tail_q;
  logic                    prefetch_busy_q;
  logic [       PTR_W-1:0] fetch_ptr_q;
  logic [             2:0] prefetch_count;
  logic                    prefetch_valid;
  logic                    prefetch_pop;
  // The entry's top bits are spare
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     ENTRY_W-1:0] head_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       HDR_W-1:0] head_hdr;
  logic [  LINE_CNT_W-1:0] head_lines;
  logic [    DW_CNT_W-1:0] head_last_dw;

  // Issue stage
  logic                    streaming_q;
  logic [  LINE_CNT_W-1:0] beats_left_q;
  logic [       HDR_W-1:0] cur_hdr_q;
  logic [    DW_CNT_W-1:0] cur_last_dw_q;
  logic                    cur_stale_q;
  logic [       PTR_W-1:0] line_rp_q;
  logic [       PTR_W-1:0] drain_ptr_q;
  logic                    purging_q;
  logic [       PTR_W-1:0] purge_end_q;
  logic                    credit;
  logic                    synth_eligible;
  logic                    purge_now;
  logic                    bank_ok;
  logic                    issue;
  logic                    issue_read;
  logic                    issue_sop;
  logic                    issue_eop;
  logic [    DW_CNT_W-1:0] issue_dw;
  logic [       HDR_W-1:0] issue_hdr;
  logic                    issue_synth;
  logic                    issue_stale;
  logic                    entry_start;
  logic                    entry_discard;
  logic                    start_stream;

  // Read data stage
  logic                    d1_valid_q;
  logic                    d1_read_q;
  logic                    d1_sop_q;
  logic                    d1_eop_q;
  logic [    DW_CNT_W-1:0] d1_dw_q;
  logic [       HDR_W-1:0] d1_hdr_q;
  logic                    d1_synth_q;
  logic [       TAG_W-1:0] d1_tag_q;
  logic                    d1_stale_q;

  // Output queue
  logic [      DATA_W-1:0] out_data_q      [     OUT_DEPTH];
  logic [       HDR_W-1:0] out_hdr_q       [     OUT_DEPTH];
  logic                    out_sop_q       [     OUT_DEPTH];
  logic                    out_eop_q       [     OUT_DEPTH];
  logic [    DW_CNT_W-1:0] out_dw_q        [     OUT_DEPTH];
  logic                    out_stale_q     [     OUT_DEPTH];
  logic                    out_synth_q     [     OUT_DEPTH];
  logic [       TAG_W-1:0] out_tag_q       [     OUT_DEPTH];
  logic [   OUT_PTR_W-1:0] out_wp_q;
  logic [   OUT_PTR_W-1:0] out_rp_q;
  logic [   OUT_PTR_W-1:0] out_count_q;
  logic                    out_mid_q;
  logic                    out_show;
  logic                    out_drop;
  logic                    out_take;
  logic                    out_pop;

  function automatic logic [OUT_PTR_W-1:0] out_next(input logic [OUT_PTR_W-1:0] ptr);
    return (ptr == OUT_PTR_W'(OUT_DEPTH - 1)) ? '0 : ptr + OUT_PTR_W'(1);
  endfunction

  function automatic logic [REFUSE_IDX_W-1:0] refuse_next(input logic [REFUSE_IDX_W-1:0] ptr);
    return (ptr == REFUSE_IDX_W'(REFUSE_DEPTH - 1)) ? '0 : ptr + REFUSE_IDX_W'(1);
  endfunction

  // Note the requester leaving
  assign rise = requester_down && !req_down_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      req_down_q <= 1'b0;
    end else begin
      req_down_q <= requester_down;
    end
  end

  // Refused reads, dropped when their requester leaves
  // A kept refusal holds its non-posted slot of bn_ord until it leaves here, so the queue never
  // holds more than NP_DEPTH entries and takes every refusal at once. Leaving is reported only
  // while the requester is up, because bn_ord returns every held slot when it goes down.
  assign refuse_valid = (refuse_count_q != '0);
  assign refuse_done  = refuse_pop && !requester_down;

  always_ff @(posedge clk) begin
    if (rst) begin
      refuse_rp_q <= '0;
      refuse_wp_q <= '0;
      refuse_count_q <= '0;
      for (int index = 0; index < REFUSE_DEPTH; index++) begin
        refuse_q[index] <= '0;
      end
    end else if (requester_down) begin
      refuse_rp_q <= refuse_wp_q;
      refuse_count_q <= '0;
    end else begin
      if (refuse_take) begin
        refuse_q[refuse_wp_q] <= refuse_hdr;
        refuse_wp_q <= refuse_next(refuse_wp_q);
      end
      if (refuse_pop) begin
        refuse_rp_q <= refuse_next(refuse_rp_q);
      end
      refuse_count_q <= refuse_count_q + REFUSE_CNT_W'(refuse_take) - REFUSE_CNT_W'(refuse_pop);
    end
  end

  // Prefetch committed headers ahead of the issue stage
  assign prefetch_count = 3'(prefetch_tail_q - prefetch_head_q);
  assign prefetch_valid = (prefetch_count != '0);
  assign head_entry = prefetch_q[prefetch_head_q[0]];
  assign head_hdr = {32'd0, head_entry[95:0]};
  assign head_lines = head_entry[96+:LINE_CNT_W];
  assign head_last_dw = head_entry[96+LINE_CNT_W+:DW_CNT_W];
  assign hdr_rd_idx = fetch_ptr_q[LINE_IDX_W-1:0];
  assign hdr_rd_valid = (fetch_ptr_q != commit_ptr) && hdr_bank_free[fetch_ptr_q[0]] &&
                        ((prefetch_count + 3'(prefetch_busy_q) - 3'(prefetch_pop)) < 3'(PREFETCH_DEPTH));

  always_ff @(posedge clk) begin
    if (rst) begin
      prefetch_head_q <= '0;
      prefetch_tail_q <= '0;
      prefetch_busy_q <= 1'b0;
      fetch_ptr_q <= '0;
      for (int index = 0; index < PREFETCH_DEPTH; index++) begin
        prefetch_q[index] <= '0;
      end
    end else begin
      prefetch_busy_q <= hdr_rd_valid;
      if (hdr_rd_valid) begin
        fetch_ptr_q <= fetch_ptr_q + PTR_W'(1);
      end
      if (prefetch_busy_q) begin
        prefetch_q[prefetch_tail_q[0]] <= hdr_rd_data;
        prefetch_tail_q <= prefetch_tail_q + 2'd1;
      end
      if (prefetch_pop) begin
        prefetch_head_q <= prefetch_head_q + 2'd1;
      end
    end
  end

  // Choose the next TLP at a boundary, synthesized ones only in their place in arrival order
  assign credit = (3'(out_count_q) + 3'(d1_valid_q)) < 3'(OUT_DEPTH);
  assign synth_eligible = synth_valid && (synth_snap == drain_ptr_q);
  assign purge_now = purging_q && (drain_ptr_q != purge_end_q);
  assign bank_ok = line_bank_free[line_rp_q[0]];

  always_comb begin
    issue = 1'b0;
    issue_read = 1'b0;
    issue_sop = 1'b0;
    issue_eop = 1'b0;
    issue_dw = '0;
    issue_hdr = cur_hdr_q;
    issue_synth = 1'b0;
    synth_pop = 1'b0;
    synth_drop_valid = 1'b0;
    refuse_pop = 1'b0;
    prefetch_pop = 1'b0;
    entry_start = 1'b0;
    entry_discard = 1'b0;
    start_stream = 1'b0;
    if (streaming_q) begin
      if (credit && bank_ok) begin
        issue = 1'b1;
        issue_read = 1'b1;
        issue_eop = (beats_left_q == LINE_CNT_W'(1));
        issue_dw = issue_eop ? cur_last_dw_q : DW_CNT_W'(DW_PER_BEAT);
      end
    end else if (synth_eligible && !refuse_first) begin
      if (synth_orphan) begin
        synth_pop = 1'b1;
        synth_drop_valid = 1'b1;
      end else if (credit) begin
        issue = 1'b1;
        issue_sop = 1'b1;
        issue_eop = 1'b1;
        issue_synth = 1'b1;
        synth_pop = 1'b1;
      end
    end else if (refuse_first) begin
      if (credit) begin
        issue = 1'b1;
        issue_sop = 1'b1;
        issue_eop = 1'b1;
        issue_hdr = {32'd0, refuse_q[refuse_rp_q]};
        refuse_pop = 1'b1;
      end
    end else if (prefetch_valid) begin
      if (purge_now) begin
        prefetch_pop  = 1'b1;
        entry_start   = 1'b1;
        entry_discard = 1'b1;
      end else if (head_lines == '0) begin
        if (credit) begin
          issue = 1'b1;
          issue_sop = 1'b1;
          issue_eop = 1'b1;
          issue_hdr = head_hdr;
          prefetch_pop = 1'b1;
          entry_start = 1'b1;
        end
      end else if (credit && bank_ok) begin
        issue = 1'b1;
        issue_read = 1'b1;
        issue_sop = 1'b1;
        issue_eop = (head_lines == LINE_CNT_W'(1));
        issue_dw = issue_eop ? head_last_dw : DW_CNT_W'(DW_PER_BEAT);
        issue_hdr = head_hdr;
        prefetch_pop = 1'b1;
        entry_start = 1'b1;
        start_stream = !issue_eop;
      end
    end
  end

  // Alternate refusals with the other completions at TLP boundaries
  assign refuse_first = refuse_valid && (refuse_turn_q || !(synth_eligible || prefetch_valid));

  always_ff @(posedge clk) begin
    if (rst) begin
      refuse_turn_q <= 1'b0;
    end else if (refuse_pop) begin
      refuse_turn_q <= 1'b0;
    end else if (issue && issue_sop) begin
      refuse_turn_q <= 1'b1;
    end
  end

  assign issue_stale = (streaming_q && cur_stale_q) || rise;
  assign synth_drop_tag = synth_tag;
  assign line_rd_valid = issue_read;
  assign line_rd_idx = line_rp_q[LINE_IDX_W-1:0];
  assign drain_lines = issue_read ? LINE_CNT_W'(1) : entry_discard ? head_lines : '0;
  assign drain_hdr = entry_start;

  always_ff @(posedge clk) begin
    if (rst) begin
      streaming_q <= 1'b0;
      beats_left_q <= '0;
      cur_hdr_q <= '0;
      cur_last_dw_q <= '0;
      cur_stale_q <= 1'b0;
      line_rp_q <= '0;
      drain_ptr_q <= '0;
      purging_q <= 1'b0;
      purge_end_q <= '0;
    end else begin
      if (start_stream) begin
        streaming_q <= 1'b1;
        beats_left_q <= head_lines - LINE_CNT_W'(1);
        cur_hdr_q <= head_hdr;
        cur_last_dw_q <= head_last_dw;
        cur_stale_q <= rise;
      end else if (streaming_q && issue) begin
        beats_left_q <= beats_left_q - LINE_CNT_W'(1);
        streaming_q  <= !issue_eop;
        cur_stale_q  <= cur_stale_q || rise;
      end else if (rise) begin
        cur_stale_q <= 1'b1;
      end
      line_rp_q   <= line_rp_q + PTR_W'(drain_lines);
      drain_ptr_q <= drain_ptr_q + PTR_W'(entry_start);

      // Discard every entry stored before the requester left
      if (rise) begin
        purging_q   <= 1'b1;
        purge_end_q <= hdr_alloc_ptr;
      end else if (purging_q && (drain_ptr_q + PTR_W'(entry_start)) == purge_end_q) begin
        purging_q <= 1'b0;
      end
    end
  end

  // Read data stage
  always_ff @(posedge clk) begin
    if (rst) begin
      d1_valid_q <= 1'b0;
      d1_read_q <= 1'b0;
      d1_sop_q <= 1'b0;
      d1_eop_q <= 1'b0;
      d1_dw_q <= '0;
      d1_hdr_q <= '0;
      d1_synth_q <= 1'b0;
      d1_tag_q <= '0;
      d1_stale_q <= 1'b0;
    end else begin
      d1_valid_q <= issue;
      if (issue) begin
        d1_read_q <= issue_read;
        d1_sop_q <= issue_sop;
        d1_eop_q <= issue_eop;
        d1_dw_q <= issue_dw;
        d1_hdr_q <= issue_hdr;
        d1_synth_q <= issue_synth;
        d1_tag_q <= synth_tag;
        d1_stale_q <= issue_stale;
      end
    end
  end

  assign synth_hdr_tag = d1_tag_q;

  // Output queue, control on the free-running clock
  assign out_show = (out_count_q != '0) && (!out_stale_q[out_rp_q] || out_mid_q);
  assign out_drop = (out_count_q != '0) && out_stale_q[out_rp_q] && !out_mid_q;
  assign out_take = out_show && cpl_out.ready;
  assign out_pop = out_take || out_drop;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_wp_q <= '0;
      out_rp_q <= '0;
      out_count_q <= '0;
      out_mid_q <= 1'b0;
      for (int index = 0; index < OUT_DEPTH; index++) begin
        out_sop_q[index] <= 1'b0;
        out_eop_q[index] <= 1'b0;
        out_dw_q[index] <= '0;
        out_stale_q[index] <= 1'b0;
        out_synth_q[index] <= 1'b0;
        out_tag_q[index] <= '0;
      end
    end else begin
      if (d1_valid_q) begin
        out_sop_q[out_wp_q] <= d1_sop_q;
        out_eop_q[out_wp_q] <= d1_eop_q;
        out_dw_q[out_wp_q] <= d1_dw_q;
        out_stale_q[out_wp_q] <= d1_stale_q;
        out_synth_q[out_wp_q] <= d1_synth_q;
        out_tag_q[out_wp_q] <= d1_tag_q;
        out_wp_q <= out_next(out_wp_q);
      end
      if (rise) begin
        for (int index = 0; index < OUT_DEPTH; index++) begin
          out_stale_q[index] <= 1'b1;
        end
      end
      if (out_pop) begin
        out_rp_q <= out_next(out_rp_q);
      end
      out_count_q <= out_count_q + OUT_PTR_W'(d1_valid_q) - OUT_PTR_W'(out_pop);
      if (out_take) begin
        out_mid_q <= !out_eop_q[out_rp_q];
      end
    end
  end

  // Wide output registers on the gated clock
  always_ff @(posedge clk_egr) begin
    if (d1_valid_q) begin
      out_data_q[out_wp_q] <= d1_read_q ? line_rd_data : '0;
      out_hdr_q[out_wp_q]  <= d1_synth_q ? synth_hdr : d1_hdr_q;
    end
  end

  assign egr_req = d1_valid_q;

  assign cpl_out.valid = out_show;
  assign cpl_out.hdr = out_hdr_q[out_rp_q];
  assign cpl_out.data = out_data_q[out_rp_q];
  assign cpl_out.sop = out_sop_q[out_rp_q];
  assign cpl_out.eop = out_eop_q[out_rp_q];
  assign cpl_out.dw_count = out_dw_q[out_rp_q];

  always_comb begin
    cpl_out.meta = '0;
    cpl_out.meta.cls = CLS_CPL;
    cpl_out.meta.route = ROUTE_FWD;
    cpl_out.meta.bar = BAR_NONE;
    cpl_out.meta.orig_req_id = cpl_req_id(out_hdr_q[out_rp_q]);
    cpl_out.meta.orig_tag = cpl_tag(out_hdr_q[out_rp_q]);
  end

  assign synth_sent_valid = out_pop && out_synth_q[out_rp_q];
  assign synth_sent_tag = out_tag_q[out_rp_q];

  assign busy = prefetch_valid || prefetch_busy_q || streaming_q || d1_valid_q || (out_count_q != '0) ||
                refuse_valid || (drain_ptr_q != hdr_alloc_ptr);

endmodule

// Bridge tag table and buffer accounting

module bn_npt_tags
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned NUM_TAGS = 64,
    parameter int unsigned NUM_LINES = 512,
    parameter int unsigned LINE_CNT_W = 12,
    parameter int unsigned HDR_CNT_W = 10,
    parameter int unsigned AGE_LIMIT = 8,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned PTR_W = $clog2(NUM_LINES) + 1
) (
    input logic clk,
    input logic rst,
    input logic tick,
    input logic link_contain,
    input logic requester_down,
    input logic [15:0] func_id,

    // Allocation
    bn_npt_alloc_if.npt alloc,
    output logic refuse_take,
    output logic [95:0] refuse_hdr,

    // Match read, early stage
    input logic [TAG_W-1:0] early_tag,
    output logic early_busy,
    output logic [BCNT_W-1:0] early_bytes,
    output logic [LINE_CNT_W-1:0] early_lines,
    output logic [HDR_CNT_W-1:0] early_hdrs,
    output logic [15:0] early_req_id,
    output logic [9:0] early_orig_tag,

    // Match check and update, late stage
    input logic [TAG_W-1:0] late_tag,
    output logic late_busy,
    output logic late_orphan,
    input logic update_valid,
    input logic update_end,
    input logic [TAG_W-1:0] update_tag,
    input logic [BCNT_W-1:0] update_bytes,
    input logic [LINE_CNT_W-1:0] update_lines,
    input logic [HDR_CNT_W-1:0] update_hdrs,

    // Space returned by the buffer
    input logic [LINE_CNT_W-1:0] claim_return,
    input logic [LINE_CNT_W-1:0] drain_lines,
    input logic drain_hdr,
    input logic [PTR_W-1:0] hdr_alloc_ptr,

    // Synthesized completions
    output logic synth_valid,
    output logic [TAG_W-1:0] synth_tag,
    output logic [PTR_W-1:0] synth_snap,
    output logic synth_orphan,
    input logic synth_pop,
    input logic [TAG_W-1:0] synth_hdr_tag,
    output logic [HDR_W-1:0] synth_hdr,
    input logic synth_drop_valid,
    input logic [TAG_W-1:0] synth_drop_tag,
    input logic synth_sent_valid,
    input logic [TAG_W-1:0] synth_sent_tag,

    // Timeout reports
    input logic timeout_stall,
    output logic timeout_valid,
    output logic [HDR_W-1:0] timeout_hdr,

    // Status
    output logic tags_busy,
    output logic owed_any
);

  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1);
  localparam int unsigned CHUNK_DW = LINE_BYTES / 4;
  localparam int unsigned BEATS_PER_CHUNK = LINE_BYTES * 8 / DATA_W;
  localparam int unsigned CHUNK_SHIFT = $clog2(BEATS_PER_CHUNK);

  typedef logic [AGE_W-1:0] age_t;

  typedef enum logic [2:0] {
    TAG_FREE,
    TAG_BUSY,
    TAG_PEND,
    TAG_OWED,
    TAG_QUAR,
    TAG_DONE
  } tag_state_e;

  // Per-tag state, one array per field
  tag_state_e                  state_q          [NUM_TAGS];
  logic                        orphan_q         [NUM_TAGS];
  logic                        cause_ur_q       [NUM_TAGS];
  logic       [    BCNT_W-1:0] bytes_q          [NUM_TAGS];
  logic       [LINE_CNT_W-1:0] lines_q          [NUM_TAGS];
  logic       [ HDR_CNT_W-1:0] hdrs_q           [NUM_TAGS];
  logic       [          15:0] req_id_q         [NUM_TAGS];
  logic       [           9:0] orig_tag_q       [NUM_TAGS];
  logic       [           6:0] end_lo_q         [NUM_TAGS];
  logic       [           2:0] tc_q             [NUM_TAGS];
  logic       [           2:0] attr_q           [NUM_TAGS];

  // Tag ages, kept as a packed array outside the tag arrays
  age_t       [  NUM_TAGS-1:0] age_q;
  logic       [  NUM_TAGS-1:0] age_step;
  logic       [  NUM_TAGS-1:0] age_clear;

  // Free list and synthesized-completion queue
  logic       [     TAG_W-1:0] free_list_q      [NUM_TAGS];
  logic       [       TAG_W:0] free_head_q;
  logic       [       TAG_W:0] free_tail_q;
  logic       [     TAG_W-1:0] synth_fifo_tag_q [NUM_TAGS];
  logic       [     PTR_W-1:0] synth_fifo_snap_q[NUM_TAGS];
  logic       [       TAG_W:0] synth_head_q;
  logic       [       TAG_W:0] synth_tail_q;

  // Buffer space not reserved by any tag, and space on its way back
  logic       [LINE_CNT_W-1:0] free_lines_q;
  logic       [ HDR_CNT_W-1:0] free_hdrs_q;
  logic       [LINE_CNT_W-1:0] return_lines_q;
  logic       [ HDR_CNT_W-1:0] return_hdrs_q;

  // Request decode
  // Only the low address bits set the chunk count
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [          63:0] req_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [       LEN_W:0] req_len;
  logic       [    BCNT_W-1:0] req_bytes;
  logic       [           3:0] req_first_be;
  logic       [          15:0] req_id;
  logic       [           9:0] req_tag;
  logic       [           2:0] req_tc;
  logic       [           1:0] req_first_skip;
  logic       [           6:0] req_first_lo;
  logic       [           6:0] req_end_lo;
  logic       [          11:0] req_chunk_end;
  logic       [ HDR_CNT_W-1:0] need_hdrs;
  logic       [LINE_CNT_W-1:0] need_lines;
  logic       [           2:0] req_attr;
  logic                        free_avail;
  logic                        grant;
  // A completion header has no fourth dword
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [     HDR_W-1:0] refuse_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Encoders
  logic       [  NUM_TAGS-1:0] pend_vec;
  logic       [  NUM_TAGS-1:0] pend_pick;
  logic       [  NUM_TAGS-1:0] done_vec;
  logic       [  NUM_TAGS-1:0] done_pick;
  logic       [     TAG_W-1:0] release_tag;
  logic                        release_valid;
  logic                        pend_fire;
  logic                        e2_valid_q;
  logic       [     TAG_W-1:0] e2_tag_q;
  logic       [     TAG_W-1:0] pend_tag;
  logic                        end_push;
  logic       [       TAG_W:0] release_slot;
  logic       [  NUM_TAGS-1:0] cancel_hit;
  logic       [  NUM_TAGS-1:0] sent_hit;
  logic                        busy_any;

  // Decode the request
  assign req_addr = hdr_addr(alloc.hdr);
  assign req_len = hdr_len_dw(alloc.hdr);
  assign req_first_be = hdr_first_be(alloc.hdr);
  assign req_id = hdr_req_id(alloc.hdr);
  assign req_tag = hdr_req_tag(alloc.hdr);
  assign req_tc = hdr_tc(alloc.hdr);
  assign req_attr = {hdr_ido(alloc.hdr), alloc.hdr[13:12]};
  assign req_bytes = read_byte_count(req_len, req_first_be, hdr_last_be(alloc.hdr));
  assign req_first_skip = req_first_be[0] ? 2'd0 : req_first_be[1] ? 2'd1 :
                          req_first_be[2] ? 2'd2 : req_first_be[3] ? 2'd3 : 2'd0;
  assign req_first_lo = {req_addr[6:2], req_first_skip};
  assign req_end_lo = req_first_lo + req_bytes[6:0];

  // Reserve one line per 64-byte chunk the read touches, scaled to the bus width
  assign req_chunk_end = 12'(req_addr[5:2]) + 12'(req_len) + 12'(CHUNK_DW - 1);
  assign need_hdrs = HDR_CNT_W'(req_chunk_end >> $clog2(CHUNK_DW));
  assign need_lines = LINE_CNT_W'(need_hdrs) << CHUNK_SHIFT;

  // Grant a tag only with its worst-case space
  assign free_avail = (free_head_q != free_tail_q);
  assign alloc.tag = TAG_IDX_W'(free_list_q[free_head_q[TAG_W-1:0]]);
  always_comb begin
    if (rst) begin
      alloc.ready = 1'b0;
    end else if (alloc.refuse) begin
      // The refused read's own slot in bn_ord holds its place in the drain's queue
      alloc.ready = 1'b1;
    end else begin
      alloc.ready = free_avail && (free_lines_q >= need_lines) && (free_hdrs_q >= need_hdrs);
    end
  end
  assign grant = alloc.valid && alloc.ready && !alloc.refuse;
  assign refuse_take = alloc.valid && alloc.ready && alloc.refuse;
  assign refuse_full = cpl_make(
      1'b0, CPL_UR, 16'd0, req_bytes[11:0], req_id, req_tag, req_first_lo, 10'd0, req_tc, req_attr
  );
  assign refuse_hdr = refuse_full[95:0];

  // Read ports
  assign early_busy = (state_q[early_tag] == TAG_BUSY);
  assign early_bytes = bytes_q[early_tag];
  assign early_lines = lines_q[early_tag];
  assign early_hdrs = hdrs_q[early_tag];
  assign early_req_id = req_id_q[early_tag];
  assign early_orig_tag = orig_tag_q[early_tag];
  assign late_busy = (state_q[late_tag] == TAG_BUSY);
  assign late_orphan = orphan_q[late_tag] || requester_down;

  // Build the header of a synthesized completion
  function automatic logic [HDR_W-1:0] synth_header(input logic [TAG_W-1:0] tag);
    return cpl_make(
        1'b0,
        cause_ur_q[tag] ? CPL_UR : CPL_CA,
        16'd0,
        bytes_q[tag][11:0],
        req_id_q[tag],
        orig_tag_q[tag],
        end_lo_q[tag] - bytes_q[tag][6:0],
        10'd0,
        tc_q[tag],
        attr_q[tag]
    );
  endfunction

  assign synth_hdr = synth_header(synth_hdr_tag);

  // Pick one owed tag and one tag leaving quarantine per cycle
  always_comb begin
    for (int index = 0; index < NUM_TAGS; index++) begin
      pend_vec[index] = (state_q[index] == TAG_PEND);
      done_vec[index] = (state_q[index] == TAG_DONE);
    end
  end

  // Keep the lowest set bit, with a log-depth prefix OR rather than a carry chain
  function automatic logic [NUM_TAGS-1:0] lowest_one(input logic [NUM_TAGS-1:0] vector);
    logic [NUM_TAGS-1:0] below;
    below = vector << 1;
    for (int shift = 1; shift < NUM_TAGS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return vector & ~below;
  endfunction

  assign pend_fire = (pend_vec != '0) && !timeout_stall;
  assign pend_pick = pend_fire ? lowest_one(pend_vec) : '0;
  assign done_pick = lowest_one(done_vec);
  assign release_valid = (done_vec != '0);

  always_comb begin
    pend_tag = '0;
    release_tag = '0;
    for (int index = 0; index < NUM_TAGS; index++) begin
      if (pend_pick[index]) pend_tag = pend_tag | TAG_W'(index);
      if (done_pick[index]) release_tag = release_tag | TAG_W'(index);
    end
  end

  // Per-tag state
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int index = 0; index < NUM_TAGS; index++) begin
        state_q[index] <= TAG_QUAR;
        orphan_q[index] <= 1'b0;
        cause_ur_q[index] <= 1'b0;
        bytes_q[index] <= '0;
        lines_q[index] <= '0;
        hdrs_q[index] <= '0;
        req_id_q[index] <= '0;
        orig_tag_q[index] <= '0;
        end_lo_q[index] <= '0;
        tc_q[index] <= '0;
        attr_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NUM_TAGS; index++) begin
        // Orphan every outstanding tag while the requester is away
        if (requester_down && (state_q[index] == TAG_BUSY || state_q[index] == TAG_PEND ||
                               state_q[index] == TAG_OWED)) begin
          orphan_q[index] <= 1'b1;
        end

        unique case (state_q[index])
          TAG_FREE: begin
            if (grant && free_list_q[free_head_q[TAG_W-1:0]] == TAG_W'(index)) begin
              state_q[index] <= TAG_BUSY;
              orphan_q[index] <= requester_down;
              bytes_q[index] <= req_bytes;
              lines_q[index] <= need_lines;
              hdrs_q[index] <= need_hdrs;
              req_id_q[index] <= req_id;
              orig_tag_q[index] <= req_tag;
              end_lo_q[index] <= req_end_lo;
              tc_q[index] <= req_tc;
              attr_q[index] <= req_attr;
            end
          end
          TAG_BUSY: begin
            // A completion matched in the cycle of a timeout wins, and only its remainder times out
            if (update_valid && update_tag == TAG_W'(index)) begin
              bytes_q[index] <= update_bytes;
              lines_q[index] <= update_end ? '0 : update_lines;
              hdrs_q[index]  <= update_end ? '0 : update_hdrs;
            end
            // A read taken at the port in the cycle its tag reaches the limit has left, so it
            // stays outstanding with a fresh age
            if (update_valid && update_end && update_tag == TAG_W'(index)) begin
              state_q[index] <= TAG_FREE;
            end else if (link_contain || cancel_hit[index]) begin
              state_q[index] <= TAG_PEND;
              cause_ur_q[index] <= 1'b1;
            end else if (age_q[index] == AGE_W'(AGE_LIMIT) && !sent_hit[index]) begin
              state_q[index] <= TAG_PEND;
              cause_ur_q[index] <= 1'b0;
            end
          end
          TAG_PEND: begin
            if (pend_pick[index]) begin
              state_q[index] <= TAG_OWED;
            end
          end
          TAG_OWED: begin
            if (e2_valid_q && e2_tag_q == TAG_W'(index)) begin
              lines_q[index] <= '0;
              hdrs_q[index]  <= '0;
            end
            if ((synth_drop_valid && synth_drop_tag == TAG_W'(index)) ||
                (synth_sent_valid && synth_sent_tag == TAG_W'(index))) begin
              state_q[index] <= TAG_QUAR;
            end
          end
          TAG_QUAR: begin
            if (age_q[index] == AGE_W'(AGE_LIMIT)) begin
              state_q[index] <= TAG_DONE;
            end
          end
          TAG_DONE: begin
            if (done_pick[index]) begin
              state_q[index] <= TAG_FREE;
            end
          end
          default: state_q[index] <= TAG_QUAR;
        endcase
      end
    end
  end

  // Match reads withdrawn before they left, from bn_ord or from bn_tx, and reads taken at the port
  always_comb begin
    for (int index = 0; index < NUM_TAGS; index++) begin
      cancel_hit[index] = (alloc.cancel && alloc.cancel_tag == TAG_IDX_W'(index)) ||
                          (alloc.tx_cancel && alloc.tx_cancel_tag == TAG_IDX_W'(index));
      sent_hit[index] = alloc.tx_sent && alloc.tx_sent_tag == TAG_IDX_W'(index);
    end
  end

  // Publish the tags a held read may still leave with. A tag that times out or is flushed at
  // the end of this cycle is left out already, so a held read is stopped at the same edge as
  // its tag leaves use.
  always_comb begin
    alloc.tag_live = '0;
    for (int index = 0; index < NUM_TAGS; index++) begin
      alloc.tag_live[index] = (state_q[index] == TAG_BUSY) && !link_contain &&
                              (age_q[index] != AGE_W'(AGE_LIMIT));
    end
  end

  // Advance ages on the common tick, and clear them when a tag is granted, when its read leaves
  // at the port, or when it enters quarantine
  always_comb begin
    for (int index = 0; index < NUM_TAGS; index++) begin
      age_step[index] = tick && (state_q[index] == TAG_BUSY || state_q[index] == TAG_QUAR) &&
                        age_q[index] != AGE_W'(AGE_LIMIT);
      age_clear[index] = (state_q[index] == TAG_FREE && grant &&
                          free_list_q[free_head_q[TAG_W-1:0]] == TAG_W'(index)) ||
                         (state_q[index] == TAG_BUSY && sent_hit[index]) ||
                         (state_q[index] == TAG_OWED &&
                          ((synth_drop_valid && synth_drop_tag == TAG_W'(index)) ||
                           (synth_sent_valid && synth_sent_tag == TAG_W'(index))));
    end
  end

  // Reset the ages ahead of the counter logic
  // Inside the tag arrays, synthesis folded the reset into the arrays' write enables and the
  // increment, and the netlist then held some age bits unknown through reset in a four-state
  // simulator, so the ages keep a register of their own.
  always_ff @(posedge clk) begin
    if (rst) begin
      age_q <= '0;
    end else begin
      for (int index = 0; index < NUM_TAGS; index++) begin
        if (age_clear[index]) begin
          age_q[index] <= '0;
        end else if (age_step[index]) begin
          age_q[index] <= age_q[index] + AGE_W'(1);
        end
      end
    end
  end

  // Return the lines of a flushed or timed-out tag one cycle after it is picked
  always_ff @(posedge clk) begin
    if (rst) begin
      e2_valid_q <= 1'b0;
      e2_tag_q   <= '0;
    end else begin
      e2_valid_q <= pend_fire;
      e2_tag_q   <= pend_tag;
    end
  end

  // Report a timeout with the requester ID and tag that the read carried on this side's link
  assign timeout_valid = e2_valid_q && !cause_ur_q[e2_tag_q];
  assign timeout_hdr = cpl_with_ids(synth_header(e2_tag_q), 16'd0, func_id, 10'(e2_tag_q));

  // Free list, refilled by ended tags and by tags leaving quarantine
  assign end_push = update_valid && update_end;
  assign release_slot = free_tail_q + (TAG_W + 1)'(end_push);

  always_ff @(posedge clk) begin
    if (rst) begin
      free_head_q <= '0;
      free_tail_q <= '0;
      for (int index = 0; index < NUM_TAGS; index++) begin
        free_list_q[index] <= '0;
      end
    end else begin
      if (end_push) begin
        free_list_q[free_tail_q[TAG_W-1:0]] <= update_tag;
      end
      if (release_valid) begin
        free_list_q[release_slot[TAG_W-1:0]] <= release_tag;
      end
      free_tail_q <= release_slot + (TAG_W + 1)'(release_valid);
      if (grant) begin
        free_head_q <= free_head_q + (TAG_W + 1)'(1);
      end
    end
  end

  // Synthesized-completion queue, ordered behind the stored entries of its tag
  always_ff @(posedge clk) begin
    if (rst) begin
      synth_head_q <= '0;
      synth_tail_q <= '0;
      for (int index = 0; index < NUM_TAGS; index++) begin
        synth_fifo_tag_q[index]  <= '0;
        synth_fifo_snap_q[index] <= '0;
      end
    end else begin
      if (e2_valid_q) begin
        synth_fifo_tag_q[synth_tail_q[TAG_W-1:0]] <= e2_tag_q;
        synth_fifo_snap_q[synth_tail_q[TAG_W-1:0]] <= hdr_alloc_ptr;
        synth_tail_q <= synth_tail_q + (TAG_W + 1)'(1);
      end
      if (synth_pop) begin
        synth_head_q <= synth_head_q + (TAG_W + 1)'(1);
      end
    end
  end

  assign synth_valid = (synth_head_q != synth_tail_q);
  assign synth_tag = synth_fifo_tag_q[synth_head_q[TAG_W-1:0]];
  assign synth_snap = synth_fifo_snap_q[synth_head_q[TAG_W-1:0]];
  assign synth_orphan = orphan_q[synth_tag] || requester_down;

  // Unreserved space, where a completion's return waits a cycle to keep the match stage short
  always_ff @(posedge clk) begin
    if (rst) begin
      free_lines_q <= LINE_CNT_W'(NUM_LINES);
      free_hdrs_q <= HDR_CNT_W'(NUM_LINES);
      return_lines_q <= '0;
      return_hdrs_q <= '0;
    end else begin
      return_lines_q <= (end_push ? update_lines : '0) + claim_return;
      return_hdrs_q <= end_push ? update_hdrs : '0;
      free_lines_q <= free_lines_q - (grant ? need_lines : '0) + return_lines_q +
                      (e2_valid_q ? lines_q[e2_tag_q] : '0) + drain_lines;
      free_hdrs_q <= free_hdrs_q - (grant ? need_hdrs : '0) + return_hdrs_q +
                     (e2_valid_q ? hdrs_q[e2_tag_q] : '0) + HDR_CNT_W'(drain_hdr);
    end
  end

  // Status
  always_comb begin
    busy_any = 1'b0;
    owed_any = e2_valid_q || synth_valid;
    for (int index = 0; index < NUM_TAGS; index++) begin
      if (state_q[index] == TAG_BUSY) busy_any = 1'b1;
      if (state_q[index] == TAG_PEND || state_q[index] == TAG_OWED) owed_any = 1'b1;
    end
  end

  // Register the busy level, because it also crosses to the requester side's clock
  always_ff @(posedge clk) begin
    if (rst) begin
      tags_busy <= 1'b0;
    end else begin
      tags_busy <= busy_any;
    end
  end

endmodule

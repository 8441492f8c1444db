// Flat bn_npt_tags shell for equivalence runs

module bn_npt_tags_eqy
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
    input logic alloc_valid,
    input logic alloc_refuse,
    input logic [HDR_W-1:0] alloc_hdr,
    output logic alloc_ready,
    output logic [TAG_IDX_W-1:0] alloc_tag,
    output logic refuse_take,
    output logic [95:0] refuse_hdr,
    input logic refuse_sent,
    output logic alloc_refuse_done,

    // Live tags, and cancels and takes of granted reads
    output logic [MAX_TAGS-1:0] alloc_tag_live,
    input logic alloc_cancel,
    input logic [TAG_IDX_W-1:0] alloc_cancel_tag,
    input logic alloc_tx_cancel,
    input logic [TAG_IDX_W-1:0] alloc_tx_cancel_tag,
    input logic alloc_tx_sent,
    input logic [TAG_IDX_W-1:0] alloc_tx_sent_tag,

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

  bn_npt_alloc_if alloc ();

  assign alloc.valid = alloc_valid;
  assign alloc.refuse = alloc_refuse;
  assign alloc.hdr = alloc_hdr;
  assign alloc_ready = alloc.ready;
  assign alloc_tag = alloc.tag;
  assign alloc_refuse_done = alloc.refuse_done;
  assign alloc_tag_live = alloc.tag_live;
  assign alloc.cancel = alloc_cancel;
  assign alloc.cancel_tag = alloc_cancel_tag;
  assign alloc.tx_cancel = alloc_tx_cancel;
  assign alloc.tx_cancel_tag = alloc_tx_cancel_tag;
  assign alloc.tx_sent = alloc_tx_sent;
  assign alloc.tx_sent_tag = alloc_tx_sent_tag;

  bn_npt_tags #(
      .DATA_W    (DATA_W),
      .NUM_TAGS  (NUM_TAGS),
      .NUM_LINES (NUM_LINES),
      .LINE_CNT_W(LINE_CNT_W),
      .HDR_CNT_W (HDR_CNT_W),
      .AGE_LIMIT (AGE_LIMIT)
  ) u_tags (
      .alloc(alloc.npt),
      .*
  );

endmodule

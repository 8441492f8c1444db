// Non-posted read half

module bn_ord_rd_np
  import bn_pkg::*;
#(
    parameter int unsigned NP_DEPTH = 8,
    parameter int unsigned GEN_W = 2,
    localparam int unsigned META_W = $bits(bn_meta_t),
    localparam int unsigned NP_ENTRY_W = HDR_W + META_W + GEN_W,
    localparam int unsigned NP_IDX_W = $clog2(NP_DEPTH),
    localparam int unsigned NP_CW = $clog2(NP_DEPTH) + 1
) (
    input logic clk,
    input logic rst,
    input logic side_rst,
    input logic stopping,

    // Queue
    input  logic [     NP_CW-1:0] published,
    input  logic [     NP_CW-1:0] arrived,
    output logic                  hdr_re,
    output logic [  NP_IDX_W-1:0] hdr_raddr,
    input  logic [NP_ENTRY_W-1:0] hdr_rdata,
    output logic [  NP_IDX_W-1:0] head_idx,
    input  logic                  head_cleared,
    output logic                  retire,
    output logic [     NP_CW-1:0] slot_free,

    // Tag grant and peer response slot
    output logic                 alloc_valid,
    input  logic                 alloc_ready,
    output logic                 alloc_refuse,
    output logic [    HDR_W-1:0] alloc_hdr,
    input  logic [TAG_IDX_W-1:0] alloc_tag,
    input  logic                 refuse_done,
    input  logic                 slot_avail,
    output logic                 slot_take,

    // Held reads withdrawn before they leave
    input  logic [ MAX_TAGS-1:0] tag_live,
    output logic                 cancel,
    output logic [TAG_IDX_W-1:0] cancel_tag,
    input  logic                 int_drop,

    // Non-posted stream toward bn_tx
    output logic                 out_valid,
    input  logic                 out_ready,
    output logic     [HDR_W-1:0] out_hdr,
    output bn_meta_t             out_meta,

    // Egress state
    input logic [CRED_HDR_W-1:0] nph_avail,
    input logic                  contain,
    input logic                  bus_master_en,
    input logic                  requester_down,
    input logic [     GEN_W-1:0] down_gen,

    output logic idle,
    output logic busy
);

  typedef enum logic [1:0] {
    NP_EMPTY = 2'd0,
    NP_HEAD  = 2'd1,
    NP_ALLOC = 2'd2
  } np_state_e;

  np_state_e state_q;
  logic [NP_CW-1:0] fetched_q;
  logic [NP_CW-1:0] retired_q;
  logic [NP_CW-1:0] retired_next;
  logic [NP_IDX_W-1:0] fetch_idx_q;
  logic [NP_IDX_W-1:0] head_idx_q;
  logic refuse_q;
  logic out_valid_q;
  logic [NP_CW-1:0] held_q;
  logic out_dead_q;
  logic [NP_CW-1:0] spare_q;
  logic cancel_q;
  logic [TAG_IDX_W-1:0] cancel_tag_q;

  logic [HDR_W-1:0] head_hdr;
  bn_meta_t head_meta;
  logic [GEN_W-1:0] head_gen;
  logic [GEN_W-1:0] out_gen_q;
  logic [NP_CW-1:0] discard_left_q;
  logic requester_down_q;
  logic head_internal;
  logic discarding;
  logic discard;
  logic start_int;
  logic start_alloc;
  logic granted;
  logic load;
  logic refuse_now;
  logic keep;
  logic out_internal;
  logic withdraw;
  logic lost;
  logic spare_use;

  assign {head_gen, head_meta, head_hdr} = hdr_rdata;
  assign head_internal = (head_meta.route == ROUTE_INT);
  assign refuse_now = contain || !bus_master_en;

  // Discard the entries of a requester that went down
  // Each entry carries the link-down count of its admission, so an entry whose header was still on
  // its way at the down is caught however late it arrives, even if this clock stopped through the
  // down. The level and the entries queued at its rising edge cover a reset of the requester,
  // which the count does not see. A tag request is withdrawn too, so that no tag is granted to a
  // read that is never sent.
  assign discarding = (head_gen != down_gen) || requester_down || (discard_left_q != '0);
  assign discard = (state_q == NP_HEAD || state_q == NP_ALLOC) && discarding;

  // Start an internal read on a peer slot, a forwarded one on a tag grant
  assign start_int = (state_q == NP_HEAD) && !discard && head_cleared && !stopping &&
      !out_valid_q && head_internal && (slot_avail || spare_q != '0);
  assign start_alloc = (state_q == NP_HEAD) && !discard && head_cleared && !stopping &&
      !out_valid_q && !head_internal && (refuse_now || nph_avail != '0);
  assign granted = alloc_valid && alloc_ready;
  assign load = start_int || (granted && !refuse_q);

  assign retire = discard || start_int || granted;
  assign retired_next = retired_q + NP_CW'(retire);

  // Fetch the next header as the head retires
  assign hdr_re = (state_q == NP_EMPTY || retire) && (arrived != fetched_q);
  assign hdr_raddr = fetch_idx_q;
  assign head_idx = head_idx_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      state_q <= NP_EMPTY;
      fetched_q <= '0;
      retired_q <= '0;
      fetch_idx_q <= '0;
      head_idx_q <= '0;
      discard_left_q <= '0;
      requester_down_q <= 1'b0;
      refuse_q <= 1'b0;
    end else begin
      requester_down_q <= requester_down;
      retired_q <= retired_next;

      if (hdr_re) begin
        fetched_q <= fetched_q + 1'b1;
        fetch_idx_q <= (fetch_idx_q == NP_IDX_W'(NP_DEPTH - 1)) ? '0 : fetch_idx_q + 1'b1;
        head_idx_q <= fetch_idx_q;
        state_q <= NP_HEAD;
      end else if (retire) begin
        state_q <= NP_EMPTY;
      end else if (start_alloc) begin
        state_q  <= NP_ALLOC;
        refuse_q <= refuse_now;
      end else if (state_q == NP_ALLOC && refuse_now) begin
        // Refuse a read still waiting for a tag, because the tags of a link that went down
        // stay quarantined for longer than containment may take.
        refuse_q <= 1'b1;
      end

      if (requester_down && !requester_down_q) begin
        discard_left_q <= published - retired_next;
      end else if (retire && discard_left_q != '0) begin
        discard_left_q <= discard_left_q - 1'b1;
      end
    end
  end

  // Return slots for admission
  // A read refused toward a requester that is up keeps its slot until bn_npt has sent its UR
  // completion on, so bn_npt's refusal queue never needs more than NP_DEPTH entries. bn_npt drops
  // its refusals when the requester goes down, and every held slot returns in that cycle.
  assign keep = granted && refuse_q && !requester_down;
  assign slot_free = NP_CW'(retire && !keep) + NP_CW'(refuse_done) + (requester_down ? held_q : '0);

  always_ff @(posedge clk) begin
    if (rst || requester_down) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + NP_CW'(keep) - NP_CW'(refuse_done);
    end
  end

  // Tag request, held until granted
  assign alloc_valid = (state_q == NP_ALLOC) && !discarding;
  assign alloc_refuse = refuse_q;
  assign alloc_hdr = head_hdr;
  assign slot_take = start_int && !spare_use;

  // Output stage
  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid_q <= 1'b0;
      out_hdr <= '0;
      out_meta <= '0;
      out_gen_q <= '0;
    end else if (load) begin
      out_valid_q <= 1'b1;
      out_hdr <= head_hdr;
      out_meta <= head_meta;
      out_gen_q <= head_gen;
      if (!head_internal) begin
        out_meta.bridge_tag <= alloc_tag;
      end
    end else if (out_ready || withdraw) begin
      out_valid_q <= 1'b0;
    end
  end

  // Withdraw a held read once its requester is down or was down since, or a forwarded one whose
  // tag left use
  assign out_internal = (out_meta.route == ROUTE_INT);
  assign withdraw = out_valid_q &&
      (requester_down || (out_gen_q != down_gen) || (!out_internal && out_dead_q));
  assign out_valid = out_valid_q && !withdraw;

  // Keep the tag check sticky, because a timed-out tag can be granted again later
  always_ff @(posedge clk) begin
    if (rst || load) begin
      out_dead_q <= 1'b0;
    end else if (out_valid_q && !out_internal && !tag_live[out_meta.bridge_tag]) begin
      out_dead_q <= 1'b1;
    end
  end

  // Return the tag of a read that is withdrawn or lost in a held reset while still in use
  // These registers and the spare count below are cleared only by this side's own reset, so a
  // read dropped by a held reset of this half is still reported.
  assign lost = withdraw || (rst && out_valid && !out_ready);

  always_ff @(posedge clk) begin
    if (side_rst) begin
      cancel_q <= 1'b0;
      cancel_tag_q <= '0;
    end else begin
      cancel_q <= lost && !out_internal && tag_live[out_meta.bridge_tag];
      cancel_tag_q <= out_meta.bridge_tag;
    end
  end

  assign cancel = cancel_q;
  assign cancel_tag = cancel_tag_q;

  // Reuse the peer response slots of discarded internal reads
  // The giver counts a slot until it sends the answer, so a slot whose read never reaches the
  // giver stays with this half.
  assign spare_use = start_int && (spare_q != '0);

  always_ff @(posedge clk) begin
    if (side_rst) begin
      spare_q <= '0;
    end else begin
      spare_q <= spare_q + NP_CW'(int_drop) + NP_CW'(lost && out_internal) - NP_CW'(spare_use);
    end
  end

  assign idle = !out_valid_q && (state_q != NP_ALLOC);
  assign busy = (published != retired_q) || !idle;

endmodule

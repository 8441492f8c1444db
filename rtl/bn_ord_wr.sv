// Posted and non-posted write half

module bn_ord_wr
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned P_HDR_DEPTH = 8,
    parameter int unsigned P_DATA_BEATS = 16,
    parameter int unsigned NP_DEPTH = 8,
    parameter int unsigned SEQ_W = 5,
    parameter int unsigned GEN_W = 2,
    parameter int unsigned QUIET_CYCLES = 2 * (MAX_PAYLOAD_BYTES * 8 / DATA_W) + 16,
    localparam int unsigned CNT_W = 8,
    localparam int unsigned BEAT_CNT_W = $clog2(MAX_PAYLOAD_BYTES * 8 / DATA_W + 1),
    localparam int unsigned META_W = $bits(bn_meta_t),
    localparam int unsigned P_ENTRY_W = HDR_W + META_W + BEAT_CNT_W,
    localparam int unsigned NP_ENTRY_W = HDR_W + META_W + GEN_W,
    localparam int unsigned PH_IDX_W = $clog2(P_HDR_DEPTH),
    localparam int unsigned PD_IDX_W = $clog2(P_DATA_BEATS),
    localparam int unsigned NP_IDX_W = $clog2(NP_DEPTH),
    localparam int unsigned PH_CW = $clog2(P_HDR_DEPTH) + 1,
    localparam int unsigned PD_CW = $clog2(P_DATA_BEATS) + 1,
    localparam int unsigned NP_CW = $clog2(NP_DEPTH) + 1,
    // One spare count keeps the width legal for a quiet period of zero
    localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 2)
) (
    input logic clk,
    input logic rst,

    // Admission
    output logic [     CNT_W-1:0] p_hdr_free,
    output logic [     CNT_W-1:0] p_beat_free,
    output logic [     CNT_W-1:0] np_free,
    input  logic                  p_admit,
    input  logic [BEAT_CNT_W-1:0] p_admit_beats,
    input  logic                  np_admit,
    input  logic                  beat_valid,
    input  logic                  beat_sop,

    // Link downs of this side
    input logic             down_step,
    input logic [GEN_W-1:0] down_gen,

    // Header bus
    input logic                 hdr_valid,
    input logic     [HDR_W-1:0] hdr,
    input bn_meta_t             meta,

    // Posted arrays
    output logic                 p_hdr_we,
    output logic [ PH_IDX_W-1:0] p_hdr_waddr,
    output logic [P_ENTRY_W-1:0] p_hdr_wdata,
    output logic                 p_data_we,
    output logic [ PD_IDX_W-1:0] p_data_waddr,

    // Non-posted arrays
    output logic                  np_we,
    output logic [  NP_IDX_W-1:0] np_waddr,
    output logic [NP_ENTRY_W-1:0] np_hdr_wdata,
    output logic [     2*SEQ_W:0] np_order_wdata,

    // Crossing counts
    output logic             p_publish,
    output logic             p_fwd_publish,
    output logic             np_publish,
    input  logic [PH_CW-1:0] p_hdr_released,
    input  logic [PD_CW-1:0] p_beat_released,
    input  logic [NP_CW-1:0] np_released,
    input  logic [NP_CW-1:0] np_freed,

    // Requester table
    output logic             p_write,
    input  logic [SEQ_W-1:0] p_count,
    input  logic [SEQ_W-1:0] sent_count,
    input  logic             np_pending,
    input  logic [SEQ_W-1:0] np_seq,

    output logic busy,
    output logic np_claimed
);

  logic beat_in_tlp_q;
  logic beat_take;
  logic hdr_reserved;
  logic p_hdr_take;
  logic np_hdr_take;
  logic np_return;
  logic p_hdr_open;
  logic np_hdr_open;
  logic [PH_CW-1:0] p_open_q;
  logic [NP_CW-1:0] np_open_q;
  logic [NP_CW-1:0] np_open_next;
  logic [NP_CW-1:0] np_early_q;
  logic [GEN_W-1:0] np_gen;
  logic [QUIET_W-1:0] quiet_q;

  logic [PH_IDX_W-1:0] admit_idx_q;
  logic [PH_IDX_W-1:0] hdr_idx_q;
  logic [PH_IDX_W-1:0] pub_idx_q;
  logic [PH_CW-1:0] hdr_count_q;
  logic [PH_CW-1:0] pub_count_q;
  logic [BEAT_CNT_W-1:0] admit_beats_q[P_HDR_DEPTH];
  logic [P_HDR_DEPTH-1:0] p_fwd_q;
  logic [PD_IDX_W-1:0] data_idx_q;
  logic [PD_CW-1:0] beats_unpub_q;
  logic [BEAT_CNT_W-1:0] pub_beats;
  logic [NP_IDX_W-1:0] np_idx_q;

  logic [PH_CW-1:0] p_hdr_used_q;
  logic [PD_CW-1:0] p_beat_used_q;
  logic [NP_CW-1:0] np_used_q;
  logic [NP_CW-1:0] np_claim_q;
  logic [PH_CW-1:0] p_hdr_used_next;
  logic [PD_CW-1:0] p_beat_used_next;
  logic [NP_CW-1:0] np_used_next;
  logic [NP_CW-1:0] np_claim_next;
  logic [PH_CW-1:0] p_hdr_rel_q;
  logic [PD_CW-1:0] p_beat_rel_q;
  logic [NP_CW-1:0] np_rel_q;
  logic [NP_CW-1:0] np_freed_q;

  // Ignore beats until a start of TLP after reset or hold
  assign beat_take = !rst && beat_valid && (beat_in_tlp_q || beat_sop);

  always_ff @(posedge clk) begin
    if (rst) begin
      beat_in_tlp_q <= 1'b0;
    end else if (beat_take) begin
      beat_in_tlp_q <= 1'b1;
    end
  end

  // Classify headers. A header marked no_resv has nothing reserved here, because its
  // TLP was taken while this half was held or a hold cleared its admission before the
  // header left the ingress. A header with no admission waiting for it is ignored too.
  assign p_hdr_open = (p_open_q != '0);
  assign np_hdr_open = (np_open_q != '0);
  assign hdr_reserved = !rst && hdr_valid && !meta.no_resv;
  assign p_hdr_take = hdr_reserved && (meta.cls == CLS_P) && p_hdr_open;
  assign np_hdr_take = hdr_reserved && (meta.cls == CLS_NP) && np_hdr_open &&
      (meta.route == ROUTE_FWD || meta.route == ROUTE_INT);
  assign np_return = hdr_reserved && (meta.cls == CLS_NP) && np_hdr_open &&
      !(meta.route == ROUTE_FWD || meta.route == ROUTE_INT);
  assign p_write = p_hdr_take && (meta.route == ROUTE_FWD || meta.route == ROUTE_INT);

  // Count admissions still waiting for their header
  always_ff @(posedge clk) begin
    if (rst) begin
      p_open_q  <= '0;
      np_open_q <= '0;
    end else begin
      p_open_q  <= p_open_q + PH_CW'(p_admit) - PH_CW'(p_hdr_take);
      np_open_q <= np_open_next;
    end
  end

  assign np_open_next = np_open_q + NP_CW'(np_admit) - NP_CW'(np_hdr_take || np_return);

  // Keep the down count of the reads admitted before a link down
  // Their headers can still be in the receive and translation stages when the down is seen, and
  // headers leave in admission order, so the next np_open of them belong to the earlier count.
  always_ff @(posedge clk) begin
    if (rst) begin
      np_early_q <= '0;
    end else if (down_step) begin
      np_early_q <= np_open_next;
    end else if ((np_hdr_take || np_return) && np_early_q != '0) begin
      np_early_q <= np_early_q - 1'b1;
    end
  end

  assign np_gen = (np_early_q != '0) ? down_gen - 1'b1 : down_gen;

  // Record admitted beats per header slot
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int slot = 0; slot < int'(P_HDR_DEPTH); slot++) begin
        admit_beats_q[slot] <= '0;
      end
    end else if (p_admit) begin
      admit_beats_q[admit_idx_q] <= p_admit_beats;
    end
  end

  // Mark the header slots of writes that go on toward the read side
  always_ff @(posedge clk) begin
    if (rst) begin
      p_fwd_q <= '0;
    end else if (p_hdr_take) begin
      p_fwd_q[hdr_idx_q] <= p_write;
    end
  end

  // Posted header write
  assign p_hdr_we = p_hdr_take;
  assign p_hdr_waddr = hdr_idx_q;
  assign p_hdr_wdata = {admit_beats_q[hdr_idx_q], meta, hdr};

  // Posted data write
  assign p_data_we = beat_take;
  assign p_data_waddr = data_idx_q;

  // Publish a posted TLP once its header and last beat are written
  assign pub_beats = admit_beats_q[pub_idx_q];
  assign p_publish = (pub_count_q != hdr_count_q) && (beats_unpub_q >= PD_CW'(pub_beats));
  assign p_fwd_publish = p_publish && p_fwd_q[pub_idx_q];

  always_ff @(posedge clk) begin
    if (rst) begin
      admit_idx_q <= '0;
      hdr_idx_q <= '0;
      pub_idx_q <= '0;
      hdr_count_q <= '0;
      pub_count_q <= '0;
      data_idx_q <= '0;
      beats_unpub_q <= '0;
    end else begin
      if (p_admit) begin
        admit_idx_q <= (admit_idx_q == PH_IDX_W'(P_HDR_DEPTH - 1)) ? '0 : admit_idx_q + 1'b1;
      end
      if (p_hdr_take) begin
        hdr_idx_q   <= (hdr_idx_q == PH_IDX_W'(P_HDR_DEPTH - 1)) ? '0 : hdr_idx_q + 1'b1;
        hdr_count_q <= hdr_count_q + 1'b1;
      end
      if (p_publish) begin
        pub_idx_q   <= (pub_idx_q == PH_IDX_W'(P_HDR_DEPTH - 1)) ? '0 : pub_idx_q + 1'b1;
        pub_count_q <= pub_count_q + 1'b1;
      end
      if (beat_take) begin
        data_idx_q <= (data_idx_q == PD_IDX_W'(P_DATA_BEATS - 1)) ? '0 : data_idx_q + 1'b1;
      end
      beats_unpub_q <= beats_unpub_q + PD_CW'(beat_take) - (p_publish ? PD_CW'(pub_beats) : '0);
    end
  end

  // Non-posted header write with its ordering snapshot
  assign np_we = np_hdr_take;
  assign np_waddr = np_idx_q;
  assign np_hdr_wdata = {np_gen, meta, hdr};

  // Carry the posted count beside the snapshot as the anchor of the arrival compare
  always_comb begin
    if (hdr_ido(hdr)) begin
      np_order_wdata = {np_pending, p_count, np_seq};
    end else begin
      np_order_wdata = {1'b1, p_count, p_count};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      np_idx_q   <= '0;
      np_publish <= 1'b0;
    end else begin
      if (np_hdr_take) begin
        np_idx_q <= (np_idx_q == NP_IDX_W'(NP_DEPTH - 1)) ? '0 : np_idx_q + 1'b1;
      end
      np_publish <= np_hdr_take;
    end
  end

  // Report no room for a while after reset or hold. The ingress then starts no new
  // TLP, so the headers of TLPs it dropped while held drain before the first new
  // admission and cannot be taken for its header.
  always_ff @(posedge clk) begin
    if (rst) begin
      quiet_q <= QUIET_W'(QUIET_CYCLES);
    end else if (quiet_q != '0) begin
      quiet_q <= quiet_q - 1'b1;
    end
  end

  // Occupancy from reservations and returned space
  assign p_hdr_used_next = p_hdr_used_q + PH_CW'(p_admit) - (p_hdr_released - p_hdr_rel_q);
  assign p_beat_used_next = p_beat_used_q + (p_admit ? PD_CW'(p_admit_beats) : '0) -
      (p_beat_released - p_beat_rel_q);
  assign np_used_next = np_used_q + NP_CW'(np_admit) - NP_CW'(np_return) - (np_released - np_rel_q);

  // Admit reads against slots, which a refused read holds until its completion has left bn_npt.
  // The retired count above keeps the busy flag.
  assign np_claim_next = np_claim_q + NP_CW'(np_admit) - NP_CW'(np_return) -
      (np_freed - np_freed_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      p_hdr_used_q <= '0;
      p_beat_used_q <= '0;
      np_used_q <= '0;
      np_claim_q <= '0;
      p_hdr_rel_q <= '0;
      p_beat_rel_q <= '0;
      np_rel_q <= '0;
      np_freed_q <= '0;
      p_hdr_free <= '0;
      p_beat_free <= '0;
      np_free <= '0;
    end else begin
      p_hdr_used_q <= p_hdr_used_next;
      p_beat_used_q <= p_beat_used_next;
      np_used_q <= np_used_next;
      np_claim_q <= np_claim_next;
      p_hdr_rel_q <= p_hdr_released;
      p_beat_rel_q <= p_beat_released;
      np_rel_q <= np_released;
      np_freed_q <= np_freed;
      p_hdr_free <= (quiet_q > QUIET_W'(1)) ? '0 : CNT_W'(P_HDR_DEPTH) - CNT_W'(p_hdr_used_next);
      p_beat_free <= (quiet_q > QUIET_W'(1)) ? '0 : CNT_W'(P_DATA_BEATS) - CNT_W'(p_beat_used_next);
      np_free <= (quiet_q > QUIET_W'(1)) ? '0 : CNT_W'(NP_DEPTH) - CNT_W'(np_claim_next);
    end
  end

  // Count a request toward the read side once its route is decided, never one that stays here.
  // Local, refused and malformed writes still cross to free their beats, so the posted part
  // compares the forwarded writes taken with those sent or dropped. The non-posted part is the
  // reads admitted and not retired, less those still waiting for their header.
  assign busy = !rst && ((p_count != sent_count) || (np_used_q != np_open_q));

  // Reads hold their slots from admission until the read half has passed them on, so this keeps
  // the requester side busy until the serving side's status has taken over
  assign np_claimed = (np_claim_q != '0);

endmodule

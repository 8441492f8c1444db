// Completion write half

module bn_ord_wr_cpl
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned NUM_RIDS = 32,
    parameter int unsigned CPL_HDR_DEPTH = 8,
    parameter int unsigned CPL_DATA_BEATS = 16,
    parameter int unsigned SEQ_W = 5,
    localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1),
    localparam int unsigned BEAT_CNT_W = $clog2(MAX_PAYLOAD_BYTES * 8 / DATA_W + 1),
    localparam int unsigned META_W = $bits(bn_meta_t),
    localparam int unsigned CPL_ENTRY_W = HDR_W + META_W + BEAT_CNT_W + DW_CNT_W + DOWN_GEN_W,
    localparam int unsigned CH_IDX_W = $clog2(CPL_HDR_DEPTH),
    localparam int unsigned CD_IDX_W = $clog2(CPL_DATA_BEATS),
    localparam int unsigned CH_CW = $clog2(CPL_HDR_DEPTH) + 1,
    localparam int unsigned CD_CW = $clog2(CPL_DATA_BEATS) + 1,
    localparam int unsigned ENTRY_IDX_W = $clog2(NUM_RIDS + 1)
) (
    input logic clk,
    input logic rst,
    input logic run,

    // Completions from bn_npt
    input  logic                    npt_valid,
    output logic                    npt_ready,
    input  logic     [   HDR_W-1:0] npt_hdr,
    input  bn_meta_t                npt_meta,
    input  logic                    npt_sop,
    input  logic                    npt_eop,
    input  logic     [DW_CNT_W-1:0] npt_dw_count,

    // Internal completions from bn_regs
    input  logic                    regs_valid,
    output logic                    regs_ready,
    input  logic     [   HDR_W-1:0] regs_hdr,
    input  bn_meta_t                regs_meta,
    input  logic                    regs_sop,
    input  logic                    regs_eop,
    input  logic     [DW_CNT_W-1:0] regs_dw_count,

    // Requester table of this side
    input logic [NUM_RIDS-1:0]       rid_valid,
    input logic [NUM_RIDS-1:0][15:0] rid_value,

    // Arrays
    output logic                   hdr_we,
    output logic [   CH_IDX_W-1:0] hdr_waddr,
    output logic [CPL_ENTRY_W-1:0] hdr_wdata,
    output logic                   order_we,
    output logic [   CH_IDX_W-1:0] order_waddr,
    output logic [      2*SEQ_W:0] order_wdata,
    output logic                   data_we,
    output logic [   CD_IDX_W-1:0] data_waddr,
    output logic                   data_sel_regs,

    // Crossing counts
    output logic             publish,
    input  logic [CH_CW-1:0] hdr_released,
    input  logic [CD_CW-1:0] beat_released,

    // Requester table lookup
    output logic                   lookup_hit,
    output logic [ENTRY_IDX_W-1:0] lookup_idx,
    input  logic                   lookup_pending,
    input  logic [      SEQ_W-1:0] lookup_seq,
    input  logic [      SEQ_W-1:0] p_count,
    input  logic [ DOWN_GEN_W-1:0] stamp,
    input  logic [ DOWN_GEN_W-1:0] regs_stamp,

    output logic busy
);

  localparam int unsigned MAX_BEATS = MAX_PAYLOAD_BYTES * 8 / DATA_W;

  typedef enum logic [1:0] {
    OWNER_NONE = 2'd0,
    OWNER_NPT  = 2'd1,
    OWNER_REGS = 2'd2
  } owner_e;

  owner_e owner_q;
  owner_e pick;
  logic last_regs_q;
  logic room;
  logic take;
  logic keep;
  logic [HDR_W-1:0] in_hdr;
  bn_meta_t in_meta;
  logic in_sop;
  logic in_eop;
  logic [DW_CNT_W-1:0] in_dw_count;

  logic [HDR_W-1:0] hdr_q;
  bn_meta_t meta_q;
  logic [DOWN_GEN_W-1:0] stamp_q;
  logic [DOWN_GEN_W-1:0] in_stamp;
  logic [NUM_RIDS-1:0] match_q;
  logic [NUM_RIDS-1:0] match_now;
  logic [BEAT_CNT_W-1:0] beats_q;
  logic [BEAT_CNT_W-1:0] beats_total;
  logic [CH_IDX_W-1:0] hdr_idx_q;
  logic [CD_IDX_W-1:0] data_idx_q;

  logic pub_q;
  logic [CH_IDX_W-1:0] pub_idx_q;
  logic [NUM_RIDS-1:0] pub_match_q;
  logic pub_ro_q;
  logic pub_ido_q;

  logic [CH_CW-1:0] hdr_used_q;
  logic [CD_CW-1:0] beat_used_q;
  logic [CH_CW-1:0] hdr_used_next;
  logic [CD_CW-1:0] beat_used_next;
  logic [CH_CW-1:0] hdr_rel_q;
  logic [CD_CW-1:0] beat_rel_q;
  logic room_q;

  // Room for a whole completion, checked at its first beat
  assign room = room_q && run;

  // Arbitrate at TLP boundaries, alternating between the producers
  always_comb begin
    pick = OWNER_NONE;
    if (owner_q != OWNER_NONE) begin
      pick = owner_q;
    end else if (npt_valid && (!regs_valid || last_regs_q)) begin
      pick = OWNER_NPT;
    end else if (regs_valid) begin
      pick = OWNER_REGS;
    end
  end

  always_comb begin
    in_hdr = npt_hdr;
    in_meta = npt_meta;
    in_sop = npt_sop;
    in_eop = npt_eop;
    in_dw_count = npt_dw_count;
    in_stamp = stamp;
    if (pick == OWNER_REGS) begin
      in_hdr = regs_hdr;
      in_meta = regs_meta;
      in_sop = regs_sop;
      in_eop = regs_eop;
      in_dw_count = regs_dw_count;
      in_stamp = regs_stamp;
    end
  end

  // A beat with no owner and no start, or any beat while held, is dropped
  always_comb begin
    npt_ready = 1'b0;
    regs_ready = 1'b0;
    keep = 1'b0;
    if (!rst && !run) begin
      npt_ready  = 1'b1;
      regs_ready = 1'b1;
    end else if (!rst) begin
      if (owner_q == OWNER_NONE) begin
        if (pick == OWNER_NPT) begin
          npt_ready = !npt_sop || room;
          keep = npt_sop && room;
        end else if (pick == OWNER_REGS) begin
          regs_ready = !regs_sop || room;
          keep = regs_sop && room;
        end
      end else begin
        npt_ready = (owner_q == OWNER_NPT);
        regs_ready = (owner_q == OWNER_REGS);
        keep = 1'b1;
      end
    end
  end

  assign take = (pick == OWNER_NPT) ? (npt_valid && npt_ready) :
                (pick == OWNER_REGS) ? (regs_valid && regs_ready) : 1'b0;

  // Compare the completer ID with every table entry
  always_comb begin
    for (int entry = 0; entry < int'(NUM_RIDS); entry++) begin
      match_now[entry] = rid_valid[entry] && (rid_value[entry] == cpl_completer_id(in_hdr));
    end
  end

  assign beats_total = beats_q + BEAT_CNT_W'(in_dw_count != '0);

  // Data beat write
  assign data_we = run && take && keep && (in_dw_count != '0);
  assign data_waddr = data_idx_q;
  assign data_sel_regs = (pick == OWNER_REGS);

  // Header write at the last beat
  assign hdr_we = run && take && keep && in_eop;
  assign hdr_waddr = hdr_idx_q;
  assign hdr_wdata = {
    in_sop ? in_stamp : stamp_q,
    in_dw_count,
    beats_total,
    in_sop ? in_meta : meta_q,
    in_sop ? in_hdr : hdr_q
  };

  always_ff @(posedge clk) begin
    if (rst || !run) begin
      owner_q <= OWNER_NONE;
      last_regs_q <= 1'b0;
      hdr_q <= '0;
      meta_q <= '0;
      stamp_q <= '0;
      match_q <= '0;
      beats_q <= '0;
      hdr_idx_q <= '0;
      data_idx_q <= '0;
      pub_q <= 1'b0;
    end else begin
      pub_q <= 1'b0;
      if (take && keep) begin
        if (in_sop) begin
          hdr_q <= in_hdr;
          meta_q <= in_meta;
          stamp_q <= in_stamp;
          match_q <= match_now;
          last_regs_q <= (pick == OWNER_REGS);
        end
        if (in_dw_count != '0) begin
          data_idx_q <= (data_idx_q == CD_IDX_W'(CPL_DATA_BEATS - 1)) ? '0 : data_idx_q + 1'b1;
        end
        if (in_eop) begin
          owner_q <= OWNER_NONE;
          beats_q <= '0;
          hdr_idx_q <= (hdr_idx_q == CH_IDX_W'(CPL_HDR_DEPTH - 1)) ? '0 : hdr_idx_q + 1'b1;
          pub_q <= 1'b1;
        end else begin
          owner_q <= pick;
          beats_q <= beats_total;
        end
      end
    end
  end

  // Publish fields are not reset, pub_q qualifies them
  always_ff @(posedge clk) begin
    if (take && keep && in_eop) begin
      pub_idx_q <= hdr_idx_q;
      pub_match_q <= in_sop ? match_now : match_q;
      pub_ro_q <= hdr_ro(in_sop ? in_hdr : hdr_q);
      pub_ido_q <= hdr_ido(in_sop ? in_hdr : hdr_q);
    end
  end

  // Lowest matching entry wins
  always_comb begin
    lookup_hit = 1'b0;
    lookup_idx = '0;
    for (int entry = int'(NUM_RIDS) - 1; entry >= 0; entry--) begin
      if (pub_match_q[entry]) begin
        lookup_hit = 1'b1;
        lookup_idx = ENTRY_IDX_W'(entry);
      end
    end
  end

  // Ordering snapshot and publish, one cycle after the last beat
  assign order_we = pub_q;
  assign order_waddr = pub_idx_q;
  assign publish = pub_q;

  always_comb begin
    if (pub_ro_q) begin
      order_wdata = {1'b0, p_count, p_count};
    end else if (pub_ido_q) begin
      order_wdata = {lookup_pending, p_count, lookup_seq};
    end else begin
      order_wdata = {1'b1, p_count, p_count};
    end
  end

  // Occupancy, a whole completion must fit before its first beat is taken
  assign hdr_used_next  = hdr_used_q + CH_CW'(hdr_we) - (hdr_released - hdr_rel_q);
  assign beat_used_next = beat_used_q + CD_CW'(data_we) - (beat_released - beat_rel_q);

  always_ff @(posedge clk) begin
    if (rst || !run) begin
      hdr_used_q <= '0;
      beat_used_q <= '0;
      hdr_rel_q <= '0;
      beat_rel_q <= '0;
      room_q <= 1'b0;
    end else begin
      hdr_used_q <= hdr_used_next;
      beat_used_q <= beat_used_next;
      hdr_rel_q <= hdr_released;
      beat_rel_q <= beat_released;
      room_q <= (hdr_used_next < CH_CW'(CPL_HDR_DEPTH)) &&
          (CD_CW'(CPL_DATA_BEATS) - beat_used_next >= CD_CW'(MAX_BEATS));
    end
  end

  assign busy = (hdr_used_q != '0) || (owner_q != OWNER_NONE) || pub_q;

endmodule

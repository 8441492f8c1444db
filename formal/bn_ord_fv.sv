// Proof harness of bn_ord

module bn_ord_fv
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned NUM_RIDS = 4,
    parameter int unsigned P_HDR_DEPTH = 4,
    parameter int unsigned P_DATA_BEATS = MAX_PAYLOAD_BYTES * 8 / DATA_W + 8,
    parameter int unsigned NP_DEPTH = 2,
    parameter int unsigned CPL_HDR_DEPTH = 2,
    parameter int unsigned CPL_DATA_BEATS = MAX_PAYLOAD_BYTES * 8 / DATA_W + 8,
    parameter bit ONE_CLOCK = 1'b1,
    parameter bit CLOCK_FAIR = 1'b1,
    parameter int unsigned CLOCK_RATIO_MAX = 3,
    parameter bit CONTAIN = 1'b0,
    // Covers: 1 for full queues and header pointer wraps, 2 adds every wrap
    parameter int unsigned COVER = 0,
    parameter bit HOLD = 1'b0,
    parameter int unsigned P_WAIT_BOUND = 8,
    parameter int unsigned HOLD_BOUND = 16,
    // Induction: traffic waits until both halves run, and the invariants are checked
    parameter bit INDUCT = 1'b0,
    // Read status toward the owed-read tracker: 1 for its checks, 2 adds covers
    parameter int unsigned OWED = 0,
    // Refusals wait in bn_npt for any number of cycles instead of leaving at once
    parameter bit REFUSE_HOLD = 1'b0,
    // Busy status toward the read side: 1 for its checks, 2 adds covers
    parameter int unsigned BUSY = 0,
    // Link downs of the requester side: 1 for their checks, 2 adds covers
    parameter int unsigned DOWN = 0,
    // Shortest down and shortest link up between downs, in cycles
    parameter int unsigned DOWN_MIN = 4,
    parameter int unsigned UP_MIN = 4,
    // Requester down level toward the read half: 1 for its checks, 2 adds covers
    parameter int unsigned LEVEL = 0,
    // Shortest level, in read-half cycles
    parameter int unsigned LEVEL_MIN = 1,
    // Property groups: in-flight bounds, P order, NP order, Cpl order, P wait
    parameter logic [4:0] CHECKS = 5'b11111
) (
    input logic wr_clk_in,
    input logic rd_clk_in,

    // Write-side stimulus
    input logic any_p_admit,
    input logic any_np_admit,
    input logic any_beat,
    input logic [1:0] any_hdr_sel,
    input logic [1:0] any_route,
    input logic any_req,
    input logic any_ido,
    input logic any_ro,
    input logic [1:0] any_len,
    input logic any_long,
    input logic any_cpl,
    input logic any_cpl_data,
    input logic any_tbl_wr,
    input logic [NUM_RIDS-1:0] any_rid_valid,
    input logic [NUM_RIDS-1:0][1:0] any_rid_value,

    // Read-side stimulus
    input logic any_p_ready,
    input logic any_np_ready,
    input logic any_cpl_ready,
    input logic any_p_sent,
    input logic any_alloc_ready,
    input logic [1:0] any_alloc_tag,
    input logic [3:0] any_tag_live,
    input logic any_slot,
    input logic any_contain,
    input logic any_bme,
    input logic any_refuse_done,
    input logic any_pick,
    input logic any_link_down,
    input logic any_requester_down,

    // Resets after the start, hold task only
    input logic any_wr_reset,
    input logic any_rd_reset
);

  // Serial numbers wrap at the width of bn_ord's own posted count
  localparam int unsigned SERIAL_W = $clog2(P_HDR_DEPTH) + 2;
  localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1);
  localparam int unsigned DW_PER_BEAT = DATA_W / DW_BITS;
  localparam int unsigned MAX_BEATS = MAX_PAYLOAD_BYTES * 8 / DATA_W;
  localparam int unsigned BEAT_CNT_W = $clog2(MAX_BEATS + 1);
  localparam int unsigned OWED_W = $clog2(P_DATA_BEATS + 1);

  logic wr_clk;
  logic rd_clk;
  assign wr_clk = wr_clk_in;
  assign rd_clk = ONE_CLOCK ? wr_clk_in : rd_clk_in;

  `include "bn_fv_clocks.svh"

  // Resets after the start in the hold task only
  logic wr_rst;
  logic rd_rst;

  assign wr_rst = (wr_start_q != 2'd3) || (HOLD && any_wr_reset);
  assign rd_rst = (rd_start_q != 2'd3) || (HOLD && any_rd_reset);

  `include "bn_fv_rst_catch.svh"

  // Interfaces
  bn_cfg_if #(
      .NUM_SEGS(4),
      .NUM_RIDS(NUM_RIDS)
  ) wr_cfg ();
  bn_ingress_if #(.DATA_W(DATA_W)) ing ();
  bn_hdr_if hdr_in ();
  bn_beat_if #(.DATA_W(DATA_W)) cpl_npt ();
  bn_beat_if #(.DATA_W(DATA_W)) cpl_regs ();
  bn_beat_if #(.DATA_W(DATA_W)) p_out ();
  bn_beat_if #(.DATA_W(DATA_W)) np_out ();
  bn_beat_if #(.DATA_W(DATA_W)) cpl_out ();
  bn_egress_if egr ();
  bn_npt_alloc_if alloc ();
  bn_slot_if int_rd_slot ();

  // Clock requests take part in no property
  /* verilator lint_off UNUSEDSIGNAL */
  logic wr_ing_req;
  logic wr_egr_req;
  logic rd_egr_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rd_queued;
  logic wr_np_claimed;
  logic rd_np_owed;
  logic rd_drop;
  logic rd_contain;
  logic wr_link_down;
  logic rd_requester_down;
  bn_ctrl_cfg_t rd_cfg;
  bn_cred_limit_t rd_cred;

  // Cut the post-reset quiet period to 2 cycles. At its default (80 cycles at
  // 128 bits) the first TLP is admitted near cycle 98, past every depth reached
  // here, so the runs would check nothing after reset. The quiet period itself
  // is left to simulation.
  bn_ord #(
      .DATA_W        (DATA_W),
      .NUM_RIDS      (NUM_RIDS),
      .NUM_SEGS      (4),
      .P_HDR_DEPTH   (P_HDR_DEPTH),
      .P_DATA_BEATS  (P_DATA_BEATS),
      .NP_DEPTH      (NP_DEPTH),
      .CPL_HDR_DEPTH (CPL_HDR_DEPTH),
      .CPL_DATA_BEATS(CPL_DATA_BEATS),
      .QUIET_CYCLES  (2)
  ) dut (
      .wr_clk           (wr_clk),
      .wr_rst           (wr_rst),
      .wr_peer_rst      (rd_rst_in_wr),
      .wr_rd_rst_held   (rd_rst_held),
      .wr_clk_ing       (wr_clk),
      .wr_clk_egr       (wr_clk),
      .wr_regs_cfg      (wr_cfg),
      .ing              (ing),
      .hdr_in           (hdr_in),
      .cpl_npt          (cpl_npt),
      .cpl_regs         (cpl_regs),
      .wr_ing_req       (wr_ing_req),
      .wr_egr_req       (wr_egr_req),
      .wr_np_claimed    (wr_np_claimed),
      .rd_clk           (rd_clk),
      .rd_rst           (rd_rst),
      .rd_peer_rst      (wr_rst_in_rd),
      .rd_wr_rst_held   (wr_rst_held),
      .rd_clk_egr       (rd_clk),
      .rd_cred          (rd_cred),
      .rd_cfg           (rd_cfg),
      .rd_contain       (rd_contain),
      .rd_requester_down(rd_requester_down),
      .wr_link_down     (wr_link_down),
      .wr_cpl_gen       ('0),
      .wr_regs_read     (1'b0),
      .wr_down_gen      (),
      .rd_cpl_gen       ('0),
      .rd_down_gen      (),
      .p_out            (p_out),
      .np_out           (np_out),
      .cpl_out          (cpl_out),
      .egr              (egr),
      .alloc            (alloc),
      .int_rd_slot      (int_rd_slot),
      .rd_queued        (rd_queued),
      .rd_np_owed       (rd_np_owed),
      .rd_drop          (rd_drop),
      .rd_egr_req       (rd_egr_req)
  );

  // Requester IDs and the table, fixed after reset
  function automatic logic [15:0] req_id(input logic [1:0] code);
    return {6'd0, code, 8'h00} + 16'h0100;
  endfunction

  logic [NUM_RIDS-1:0] rid_valid_q;
  logic [NUM_RIDS-1:0][1:0] rid_value_q;

  always_ff @(posedge wr_clk) begin
    if (wr_rst) begin
      rid_valid_q <= any_rid_valid;
      rid_value_q <= any_rid_value;
    end
  end

  always_comb begin
    wr_cfg.fwd_en = 1'b1;
    wr_cfg.bar2_en = 1'b1;
    wr_cfg.bar4_en = 1'b1;
    wr_cfg.poison_drop = 1'b0;
    wr_cfg.rid_check_en = 1'b0;
    wr_cfg.bar2_xlat = '0;
    wr_cfg.bar2_limit = '0;
    wr_cfg.bar2_size_log2 = 6'd20;
    wr_cfg.bar4_size_log2 = 6'd20;
    wr_cfg.seg_en = '0;
    wr_cfg.seg_base = '0;
    wr_cfg.rid_valid = rid_valid_q;
    for (int entry = 0; entry < int'(NUM_RIDS); entry++) begin
      wr_cfg.rid_value[entry] = req_id(rid_value_q[entry]);
    end
    wr_cfg.cpl_timeout_prescale = 24'd1;
    wr_cfg.l1_hyst = 8'd1;
    wr_cfg.tbl_wr_commit = 1'b0;
    wr_cfg.rid_tbl_wr = !wr_rst && any_tbl_wr;
  end

  // Table lookup as bn_xlat does it, lowest index wins
  logic lookup_hit;
  logic [RID_IDX_W-1:0] lookup_idx;

  always_comb begin
    lookup_hit = 1'b0;
    lookup_idx = '0;
    for (int entry = int'(NUM_RIDS) - 1; entry >= 0; entry--) begin
      if (rid_valid_q[entry] && rid_value_q[entry] == {1'b0, any_req}) begin
        lookup_hit = 1'b1;
        lookup_idx = RID_IDX_W'(entry);
      end
    end
  end

  // Ghost counts in the write domain
  logic [SERIAL_W-1:0] p_admitted_q;
  logic [SERIAL_W-1:0] p_headers_q;
  logic [SERIAL_W-1:0] p_written_q;
  logic [SERIAL_W-1:0] np_admitted_q;
  logic [SERIAL_W-1:0] np_headers_q;
  logic [SERIAL_W-1:0] np_written_q;
  logic [SERIAL_W-1:0] cpl_written_q;
  logic [OWED_W-1:0] beats_owed_q;
  logic [1:0][SERIAL_W-1:0] last_p_of_q;
  logic stop_inputs;

  // Stop new traffic once containment is seen, as bn_rx does for a down peer.
  // The induction runs also hold traffic back until both halves run.
  assign stop_inputs = (CONTAIN && rd_contain) || (INDUCT && !(dut.wr_run && dut.rd_run));

  // Admission, from the registered free counts. A long write carries the
  // largest payload, a short one a single beat.
  logic [BEAT_CNT_W-1:0] admit_beats;

  assign admit_beats = any_long ? BEAT_CNT_W'(MAX_BEATS) : BEAT_CNT_W'(1);
  assign ing.p_admit = !wr_rst && !ing.peer_held && !stop_inputs && any_p_admit &&
      ing.p_hdr_free != '0 && ing.p_beat_free >= 8'(admit_beats);
  assign ing.p_admit_beats = admit_beats;
  assign ing.np_admit = !wr_rst && !ing.peer_held && !stop_inputs && any_np_admit &&
      ing.np_free != '0;

  // Payload beats of posted TLPs, at least a cycle after admission
  assign ing.beat_valid = !wr_rst && (any_beat || stop_inputs) && beats_owed_q != '0;
  assign ing.beat_data = '0;
  assign ing.beat_sop = 1'b1;
  assign ing.beat_eop = 1'b1;

  // Headers in admission order, at least a cycle after admission
  logic send_p_hdr;
  logic send_np_hdr;
  logic [5:0] np_down_tag;
  logic p_real;
  logic np_real;
  bn_route_e p_route;
  bn_route_e np_route;

  // Deliver owed headers and beats without delay under containment. The header
  // bus has no backpressure, so a header follows its admission by the fixed
  // ingress latency, and an unbounded delay here would break the drain bound
  // for the harness rather than the design.
  assign send_p_hdr = !wr_rst && p_headers_q != p_admitted_q &&
      (any_hdr_sel == 2'd1 || stop_inputs);
  assign send_np_hdr = !wr_rst && np_headers_q != np_admitted_q &&
      (stop_inputs ? p_headers_q == p_admitted_q : any_hdr_sel == 2'd2);

  always_comb begin
    case (any_route)
      2'd0: p_route = ROUTE_FWD;
      2'd1: p_route = ROUTE_INT;
      default: p_route = ROUTE_DROP;
    endcase
    case (any_route)
      2'd0, 2'd2: np_route = ROUTE_FWD;
      2'd1: np_route = ROUTE_INT;
      default: np_route = ROUTE_LOCAL;
    endcase
  end

  assign p_real  = send_p_hdr && p_route != ROUTE_DROP;

  // Remember the beats of each admitted write for its header
  localparam int unsigned SLOTS = 2 ** $clog2(P_HDR_DEPTH);
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  logic [SLOTS-1:0][BEAT_CNT_W-1:0] p_beats_q;
  logic p_hdr_long;

  always_ff @(posedge wr_clk) begin
    if (wr_rst) begin
      p_beats_q <= '0;
    end else if (ing.p_admit) begin
      p_beats_q[p_admitted_q[SLOT_W-1:0]] <= admit_beats;
    end
  end

  assign p_hdr_long = p_beats_q[p_headers_q[SLOT_W-1:0]] != BEAT_CNT_W'(1);
  assign np_real = send_np_hdr && np_route != ROUTE_LOCAL;

  always_comb begin
    hdr_in.valid = send_p_hdr || send_np_hdr;
    hdr_in.hdr = '0;
    hdr_in.meta = '0;
    hdr_in.hdr[9:0] = {8'd0, any_len} + 10'd1;
    if (send_p_hdr && p_hdr_long) begin
      hdr_in.hdr[9:0] = 10'(MAX_BEATS * DW_PER_BEAT);
    end
    hdr_in.hdr[18] = any_ido;
    hdr_in.hdr[63:48] = req_id({1'b0, any_req});
    hdr_in.meta.rid_hit = lookup_hit;
    hdr_in.meta.rid_idx = lookup_idx;
    if (send_p_hdr) begin
      hdr_in.hdr[31:24] = 8'h40;
      hdr_in.meta.cls = CLS_P;
      hdr_in.meta.route = p_route;
      hdr_in.meta.reg_data[SERIAL_W-1:0] = p_written_q;
    end else begin
      hdr_in.hdr[31:24] = 8'h00;
      hdr_in.meta.cls = CLS_NP;
      hdr_in.meta.route = np_route;
      hdr_in.meta.reg_data[SERIAL_W-1:0] = p_written_q;
      hdr_in.meta.reg_data[2*SERIAL_W-1:SERIAL_W] = last_p_of_q[any_req];
      hdr_in.meta.reg_data[4*SERIAL_W-1:3*SERIAL_W] = np_written_q;
      hdr_in.meta.reg_data[4*SERIAL_W+:6] = np_down_tag;
    end
  end

  // Completions from bn_npt, beat by beat, each held until taken. A long
  // completion carries the largest payload, a short one a single beat.
  logic cpl_valid_q;
  logic cpl_data_q;
  logic cpl_long_q;
  logic cpl_req_q;
  logic cpl_ido_q;
  logic cpl_ro_q;
  logic [1:0] cpl_len_q;
  logic [BEAT_CNT_W-1:0] cpl_beat_q;
  logic cpl_last;
  logic cpl_take;
  logic cpl_done;

  // Beats offered while the write half is held are dropped, so none are offered
  assign cpl_last = !cpl_long_q || cpl_beat_q == BEAT_CNT_W'(MAX_BEATS - 1);
  assign cpl_take = cpl_npt.valid && cpl_npt.ready;
  assign cpl_done = cpl_take && cpl_last;

  always_ff @(posedge wr_clk) begin
    if (wr_rst) begin
      cpl_valid_q <= 1'b0;
      cpl_data_q <= 1'b0;
      cpl_long_q <= 1'b0;
      cpl_req_q <= 1'b0;
      cpl_ido_q <= 1'b0;
      cpl_ro_q <= 1'b0;
      cpl_len_q <= '0;
      cpl_beat_q <= '0;
    end else if (!cpl_valid_q || cpl_done) begin
      cpl_valid_q <= any_cpl && !stop_inputs;
      cpl_data_q <= any_cpl_data;
      cpl_long_q <= any_cpl_data && any_long;
      cpl_req_q <= any_req;
      cpl_ido_q <= any_ido;
      cpl_ro_q <= any_ro;
      cpl_len_q <= any_len;
      cpl_beat_q <= '0;
    end else if (cpl_take) begin
      cpl_beat_q <= cpl_beat_q + 1'b1;
    end
  end

  // The ghost fields follow the live counts, bn_ord samples them at the first beat
  always_comb begin
    cpl_npt.valid = cpl_valid_q && !ing.peer_held;
    cpl_npt.hdr = '0;
    cpl_npt.hdr[31:24] = cpl_data_q ? 8'h4A : 8'h0A;
    cpl_npt.hdr[18] = cpl_ido_q;
    cpl_npt.hdr[13] = cpl_ro_q;
    cpl_npt.hdr[9:0] = cpl_long_q ? 10'(MAX_BEATS * DW_PER_BEAT) : {8'd0, cpl_len_q} + 10'd1;
    cpl_npt.hdr[63:48] = req_id({1'b0, cpl_req_q});
    cpl_npt.meta = '0;
    cpl_npt.meta.cls = CLS_CPL;
    cpl_npt.meta.route = ROUTE_FWD;
    cpl_npt.meta.reg_data[SERIAL_W-1:0] = p_written_q;
    cpl_npt.meta.reg_data[2*SERIAL_W-1:SERIAL_W] = last_p_of_q[cpl_req_q];
    cpl_npt.meta.reg_data[3*SERIAL_W-1:2*SERIAL_W] = cpl_written_q;
    cpl_npt.data = '0;
    cpl_npt.sop = cpl_beat_q == '0;
    cpl_npt.eop = cpl_last;
    cpl_npt.dw_count = '0;
    if (cpl_long_q) begin
      cpl_npt.dw_count = DW_CNT_W'(DW_PER_BEAT);
    end else if (cpl_data_q) begin
      cpl_npt.dw_count = DW_CNT_W'(cpl_len_q) + 1'b1;
    end
  end

  always_comb begin
    cpl_regs.valid = 1'b0;
    cpl_regs.hdr = '0;
    cpl_regs.meta = '0;
    cpl_regs.data = '0;
    cpl_regs.sop = 1'b0;
    cpl_regs.eop = 1'b0;
    cpl_regs.dw_count = '0;
  end

  always_ff @(posedge wr_clk) begin
    if (wr_rst) begin
      p_admitted_q  <= '0;
      p_headers_q   <= '0;
      p_written_q   <= '0;
      np_admitted_q <= '0;
      np_headers_q  <= '0;
      np_written_q  <= '0;
      cpl_written_q <= '0;
      beats_owed_q  <= '0;
      last_p_of_q   <= '0;
    end else begin
      p_admitted_q  <= p_admitted_q + SERIAL_W'(ing.p_admit);
      np_admitted_q <= np_admitted_q + SERIAL_W'(ing.np_admit);
      beats_owed_q  <= beats_owed_q + (ing.p_admit ? OWED_W'(admit_beats) : '0) -
          OWED_W'(ing.beat_valid);
      p_headers_q   <= p_headers_q + SERIAL_W'(send_p_hdr);
      np_headers_q  <= np_headers_q + SERIAL_W'(send_np_hdr);
      p_written_q   <= p_written_q + SERIAL_W'(p_real);
      np_written_q  <= np_written_q + SERIAL_W'(np_real);
      cpl_written_q <= cpl_written_q + SERIAL_W'(cpl_done);
      if (p_real) begin
        last_p_of_q[any_req] <= p_written_q + 1'b1;
      end
    end
  end

  // Posted writes that an NP or Cpl must see gone, kept beside the queues by
  // serial number, with a slot for every entry of a lane's queue and output
  // stage. Serial numbers wrap, so a need is compared with the gone count only
  // while the two lie within one posted queue of each other, and a need once
  // met stays met. Otherwise an entry that waits while half the serial space
  // goes by would read as not yet met.
  localparam int unsigned LANE_MAX = (NP_DEPTH > CPL_HDR_DEPTH) ? NP_DEPTH : CPL_HDR_DEPTH;
  localparam int unsigned GHOST_DEPTH = 2 ** $clog2(LANE_MAX + 1);
  localparam int unsigned GHOST_W = $clog2(GHOST_DEPTH);

  initial begin
    if (GHOST_W > SERIAL_W) begin
      $error("bn_ord_fv: the lane serial numbers are narrower than the ghost slots");
    end
  end

  // The non-posted and completion ghosts share their code, one lane each
  localparam int unsigned NP_LANE = 0;
  localparam int unsigned CPL_LANE = 1;

  logic [SERIAL_W-1:0] p_gone_q;
  logic [1:0] last_p_met_q;
  logic [1:0] lane_write;
  logic [1:0][SERIAL_W-1:0] lane_written;
  logic [1:0][SERIAL_W-1:0] lane_need;
  logic [1:0] lane_met;
  logic [1:0][GHOST_DEPTH-1:0][SERIAL_W-1:0] need_q;
  logic [1:0][GHOST_DEPTH-1:0] met_q;

  // Distance from b up to a, in serial space
  function automatic logic [SERIAL_W-1:0] span(input logic [SERIAL_W-1:0] a,
                                               input logic [SERIAL_W-1:0] b);
    return a - b;
  endfunction

  function automatic logic [SERIAL_W-1:0] gray(input logic [SERIAL_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic met(input logic [SERIAL_W-1:0] need, input logic [SERIAL_W-1:0] gone);
    logic [SERIAL_W-1:0] ahead;
    ahead = gone - need;
    return !ahead[SERIAL_W-1];
  endfunction

  // An entry's ordering need is met, or it lies ahead of the gone count
  function automatic logic ghost_met(input int lane, input logic [SERIAL_W-1:0] serial);
    return met_q[lane][GHOST_W'(serial)] || met(need_q[lane][GHOST_W'(serial)], p_gone_q);
  endfunction

  // Take the need of each entry as it is written
  always_comb begin
    lane_write = {cpl_done, np_real};
    lane_written = {cpl_written_q, np_written_q};
    lane_need[NP_LANE] = any_ido ? last_p_of_q[any_req] : p_written_q;
    lane_met[NP_LANE] = (any_ido && last_p_met_q[any_req]) || met(lane_need[NP_LANE], p_gone_q);
    lane_need[CPL_LANE] = cpl_ido_q ? last_p_of_q[cpl_req_q] : p_written_q;
    lane_met[CPL_LANE] = cpl_ro_q || (cpl_ido_q && last_p_met_q[cpl_req_q]) ||
        met(lane_need[CPL_LANE], p_gone_q);
  end

  always_ff @(posedge wr_clk) begin
    if (wr_rst) begin
      last_p_met_q <= '1;
      need_q <= '0;
      met_q <= '1;
    end else begin
      for (int req = 0; req < 2; req++) begin
        if (p_real && any_req == 1'(req)) begin
          last_p_met_q[req] <= 1'b0;
        end else if (met(last_p_of_q[req], p_gone_q)) begin
          last_p_met_q[req] <= 1'b1;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        for (int slot = 0; slot < int'(GHOST_DEPTH); slot++) begin
          if (lane_write[lane] && lane_written[lane][GHOST_W-1:0] == GHOST_W'(slot)) begin
            need_q[lane][slot] <= lane_need[lane];
            met_q[lane][slot]  <= lane_met[lane];
          end else if (met(need_q[lane][slot], p_gone_q)) begin
            met_q[lane][slot] <= 1'b1;
          end
        end
      end
    end
  end

  // Read side: credits, configuration and bn_tx
  always_comb begin
    rd_cred = '0;
    rd_cred.ph_inf = 1'b1;
    rd_cred.pd_inf = 1'b1;
    rd_cred.nph_inf = 1'b1;
    rd_cred.npd_inf = 1'b1;
    rd_cred.cplh_inf = 1'b1;
    rd_cred.cpld_inf = 1'b1;
    rd_cfg = '0;
    rd_cfg.bus_master_en = (CONTAIN || REFUSE_HOLD) ? any_bme : 1'b1;
  end

  // Containment, once raised it stays up
  logic contain_q;

  always_ff @(posedge rd_clk) begin
    if (rd_rst) begin
      contain_q <= 1'b0;
    end else if (CONTAIN && any_contain) begin
      contain_q <= 1'b1;
    end
  end

  assign rd_contain = CONTAIN && contain_q;

  // Fairness: under containment refused reads, internal slots and posted
  // handoffs to bn_regs are always accepted, and in the hold task every output
  // is taken from a reset request until both halves run again
  logic hold_fair;
  logic rd_fair;

  assign rd_fair = rd_contain || hold_fair;
  assign p_out.ready = any_p_ready || rd_fair;
  assign np_out.ready = any_np_ready || rd_fair;
  assign cpl_out.ready = any_cpl_ready || rd_fair;
  assign alloc.ready = any_alloc_ready || (rd_contain && alloc.refuse) || hold_fair;
  assign alloc.tag = TAG_IDX_W'(any_alloc_tag);
  assign int_rd_slot.avail = any_slot || rd_fair;

  // P handed to bn_tx but not yet sent
  logic [SERIAL_W-1:0] tx_held_q;
  logic [SERIAL_W-1:0] p_out_count_q;
  logic [SERIAL_W-1:0] np_out_count_q;
  logic [SERIAL_W-1:0] cpl_out_count_q;
  logic p_mid_q;
  logic p_out_take;
  logic np_out_take;
  logic np_refused;
  logic np_withdrawn;
  logic np_discarded;
  logic cpl_out_take;

  assign p_out_take = p_out.valid && p_out.ready && p_out.sop;
  assign np_out_take = np_out.valid && np_out.ready;
  assign np_refused = alloc.valid && alloc.ready && alloc.refuse;

  // bn_npt passes every refusal on at once, so no slot is held. With REFUSE_HOLD each
  // refusal waits any number of cycles instead, and its read keeps its slot meanwhile.
  logic [SERIAL_W-1:0] refusals_q;

  always_ff @(posedge rd_clk) begin
    if (rd_rst) begin
      refusals_q <= '0;
    end else begin
      refusals_q <= refusals_q + SERIAL_W'(np_refused) - SERIAL_W'(alloc.refuse_done);
    end
  end

  assign alloc.refuse_done = REFUSE_HOLD ? (!rd_rst && any_refuse_done && refusals_q != '0) :
      np_refused;
  assign cpl_out_take = cpl_out.valid && cpl_out.ready && cpl_out.sop;
  assign egr.p_sent = !rd_rst && (any_p_sent || rd_fair) && tx_held_q != '0;
  assign egr.take = 1'b0;
  assign egr.take_class = CLS_P;
  assign egr.take_data = '0;

  // Any granted tag may leave use in any cycle, as a timeout, a link-down flush or a cancel
  // by bn_tx or bn_ord ends it in the tag table. bn_ord reads neither report of bn_tx, which
  // reach it only through tag_live, so they are left at rest. bn_tx drops no internal read.
  assign alloc.tag_live = MAX_TAGS'(any_tag_live);
  assign alloc.tx_cancel = 1'b0;
  assign alloc.tx_cancel_tag = '0;
  assign alloc.tx_sent = 1'b0;
  assign alloc.tx_sent_tag = '0;
  assign egr.np_int_drop = 1'b0;

  // A forwarded read whose tag left use is withdrawn from the output and never leaves
  assign np_withdrawn = dut.u_rd_np.withdraw;

  // A read discarded at the head after a link down or during the requester's down level is gone
  // as well. It can leave the head in the cycle that the read ahead of it leaves the output stage.
  assign np_discarded = dut.u_rd_np.discard;

  always_ff @(posedge rd_clk) begin
    if (rd_rst) begin
      tx_held_q <= '0;
      p_gone_q <= '0;
      p_out_count_q <= '0;
      np_out_count_q <= '0;
      cpl_out_count_q <= '0;
      p_mid_q <= 1'b0;
    end else begin
      if (p_out.valid && p_out.ready) begin
        p_mid_q <= !p_out.eop;
      end
      tx_held_q <= tx_held_q + SERIAL_W'(p_out.valid && p_out.ready && p_out.eop) -
          SERIAL_W'(egr.p_sent);
      p_gone_q <= p_gone_q + SERIAL_W'(egr.p_sent) + SERIAL_W'(rd_drop);
      p_out_count_q <= p_out_count_q + SERIAL_W'(p_out_take) + SERIAL_W'(rd_drop);
      np_out_count_q <= np_out_count_q + SERIAL_W'(np_out_take || np_refused || np_withdrawn) +
          SERIAL_W'(np_discarded);
      cpl_out_count_q <= cpl_out_count_q + SERIAL_W'(cpl_out_take);
    end
  end

  // The ordering checks run from one reset of both halves, so not in the hold
  // task. A stopped write clock keeps the write half and its ghost counts in
  // their start values.
  logic check;

  assign check = !HOLD && !rd_rst && !wr_rst;

  // A read half never runs before the write half has left its first reset
  always_ff @(posedge rd_clk) begin
    if (!HOLD && rd_start_q != 2'd0 && wr_start_q != 2'd3) begin
      assert (!dut.rd_run);
    end
  end

  // TLPs in flight stay within their queues, so the serial compares below
  // never meet a wrapped count
  always_ff @(posedge rd_clk) begin
    if (check && CHECKS[0]) begin
      assert (p_written_q - p_gone_q <= SERIAL_W'(P_HDR_DEPTH));
      assert (p_out_count_q - p_gone_q == tx_held_q + SERIAL_W'(p_mid_q));
    end
    if (check && CHECKS[2] && !CONTAIN) begin
      assert (np_written_q - np_out_count_q <= SERIAL_W'(NP_DEPTH + 1));
    end
    if (check && CHECKS[3] && !CONTAIN) begin
      assert (cpl_written_q - cpl_out_count_q <= SERIAL_W'(CPL_HDR_DEPTH + 1));
    end
  end

  // Posted writes leave once each and in order
  always_ff @(posedge rd_clk) begin
    if (check && CHECKS[1] && p_out_take) begin
      assert (p_out.meta.reg_data[SERIAL_W-1:0] == p_out_count_q);
      assert (p_out_count_q != p_written_q);
    end
    if (check && CHECKS[1] && !CONTAIN) begin
      assert (!rd_drop);
    end
  end

  // An NP or Cpl leaves once, in order, and only after the P it must follow
  // were sent. A Cpl with RO set need not wait.
  logic [1:0] lane_take;
  logic [1:0][SERIAL_W-1:0] lane_out_count;
  logic [1:0][SERIAL_W-1:0] lane_out_serial;

  assign lane_take = {cpl_out_take, np_out_take};
  assign lane_out_count = {cpl_out_count_q, np_out_count_q};
  assign lane_out_serial = {
    cpl_out.meta.reg_data[3*SERIAL_W-1:2*SERIAL_W], np_out.meta.reg_data[4*SERIAL_W-1:3*SERIAL_W]
  };

  always_ff @(posedge rd_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (check && CHECKS[2+lane] && lane_take[lane] && !rd_contain) begin
        assert (lane_out_serial[lane] == lane_out_count[lane]);
        assert (lane_out_count[lane] != lane_written[lane]);
        assert (ghost_met(lane, lane_out_count[lane]));
      end
    end
  end

  // A forwarded read is offered to bn_tx only while its tag has stayed live in
  // every cycle since its grant
  logic [3:0] tag_left_q;
  logic [1:0] np_out_tag;
  logic np_out_fwd;

  assign np_out_tag = dut.u_rd_np.out_meta.bridge_tag[1:0];
  assign np_out_fwd = dut.u_rd_np.out_valid_q && dut.u_rd_np.out_meta.route != ROUTE_INT;

  always_ff @(posedge rd_clk) begin
    if (rd_rst) begin
      tag_left_q <= '0;
    end else begin
      for (int tag = 0; tag < 4; tag++) begin
        if (alloc.valid && alloc.ready && !alloc.refuse && any_alloc_tag == 2'(tag)) begin
          tag_left_q[tag] <= 1'b0;
        end else if (!any_tag_live[tag]) begin
          tag_left_q[tag] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (check && CHECKS[2] && np_out_fwd) begin
      assert (dut.u_rd_np.out_meta.bridge_tag == TAG_IDX_W'(np_out_tag));
      assert (dut.u_rd_np.out_dead_q == tag_left_q[np_out_tag]);
      if (np_out.valid) assert (!tag_left_q[np_out_tag]);
    end
  end

  // A posted write with a free output never waits, whatever the NP queue does.
  // Count the cycles in a row in which a written P has not left although the
  // output is free and nothing is owed at the ingress. A P stalled for good
  // still trips the count, because the posted queue fills and admission stops.
  logic [3:0] p_wait_q;

  always_ff @(posedge rd_clk) begin
    if (rd_rst) begin
      p_wait_q <= '0;
    end else if (p_out_take || rd_drop || !p_out.ready || p_out.valid ||
                 p_out_count_q == p_written_q || p_headers_q != p_admitted_q ||
                 beats_owed_q != '0) begin
      p_wait_q <= '0;
    end else if (p_wait_q != 4'hF) begin
      p_wait_q <= p_wait_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (ONE_CLOCK && !CONTAIN && check && CHECKS[4]) begin
      assert (p_wait_q <= 4'(P_WAIT_BOUND));
    end
  end

  // Held reset: after a reset request of either half the read half stops at
  // a TLP boundary within HOLD_BOUND of its cycles, its outputs being taken.
  // A read half that runs again while the write half is stopped must stop
  // once more. The length of the handshake that follows is proved on the two
  // bn_ord_hold halves alone.
  logic handshake;
  logic rd_stopped_q;
  logic [5:0] reach_rd_q;

  assign handshake = HOLD && (wr_rst || rd_rst || !dut.wr_run || !dut.rd_run);
  assign hold_fair = handshake;

  always_ff @(posedge rd_clk) begin
    if (!handshake || (dut.rd_run && dut.wr_state == 2'b01)) begin
      rd_stopped_q <= 1'b0;
    end else if (!dut.rd_run) begin
      rd_stopped_q <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!handshake || rd_stopped_q || !dut.rd_run) begin
      reach_rd_q <= '0;
    end else if (reach_rd_q != 6'h3F) begin
      reach_rd_q <= reach_rd_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (HOLD && rd_start_q == 2'd3) begin
      assert (reach_rd_q <= 6'(HOLD_BOUND));
    end
  end

  `include "bn_ord_owed.svh"
  `include "bn_ord_down.svh"
  `include "bn_ord_level.svh"

  // Invariants for the induction runs, one clock and one reset at the start.
  // Every count of bn_ord is one bit wider than its queue needs, which is too
  // narrow to order two counts, so each is matched against a wider ghost count
  // and the ghosts are ordered instead.
  if (INDUCT) begin : g_induct
    localparam int unsigned PH_IDX_W = $clog2(P_HDR_DEPTH);
    localparam int unsigned PH_CW = $clog2(P_HDR_DEPTH) + 1;
    localparam int unsigned P_ENTRY_W = HDR_W + $bits(bn_meta_t) + BEAT_CNT_W;
    localparam logic [1:0] RUN = 2'b00;
    localparam logic [1:0] STOP = 2'b01;
    // The non-posted, completion and wait checks need more invariants, which
    // the posted order proof alone leaves out to stay cheap
    localparam bit FULL = CHECKS[4:2] != '0;

    logic started;
    logic both_ran_q;
    logic [SERIAL_W-1:0] p_pub_q;
    logic [1:0][SERIAL_W-1:0] p_pub_seen_q;
    logic [SERIAL_W-1:0] p_fetched_q;
    logic [SERIAL_W-1:0] p_freed_q;
    logic [SERIAL_W-1:0] p_rel_count;
    logic [2:0][SERIAL_W-1:0] p_rel_seen_q;
    logic [SERIAL_W-1:0] p_queued;
    logic [SERIAL_W-1:0] p_next;
    logic p_walk_ok;
    bn_meta_t p_entry_meta;
    logic [P_ENTRY_W-1:0] p_entry;

    initial begin
      if (!ONE_CLOCK || HOLD || CONTAIN || 2 ** PH_IDX_W != P_HDR_DEPTH) begin
        $error("bn_ord_fv: induction needs one clock and a power-of-two posted queue");
      end
    end

    assign started = wr_start_q == 2'd3;

    // Posted counts from the freed slot as the write half sees it up to
    // admission, each at most a queue behind the next
    localparam int unsigned P_CHAIN = 11;
    logic [P_CHAIN-1:0][SERIAL_W-1:0] p_chain;
    int p_chain_sum;
    int p_beat_sum;

    assign p_chain = {
      p_admitted_q,
      p_headers_q,
      p_pub_q,
      p_pub_seen_q[0],
      p_pub_seen_q[1],
      p_fetched_q,
      p_freed_q,
      p_rel_count,
      p_rel_seen_q[0],
      p_rel_seen_q[1],
      p_rel_seen_q[2]
    };
    assign p_rel_count = both_ran_q ? p_freed_q - SERIAL_W'(dut.u_p_hdr_rel.pending_q) : '0;

    // Ghost counts of publishing, fetching and freeing, and their copies as
    // the far half sees them
    always_ff @(posedge wr_clk) begin
      if (wr_rst) begin
        both_ran_q <= 1'b0;
        p_pub_q <= '0;
        p_pub_seen_q <= '0;
        p_fetched_q <= '0;
        p_freed_q <= '0;
        p_rel_seen_q <= '0;
      end else begin
        if (dut.wr_run && dut.rd_run) both_ran_q <= 1'b1;
        p_pub_q <= p_pub_q + SERIAL_W'(dut.p_publish);
        p_pub_seen_q <= {p_pub_seen_q[0], p_pub_q};
        p_fetched_q <= p_fetched_q + SERIAL_W'(dut.rd_run && dut.p_hdr_re);
        p_freed_q <= p_freed_q + (dut.rd_run ? SERIAL_W'(dut.p_hdr_release) : '0);
        p_rel_seen_q <= {p_rel_seen_q[1:0], p_rel_count};
      end
    end

    // Posted beats admitted and freed, and the freed count as the write half
    // sees it
    localparam int unsigned PD_CW = $clog2(P_DATA_BEATS) + 1;

    logic [PD_CW-1:0] p_beats_in_q;
    logic [PD_CW-1:0] p_beats_freed_q;
    logic [2:0][PD_CW-1:0] p_beat_seen_q;
    int unsigned p_beats_queued;
    logic [6:0][PD_CW-1:0] p_beat_chain;

    always_ff @(posedge wr_clk) begin
      if (wr_rst) begin
        p_beats_in_q <= '0;
        p_beats_freed_q <= '0;
        p_beat_seen_q <= '0;
      end else begin
        p_beats_in_q <= p_beats_in_q + (ing.p_admit ? PD_CW'(admit_beats) : '0);
        p_beats_freed_q <= p_beats_freed_q + (dut.rd_run ? PD_CW'(dut.p_beat_release) : '0);
        p_beat_seen_q <= {p_beat_seen_q[1:0], both_ran_q ? dut.u_p_beat_rel.count_q : '0};
      end
    end

    // Beats of the writes from the head onward, less those the head has read
    always_comb begin
      p_beats_queued = 0;
      for (int index = 0; index <= int'(P_HDR_DEPTH); index++) begin
        if (SERIAL_W'(index) < p_admitted_q - p_fetched_q + SERIAL_W'(dut.u_rd_p.head_valid_q)) begin
          p_beats_queued += int'(p_beats_q[SLOT_W'(p_fetched_q) - SLOT_W'(dut.u_rd_p.head_valid_q) +
                                            SLOT_W'(index)]);
        end
      end
      if (dut.u_rd_p.head_valid_q) p_beats_queued -= int'(dut.u_rd_p.beat_num_q);
    end

    // Every write from the head onward has a payload
    always_comb begin
      if (started && both_ran_q) begin
        for (int index = 0; index < int'(P_HDR_DEPTH); index++) begin
          if (SERIAL_W'(index) < p_admitted_q - p_fetched_q + SERIAL_W'(dut.u_rd_p.head_valid_q)) begin
            assert (p_beats_q[SLOT_W'(p_fetched_q) - SLOT_W'(dut.u_rd_p.head_valid_q) +
                              SLOT_W'(index)] != '0);
          end
        end
      end
    end

    assign p_beat_chain = {
      p_beats_in_q,
      p_beats_freed_q,
      dut.u_p_beat_rel.count_q,
      p_beat_seen_q[0],
      p_beat_seen_q[1],
      p_beat_seen_q[2],
      p_beats_in_q - PD_CW'(P_DATA_BEATS)
    };

    always_comb begin
      p_beat_sum = 0;
      if (started && both_ran_q) begin
        for (int link = 0; link < 6; link++) begin
          assert (p_beat_chain[link+1] - p_beat_chain[link] <= PD_CW'(P_DATA_BEATS));
          assert (p_beat_chain[6] - p_beat_chain[link] <= PD_CW'(P_DATA_BEATS));
        end
        for (int link = 0; link < 6; link++) begin
          p_beat_sum += int'(PD_CW'(p_beat_chain[link+1] - p_beat_chain[link]));
        end
        if (FULL) assert (p_beat_sum == int'(PD_CW'(p_beat_chain[6] - p_beat_chain[0])));
        assert (p_beats_queued <= P_DATA_BEATS);
        assert (int'(PD_CW'(p_beats_in_q - p_beats_freed_q)) == p_beats_queued);
        assert (dut.u_p_beat_rel.count_q + dut.u_p_beat_rel.pending_q == p_beats_freed_q);
        assert (dut.u_p_beat_rel.gray_q ==
                (dut.u_p_beat_rel.count_q ^ (dut.u_p_beat_rel.count_q >> 1)));
        assert (dut.p_beat_released_wr == p_beat_seen_q[1]);
        assert (dut.u_wr.p_beat_rel_q == p_beat_seen_q[2]);
        assert (dut.u_wr.p_beat_used_q == p_beats_in_q - p_beat_seen_q[2]);
      end
    end

    // Start-up schedule. With one clock and one reset both handshakes run the
    // same way every time, so each step is pinned by its cycle count after
    // reset, along with the drain count and the quiet period. The steps were
    // read from a cover trace. The base case reaches only the first steps, so
    // a changed handshake shows up as a failed induction step.
    localparam logic [1:0] READY = 2'b10;
    localparam logic [1:0] CLEAR = 2'b11;
    localparam int unsigned BOOT_RUN = 14;

    /* verilator lint_off PROCASSINIT */
    logic [4:0] boot_q = '0;
    /* verilator lint_on PROCASSINIT */
    logic [4:0] boot_step;
    logic [1:0] wr_boot_state;
    logic [1:0] rd_boot_state;
    logic [1:0][1:0] wr_state_seen_q;
    logic [1:0][1:0] rd_state_seen_q;

    always_ff @(posedge wr_clk) begin
      if (boot_q != 5'h1F) boot_q <= boot_q + 1'b1;
    end

    // Follow each half's state as its peer's synchronizer sees it
    always_ff @(posedge wr_clk) begin
      if (wr_rst) begin
        rd_state_seen_q <= {RUN, RUN};
        wr_state_seen_q <= {RUN, RUN};
      end else begin
        rd_state_seen_q <= {rd_state_seen_q[0], dut.rd_state};
        wr_state_seen_q <= {wr_state_seen_q[0], dut.wr_state};
      end
    end

    function automatic logic [1:0] boot_state(input logic [4:0] step, input logic [4:0] ready_end);
      if (step < 5'd3) return STOP;
      else if (step < 5'd6) return CLEAR;
      else if (step < ready_end) return READY;
      else return RUN;
    endfunction

    always_comb begin
      boot_step = boot_q - 5'd3;
      wr_boot_state = boot_state(boot_step, 5'd13);
      rd_boot_state = boot_state(boot_step, 5'd9);
    end

    // Each half's state as its peer's synchronizer holds it, one and two
    // cycles back, and the crossing synchronizers against the ghost counts
    always_comb begin
      if (FULL && started) begin
        assert (u_catch_rd_rst.u_catch.chain_q == ((boot_step == 5'd0) ? 3'b111 :
                (boot_step == 5'd1) ? 3'b110 : (boot_step == 5'd2) ? 3'b100 : 3'b000));
        assert (u_catch_wr_rst.u_catch.chain_q == ((boot_step == 5'd0) ? 3'b111 :
                (boot_step == 5'd1) ? 3'b110 : (boot_step == 5'd2) ? 3'b100 : 3'b000));
        assert (u_catch_rd_rst.u_sync.stage_q[0] == 1'(boot_step <= 5'd3));
        assert (u_catch_rd_rst.u_sync.stage_q[1] == 1'(boot_step <= 5'd4));
        assert (u_catch_wr_rst.u_sync.stage_q[0] == 1'(boot_step <= 5'd3));
        assert (u_catch_wr_rst.u_sync.stage_q[1] == 1'(boot_step <= 5'd4));
        assert (dut.u_hold_wr.u_sync_peer.stage_q[0][2] == 1'(boot_step <= 5'd3));
        assert (dut.u_hold_wr.u_sync_peer.stage_q[1][2] == 1'(boot_step <= 5'd4));
        assert (dut.u_hold_rd.u_sync_peer.stage_q[0][2] == 1'(boot_step <= 5'd3));
        assert (dut.u_hold_rd.u_sync_peer.stage_q[1][2] == 1'(boot_step <= 5'd4));
        assert (dut.u_hold_wr.unseen_q == (boot_step <= 5'd2));
        assert (dut.u_hold_rd.unseen_q == (boot_step <= 5'd2));
        assert (dut.u_hold_wr.settle_q == ((boot_step < 5'd2) ? 2'(boot_step) : 2'd2));
        assert (dut.u_hold_rd.settle_q == ((boot_step < 5'd2) ? 2'(boot_step) : 2'd2));
        assert (rd_state_seen_q[0] == ((boot_step >= 5'd1) ? boot_state(boot_step - 5'd1, 5'd9) : RUN));
        assert (rd_state_seen_q[1] == ((boot_step >= 5'd2) ? boot_state(boot_step - 5'd2, 5'd9) : RUN));
        assert (wr_state_seen_q[0] == ((boot_step >= 5'd1) ? boot_state(boot_step - 5'd1, 5'd13) : RUN));
        assert (wr_state_seen_q[1] == ((boot_step >= 5'd2) ? boot_state(boot_step - 5'd2, 5'd13) : RUN));
      end
      if (FULL && started && both_ran_q) begin
        for (int stage = 0; stage < 2; stage++) begin
          assert (dut.u_p_pub_sync.u_sync.stage_q[stage] ==
                  (PH_CW'(p_pub_seen_q[stage]) ^ (PH_CW'(p_pub_seen_q[stage]) >> 1)));
          assert (dut.u_p_hdr_rel_sync.u_sync.stage_q[stage] ==
                  (PH_CW'(p_rel_seen_q[stage]) ^ (PH_CW'(p_rel_seen_q[stage]) >> 1)));
          assert (dut.u_p_beat_rel_sync.u_sync.stage_q[stage] ==
                  (p_beat_seen_q[stage] ^ (p_beat_seen_q[stage] >> 1)));
        end
      end
    end

    always_comb begin
      if (FULL && !started && boot_q != '0) begin
        assert (dut.wr_state == STOP || dut.wr_state == CLEAR);
        assert (dut.rd_state == STOP || dut.rd_state == CLEAR);
      end
      if (FULL && !started && boot_q > 5'd1) begin
        assert (dut.wr_state == STOP && dut.rd_state == STOP);
      end
      assert (wr_start_q == rd_start_q);
      assert (wr_start_q == ((boot_q < 5'd3) ? 2'(boot_q) : 2'd3));
      if (started) begin
        assert (both_ran_q == (boot_step >= 5'(BOOT_RUN)));
        assert (dut.u_hold_wr.u_sync_peer.stage_q[0][1:0] == rd_state_seen_q[0]);
        assert (dut.u_hold_wr.u_sync_peer.stage_q[1][1:0] == rd_state_seen_q[1]);
        assert (dut.u_hold_rd.u_sync_peer.stage_q[0][1:0] == wr_state_seen_q[0]);
        assert (dut.u_hold_rd.u_sync_peer.stage_q[1][1:0] == wr_state_seen_q[1]);
        assert (dut.wr_state == wr_boot_state && dut.rd_state == rd_boot_state);
        assert (dut.u_hold_wr.drain_q == ((boot_step < 5'd12) ? 4'(boot_step) :
                (boot_step < 5'(BOOT_RUN)) ? 4'd12 : 4'd0));
        assert (dut.u_hold_rd.drain_q == '0);
        assert (dut.u_wr.quiet_q == ((boot_step < 5'(BOOT_RUN)) ? 2'd2 :
                (boot_step == 5'(BOOT_RUN)) ? 2'd1 : 2'd0));
      end
      if (started && !both_ran_q) begin
        assert (p_admitted_q == '0 && p_headers_q == '0 && p_written_q == '0);
        assert (beats_owed_q == '0 && p_pub_q == '0 && p_fetched_q == '0 && p_freed_q == '0);
        assert (p_pub_seen_q == '0 && p_rel_seen_q == '0);
        assert (p_beats_in_q == '0 && p_beats_freed_q == '0 && p_beat_seen_q == '0);
        assert (p_out_count_q == '0 && p_gone_q == '0 && tx_held_q == '0 && !p_mid_q);
        assert (!p_out.valid && !dut.u_rd_p.head_valid_q && dut.u_rd_p.beat_num_q == '0);
        if (FULL) begin
          assert (dut.u_rd_p.unsent_q == '0 && !dut.u_rd_p.in_tlp_q);
          assert (p_beats_q == '0);
          // Both halves have cleared their counts from the fourth step on, and
          // the synchronizers hold the cleared values one and two steps later
          if (boot_step >= 5'd3) begin
            assert (dut.u_p_pub.count_q == '0 && dut.u_p_pub.pending_q == '0 && dut.u_p_pub.gray_q == '0);
            assert (dut.u_np_pub.count_q == '0 && dut.u_np_pub.pending_q == '0 && dut.u_np_pub.gray_q == '0);
            assert (dut.u_cpl_pub.count_q == '0 && dut.u_cpl_pub.pending_q == '0 && dut.u_cpl_pub.gray_q == '0);
            assert (dut.u_p_hdr_rel.count_q == '0 && dut.u_p_hdr_rel.pending_q == '0 && dut.u_p_hdr_rel.gray_q == '0);
            assert (dut.u_p_beat_rel.count_q == '0 && dut.u_p_beat_rel.pending_q == '0 && dut.u_p_beat_rel.gray_q == '0);
            assert (dut.u_np_rel.count_q == '0 && dut.u_np_rel.pending_q == '0 && dut.u_np_rel.gray_q == '0);
            assert (dut.u_np_slot_rel.count_q == '0 && dut.u_np_slot_rel.pending_q == '0 && dut.u_np_slot_rel.gray_q == '0);
            assert (dut.u_cpl_hdr_rel.count_q == '0 && dut.u_cpl_hdr_rel.pending_q == '0 && dut.u_cpl_hdr_rel.gray_q == '0);
            assert (dut.u_cpl_beat_rel.count_q == '0 && dut.u_cpl_beat_rel.pending_q == '0 && dut.u_cpl_beat_rel.gray_q == '0);
            assert (dut.u_sent.count_q == '0 && dut.u_sent.pending_q == '0 && dut.u_sent.gray_q == '0);
            assert (dut.down_gen_q == '0 && dut.down_gray_q == '0);
          end
          if (boot_step >= 5'd4) begin
            assert (dut.u_p_pub_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_np_pub_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_cpl_pub_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_p_hdr_rel_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_p_beat_rel_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_np_rel_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_np_slot_rel_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_cpl_hdr_rel_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_cpl_beat_rel_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_sent_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_down_pub_sync.u_sync.stage_q[0] == '0);
          end
          if (boot_step >= 5'd5) begin
            assert (dut.u_p_pub_sync.u_sync.stage_q[1] == '0);
            assert (dut.u_np_pub_sync.u_sync.stage_q[1] == '0);
            assert (dut.u_cpl_pub_sync.u_sync.stage_q[1] == '0);
            assert (dut.u_p_hdr_rel_sync.u_sync.stage_q[1] == '0);
            assert (dut.u_p_beat_rel_sync.u_sync.stage_q[1] == '0);
            assert (dut.u_np_rel_sync.u_sync.stage_q[1] == '0);
            assert (dut.u_np_slot_rel_sync.u_sync.stage_q[1] == '0);
            assert (dut.u_cpl_hdr_rel_sync.u_sync.stage_q[1] == '0);
            assert (dut.u_cpl_beat_rel_sync.u_sync.stage_q[1] == '0);
            assert (dut.u_sent_sync.u_sync.stage_q[1] == '0);
            assert (dut.u_down_pub_sync.u_sync.stage_q[1] == '0);
          end
          assert (dut.u_rd_p.hdr_idx_q == '0 && dut.u_rd_p.fetched_q == '0 && dut.u_rd_p.sent_q == '0);
          assert (dut.u_wr.admit_idx_q == '0 && dut.u_wr.hdr_idx_q == '0 && dut.u_wr.pub_idx_q == '0);
          assert (dut.u_wr.hdr_count_q == '0 && dut.u_wr.pub_count_q == '0);
          assert (dut.u_wr.beats_unpub_q == '0 && dut.u_wr.p_open_q == '0 && dut.u_wr.np_open_q == '0);
          assert (dut.u_wr.p_hdr_used_q == '0 && dut.u_wr.p_beat_used_q == '0 && dut.u_wr.np_used_q == '0);
          assert (dut.u_wr.p_hdr_rel_q == '0 && dut.u_wr.p_beat_rel_q == '0 && dut.u_wr.np_rel_q == '0);
          assert (dut.u_wr.np_freed_q == '0 && dut.u_wr.np_claim_q == '0);
          assert (dut.u_wr.np_idx_q == '0 && dut.u_ido.p_count_q == '0);
          assert (dut.u_rd_np.fetched_q == '0 && dut.u_rd_np.retired_q == '0);
          assert (dut.u_rd_np.fetch_idx_q == '0 && !dut.u_rd_np.out_valid_q);
          assert (dut.u_np_clr.requested_q == '0 && dut.u_np_clr.arrived_q == '0);
          assert (dut.u_np_clr.request_idx_q == '0);
          assert (dut.u_cpl_clr.requested_q == '0 && dut.u_cpl_clr.arrived_q == '0);
          assert (dut.u_cpl_clr.request_idx_q == '0);
          assert (dut.u_rd_cpl.fetched_q == '0 && dut.u_rd_cpl.retired_q == '0);
          assert (dut.u_rd_cpl.fetch_idx_q == '0 && dut.u_rd_cpl.beat_num_q == '0);
          assert (!dut.u_wr.np_publish && !dut.u_wr_cpl.pub_q && dut.u_wr_cpl.owner_q == 2'd0);
          assert (dut.u_wr_cpl.hdr_idx_q == '0 && dut.u_wr_cpl.hdr_used_q == '0);
          assert (dut.u_wr_cpl.hdr_rel_q == '0);
          assert (!dut.u_np_clr.install_q && !dut.u_cpl_clr.install_q);
          assert (dut.u_rd_np.state_q == 2'd0 && !dut.u_rd_cpl.head_valid_q);
          assert (dut.u_wr.np_early_q == '0 && dut.u_rd_np.out_gen_q == '0);
          assert (dut.u_rd_np.discard_left_q == '0);
          if (LEVEL == 0) assert (!dut.u_rd_np.requester_down_q);
          assert (dut.u_rd_np.held_q == '0);
          assert (!dut.u_rd_np.refuse_q && !dut.u_wr_cpl.last_regs_q && !cpl_out.valid);
          assert (!dut.u_rd_cpl.in_tlp_q && np_out_count_q == '0 && cpl_out_count_q == '0);
          if (dut.wr_state != STOP) begin
            assert (dut.down_gen_q == '0 && dut.down_gray_q == '0);
            assert (dut.u_np_pub.count_q == '0 && dut.u_np_pub.pending_q == '0);
            assert (dut.u_np_pub.gray_q == '0);
          end
          if (dut.rd_state != STOP) begin
            assert (dut.u_np_rel.count_q == '0 && dut.u_np_rel.pending_q == '0);
            assert (dut.u_np_slot_rel.count_q == '0 && dut.u_np_slot_rel.pending_q == '0);
            assert (dut.u_np_rel.gray_q == '0);
            assert (dut.u_np_slot_rel.gray_q == '0);
          end
          if (dut.rd_state == RUN || dut.rd_state == READY) begin
            assert (dut.u_down_pub_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_down_pub_sync.u_sync.stage_q[1] == '0);
            assert (dut.u_np_pub_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_np_pub_sync.u_sync.stage_q[1] == '0);
          end
          if (dut.wr_state == RUN || dut.wr_state == READY) begin
            assert (dut.u_np_rel_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_np_slot_rel_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_np_rel_sync.u_sync.stage_q[1] == '0);
            assert (dut.u_np_slot_rel_sync.u_sync.stage_q[1] == '0);
          end
          if (dut.wr_state != STOP) begin
            assert (dut.u_cpl_pub.count_q == '0 && dut.u_cpl_pub.pending_q == '0);
            assert (dut.u_cpl_pub.gray_q == '0);
          end
          if (dut.rd_state != STOP) begin
            assert (dut.u_cpl_hdr_rel.count_q == '0 && dut.u_cpl_hdr_rel.pending_q == '0);
            assert (dut.u_cpl_hdr_rel.gray_q == '0);
          end
          if (dut.rd_state == RUN || dut.rd_state == READY) begin
            assert (dut.u_cpl_pub_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_cpl_pub_sync.u_sync.stage_q[1] == '0);
          end
          if (dut.wr_state == RUN || dut.wr_state == READY) begin
            assert (dut.u_cpl_hdr_rel_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_cpl_hdr_rel_sync.u_sync.stage_q[1] == '0);
          end
        end
        if (dut.wr_state != STOP) begin
          assert (dut.u_p_pub.count_q == '0 && dut.u_p_pub.pending_q == '0);
          assert (dut.u_p_pub.gray_q == '0);
        end
        if (dut.rd_state != STOP) begin
          assert (dut.u_p_hdr_rel.count_q == '0 && dut.u_p_hdr_rel.pending_q == '0);
          assert (dut.u_p_hdr_rel.gray_q == '0);
          assert (dut.u_sent.count_q == '0 && dut.u_sent.pending_q == '0);
          assert (dut.u_sent.gray_q == '0);
          assert (dut.u_p_beat_rel.count_q == '0 && dut.u_p_beat_rel.pending_q == '0);
          assert (dut.u_p_beat_rel.gray_q == '0);
        end
        if (dut.rd_state == RUN || dut.rd_state == READY) begin
          assert (dut.wr_state != STOP);
          assert (dut.u_p_pub_sync.u_sync.stage_q[0] == '0);
          assert (dut.u_p_pub_sync.u_sync.stage_q[1] == '0);
        end
        if (dut.wr_state == RUN || dut.wr_state == READY) begin
          assert (dut.rd_state != STOP);
          assert (dut.u_p_hdr_rel_sync.u_sync.stage_q[0] == '0);
          assert (dut.u_p_hdr_rel_sync.u_sync.stage_q[1] == '0);
          assert (dut.u_sent_sync.u_sync.stage_q[0] == '0);
          assert (dut.u_sent_sync.u_sync.stage_q[1] == '0);
          assert (dut.u_p_beat_rel_sync.u_sync.stage_q[0] == '0);
          assert (dut.u_p_beat_rel_sync.u_sync.stage_q[1] == '0);
        end
      end
    end

    // Posted write half and the crossing against the ghost counts
    always_comb begin
      p_chain_sum = 0;
      if (started && both_ran_q) begin
        for (int link = 0; link < P_CHAIN - 1; link++) begin
          assert (p_chain[link+1] - p_chain[link] <= SERIAL_W'(P_HDR_DEPTH));
          assert (p_chain[P_CHAIN-1] - p_chain[link] <= SERIAL_W'(P_HDR_DEPTH));
        end
        for (int link = 0; link < P_CHAIN - 1; link++) begin
          p_chain_sum += int'(span(p_chain[link+1], p_chain[link]));
        end
        if (FULL) begin
          assert (p_pub_q - p_pub_seen_q[0] <= SERIAL_W'(1));
          assert (p_pub_seen_q[0] - p_pub_seen_q[1] <= SERIAL_W'(1));
          assert (p_rel_count - p_rel_seen_q[0] <= SERIAL_W'(1));
          assert (p_rel_seen_q[0] - p_rel_seen_q[1] <= SERIAL_W'(1));
          assert (p_rel_seen_q[1] - p_rel_seen_q[2] <= SERIAL_W'(1));
          assert (p_chain_sum == int'(span(p_chain[P_CHAIN-1], p_chain[0])));
        end

        assert (dut.u_wr.p_open_q == PH_CW'(p_admitted_q - p_headers_q));
        assert (dut.u_wr.hdr_count_q == PH_CW'(p_headers_q));
        assert (dut.u_wr.pub_count_q == PH_CW'(p_pub_q));
        assert (dut.u_wr.admit_idx_q == p_admitted_q[PH_IDX_W-1:0]);
        assert (dut.u_wr.hdr_idx_q == p_headers_q[PH_IDX_W-1:0]);
        assert (dut.u_wr.pub_idx_q == p_pub_q[PH_IDX_W-1:0]);
        assert (dut.u_ido.p_count_q == p_written_q);
        assert (dut.u_wr.p_hdr_rel_q == PH_CW'(p_rel_seen_q[2]));
        assert (dut.u_wr.p_hdr_used_q == PH_CW'(p_admitted_q - p_rel_seen_q[2]));

        assert (dut.u_p_pub.count_q == PH_CW'(p_pub_q));
        assert (dut.u_p_pub.pending_q == '0);
        assert (dut.u_p_pub.gray_q == (dut.u_p_pub.count_q ^ (dut.u_p_pub.count_q >> 1)));
        assert (dut.p_published_rd == PH_CW'(p_pub_seen_q[1]));
        assert (dut.u_rd_p.fetched_q == PH_CW'(p_fetched_q));
        assert (dut.u_p_hdr_rel.count_q == PH_CW'(p_rel_count));
        assert (dut.u_p_hdr_rel.pending_q <= PH_CW'(FULL ? P_HDR_DEPTH : 2));
        assert (dut.u_p_hdr_rel.gray_q ==
                (dut.u_p_hdr_rel.count_q ^ (dut.u_p_hdr_rel.count_q >> 1)));
        assert (dut.p_hdr_released_wr == PH_CW'(p_rel_seen_q[1]));
        assert (p_rel_count - p_rel_seen_q[0] <= SERIAL_W'(2));
        assert (dut.u_sent.count_q == dut.u_rd_p.sent_q);
        assert (dut.u_sent.pending_q == '0);
        assert (dut.u_sent.gray_q == (dut.u_sent.count_q ^ (dut.u_sent.count_q >> 1)));
      end
    end

    // Infinite credits read as all ones once the read half is out of reset
    always_comb begin
      if (started && both_ran_q) begin
        assert (egr.ph_avail == '1 && egr.pd_avail == '1);
        assert (egr.nph_avail == '1);
        assert (egr.cplh_avail == '1 && egr.cpld_avail == '1);
      end
    end

    // Posted beats: the admitted beats of every unpublished write are either
    // written and not yet published or still owed by the ingress
    int unsigned p_unpub_beats;

    always_comb begin
      p_unpub_beats = 0;
      for (int index = 0; index < int'(P_HDR_DEPTH); index++) begin
        if (SERIAL_W'(index) < p_admitted_q - p_pub_q) begin
          p_unpub_beats += int'(p_beats_q[SLOT_W'(p_pub_q) + SLOT_W'(index)]);
        end
      end
    end

    always_comb begin
      if (started) begin
        for (int slot = 0; slot < int'(P_HDR_DEPTH); slot++) begin
          assert (dut.u_wr.admit_beats_q[slot] == p_beats_q[slot]);
          assert (p_beats_q[slot] == '0 || p_beats_q[slot] == BEAT_CNT_W'(1) ||
                  p_beats_q[slot] == BEAT_CNT_W'(MAX_BEATS));
        end
        assert (int'(dut.u_wr.beats_unpub_q) + int'(beats_owed_q) == p_unpub_beats);
      end
      if (started && both_ran_q && dut.u_rd_p.head_valid_q) begin
        assert (dut.u_rd_p.head_beats == p_beats_q[SLOT_W'(p_fetched_q - 1'b1)]);
      end
    end

    // Posted read half: walk the queue from the output stage to the newest
    // entry, each serial number one past the last real write before it
    assign p_queued = p_headers_q - p_fetched_q;

    always_comb begin
      p_walk_ok = 1'b1;
      p_entry = '0;
      p_entry_meta = '0;
      p_next = p_out_count_q + SERIAL_W'(p_out.valid && p_out.sop);
      if (dut.u_rd_p.head_valid_q) begin
        if (dut.u_rd_p.head_meta.reg_data[SERIAL_W-1:0] !=
            p_next - SERIAL_W'(dut.u_rd_p.beat_num_q != '0)) begin
          p_walk_ok = 1'b0;
        end
        p_next = dut.u_rd_p.head_meta.reg_data[SERIAL_W-1:0] + SERIAL_W'(dut.u_rd_p.head_real);
      end else if (dut.u_rd_p.beat_num_q != '0) begin
        p_walk_ok = 1'b0;
      end
      for (int index = 0; index < int'(P_HDR_DEPTH); index++) begin
        if (SERIAL_W'(index) < p_queued) begin
          p_entry = dut.u_p_hdr_array.g_flops.g_slice[0].mem[PH_IDX_W'(p_fetched_q) + PH_IDX_W'(index)];
          p_entry_meta = p_entry[HDR_W+:$bits(bn_meta_t)];
          if (p_entry[P_ENTRY_W-1-:BEAT_CNT_W] !=
              p_beats_q[SLOT_W'(p_fetched_q) + SLOT_W'(index)]) begin
            p_walk_ok = 1'b0;
          end
          if (p_entry_meta.reg_data[SERIAL_W-1:0] != p_next) p_walk_ok = 1'b0;
          if (p_entry_meta.route == ROUTE_FWD || p_entry_meta.route == ROUTE_INT) begin
            p_next = p_next + 1'b1;
          end
        end
      end
      if (p_next != p_written_q) p_walk_ok = 1'b0;
    end

    always_comb begin
      if (started && both_ran_q) begin
        assert (dut.u_rd_p.hdr_idx_q == p_fetched_q[PH_IDX_W-1:0]);
        assert (p_walk_ok);
        if (p_out.valid) begin
          assert (p_out.meta.reg_data[SERIAL_W-1:0] ==
                  p_out_count_q - SERIAL_W'(!p_out.sop));
        end
        assert (p_mid_q == (p_out.valid ? !p_out.sop : dut.u_rd_p.beat_num_q != '0));
        assert (p_written_q - p_out_count_q <= SERIAL_W'(P_HDR_DEPTH));
        assert (p_out_count_q - p_gone_q <= SERIAL_W'(P_HDR_DEPTH));
        assert (tx_held_q <= SERIAL_W'(P_HDR_DEPTH));
        if (p_out.valid) begin
          assert (p_out.eop == (dut.u_rd_p.beat_num_q == '0));
        end
        if (p_out.valid && !p_out.eop) begin
          assert (p_out.sop == (dut.u_rd_p.beat_num_q == BEAT_CNT_W'(1)));
        end
        if (dut.u_rd_p.beat_num_q != '0) begin
          assert (dut.u_rd_p.head_valid_q && dut.u_rd_p.head_real);
          assert (dut.u_rd_p.beat_num_q < dut.u_rd_p.head_out_beats);
        end
        assert (dut.u_rd_p.sent_q == p_gone_q);
        assert (p_fetched_q - p_freed_q == SERIAL_W'(dut.u_rd_p.head_valid_q) +
                SERIAL_W'(dut.u_rd_p.unsent_q) - SERIAL_W'(dut.u_rd_p.beat_num_q != '0));
        assert (dut.u_rd_p.unsent_q ==
                PH_CW'(tx_held_q) + PH_CW'(p_out.valid || dut.u_rd_p.beat_num_q != '0));
      end
    end

    // Posted wait: while the output is free and every admitted write is in
    // the queue, the oldest write not yet started reaches the output stage in
    // a fixed number of cycles. Publishing goes one entry a cycle, the count
    // takes three cycles to become visible, and each discard entry ahead of
    // the write takes one cycle at the head.
    if (CHECKS[4]) begin : g_wait
      logic counting;
      logic found;
      int unsigned ahead;
      int unsigned visible;
      int unsigned wait_left;
      logic [SERIAL_W-1:0] target;
      logic [P_ENTRY_W-1:0] wait_entry;
      bn_meta_t wait_meta;

      assign counting = p_out.ready && !p_out.valid && p_out_count_q != p_written_q &&
          p_headers_q == p_admitted_q && beats_owed_q == '0;

      always_comb begin
        found = 1'b0;
        ahead = 0;
        target = '0;
        wait_entry = '0;
        wait_meta = '0;
        for (int index = 0; index < int'(P_HDR_DEPTH); index++) begin
          if (!found && SERIAL_W'(index) < p_headers_q - p_fetched_q) begin
            wait_entry = dut.u_p_hdr_array.g_flops.g_slice[0].mem[PH_IDX_W'(p_fetched_q) + PH_IDX_W'(index)];
            wait_meta = wait_entry[HDR_W+:$bits(bn_meta_t)];
            if (wait_meta.route == ROUTE_FWD || wait_meta.route == ROUTE_INT) begin
              found = 1'b1;
              ahead = index;
              target = p_fetched_q + SERIAL_W'(index);
            end
          end
        end
        if (target - p_pub_q < SERIAL_W'(8)) begin
          visible = int'(span(target, p_pub_q)) + 3;
        end else if (target - p_pub_seen_q[0] < SERIAL_W'(8)) begin
          visible = 2;
        end else if (target - p_pub_seen_q[1] < SERIAL_W'(8)) begin
          visible = 1;
        end else begin
          visible = 0;
        end
        if (dut.u_rd_p.head_valid_q && dut.u_rd_p.head_real) begin
          wait_left = 0;
        end else begin
          wait_left = ((ahead > visible) ? ahead : visible) + 1;
        end
      end

      always_comb begin
        if (started && both_ran_q && counting) begin
          assert (found || (dut.u_rd_p.head_valid_q && dut.u_rd_p.head_real));
          assert (int'(p_wait_q) + wait_left + 1 <= int'(P_WAIT_BOUND));
        end
        if (started) begin
          assert (p_wait_q <= 4'(P_WAIT_BOUND));
        end
        if (started && !both_ran_q) begin
          assert (p_wait_q == '0);
        end
      end
    end

    if (FULL) begin : g_full
      // Sent count as the write half sees it, two synchronizer stages behind
      logic [1:0][SERIAL_W-1:0] p_gone_seen_q;

      always_ff @(posedge wr_clk) begin
        if (wr_rst) begin
          p_gone_seen_q <= '0;
        end else begin
          p_gone_seen_q <= {p_gone_seen_q[0], both_ran_q ? p_gone_q : '0};
        end
      end

      // Requester entries: a pending entry is not yet seen as sent and lies at
      // or past the last write of each requester that maps to it, and a clear
      // entry means every such write has gone
      logic [1:0] req_hit;
      logic [1:0][2:0] req_entry;
      logic [1:0] req_met;

      always_comb begin
        for (int req = 0; req < 2; req++) begin
          req_hit[req] = 1'b0;
          req_entry[req] = 3'(NUM_RIDS);
          for (int entry = int'(NUM_RIDS) - 1; entry >= 0; entry--) begin
            if (rid_valid_q[entry] && rid_value_q[entry] == 2'(req)) begin
              req_hit[req] = 1'b1;
              req_entry[req] = 3'(entry);
            end
          end
          req_met[req] = last_p_met_q[req] || met(last_p_of_q[req], p_gone_q);
        end
      end

      always_comb begin
        if (started && both_ran_q) begin
          if (dut.u_wr.quiet_q == '0) begin
            assert (ing.p_hdr_free == 8'(P_HDR_DEPTH) - 8'(dut.u_wr.p_hdr_used_q));
            assert (ing.p_beat_free == 8'(P_DATA_BEATS) - 8'(dut.u_wr.p_beat_used_q));
          end else begin
            assert (ing.p_hdr_free == '0 && ing.p_beat_free == '0);
          end
          assert (p_written_q - p_gone_q <= SERIAL_W'(P_HDR_DEPTH));
          assert (p_out_count_q - p_gone_q == tx_held_q + SERIAL_W'(p_mid_q));
          assert (dut.u_sent_sync.u_sync.stage_q[0] == gray(p_gone_seen_q[0]));
          assert (dut.u_sent_sync.u_sync.stage_q[1] == gray(p_gone_seen_q[1]));
          assert (p_gone_q - p_gone_seen_q[0] <= SERIAL_W'(1));
          assert (p_gone_seen_q[0] - p_gone_seen_q[1] <= SERIAL_W'(1));
          assert (p_gone_seen_q[1] - dut.u_ido.seen_q <= SERIAL_W'(1));
          for (int req = 0; req < 2; req++) begin
            if (!req_met[req]) begin
              assert (met(last_p_of_q[req], p_written_q));
              assert (last_p_of_q[req] - p_gone_q <= SERIAL_W'(P_HDR_DEPTH));
            end
            if (dut.u_ido.pending_q[req_entry[req]]) begin
              assert (dut.u_ido.seq_q[req_entry[req]] != dut.u_ido.seen_q);
              assert (met(dut.u_ido.seen_q, dut.u_ido.seq_q[req_entry[req]]));
              assert (met(dut.u_ido.seq_q[req_entry[req]], p_written_q));
              assert (req_met[req] || met(last_p_of_q[req], dut.u_ido.seq_q[req_entry[req]]));
            end else begin
              assert (req_met[req]);
            end
          end
        end
        if (started && !both_ran_q) begin
          assert (p_gone_seen_q == '0 && last_p_met_q == '1);
          assert (dut.u_ido.pending_q == '0 && dut.u_ido.seen_q == '0);
          if (dut.wr_state == RUN || dut.wr_state == READY) begin
            assert (dut.u_sent_sync.u_sync.stage_q[0] == '0);
            assert (dut.u_sent_sync.u_sync.stage_q[1] == '0);
          end
        end
      end
    end

    // Non-posted and completion crossings, one lane each. The views below
    // bring each lane's counts and arrays to common names and widths.
    localparam int unsigned LANE_DEPTH = (NP_DEPTH > CPL_HDR_DEPTH) ? NP_DEPTH : CPL_HDR_DEPTH;
    localparam int unsigned VIEW_W = 8;
    localparam logic [1:0] NP_EMPTY = 2'd0;
    localparam logic [1:0] NP_ALLOC = 2'd2;

    logic [1:0][SERIAL_W-1:0] lane_pub;
    logic [1:0][SERIAL_W-1:0] lane_words;
    logic [1:0] lane_order_re;
    logic [1:0] lane_hdr_re;
    logic [1:0] lane_install;
    logic [1:0] lane_head;
    logic [1:0][VIEW_W-1:0] pub_count;
    logic [1:0][VIEW_W-1:0] pub_pending;
    logic [1:0][VIEW_W-1:0] pub_gray;
    logic [1:0][1:0][VIEW_W-1:0] pub_stage;
    logic [1:0][VIEW_W-1:0] rel_count;
    logic [1:0][VIEW_W-1:0] rel_pending;
    logic [1:0][VIEW_W-1:0] rel_gray;
    logic [1:0][1:0][VIEW_W-1:0] rel_stage;
    logic [1:0][VIEW_W-1:0] clr_requested;
    logic [1:0][VIEW_W-1:0] clr_request_idx;
    logic [1:0][VIEW_W-1:0] clr_arrived;
    logic [1:0][VIEW_W-1:0] clr_install_idx;
    logic [1:0][LANE_DEPTH-1:0] clr_cleared;
    logic [1:0][LANE_DEPTH-1:0] clr_waiting;
    logic [1:0][LANE_DEPTH-1:0][SERIAL_W-1:0] clr_snap;
    logic [1:0][2*SERIAL_W:0] order_rdata;
    logic [1:0][LANE_DEPTH-1:0][2*SERIAL_W:0] order_mem;
    logic [1:0][VIEW_W-1:0] rd_fetched;
    logic [1:0][VIEW_W-1:0] rd_fetch_idx;
    logic [1:0][VIEW_W-1:0] rd_retired;
    logic [1:0][VIEW_W-1:0] rd_head_idx;

    // Gather each lane's view. Order words of non-posted entries are written
    // with their header, those of completions when they are published.
    always_comb begin
      lane_pub = {
        cpl_written_q - SERIAL_W'(dut.u_wr_cpl.pub_q), np_written_q - SERIAL_W'(dut.u_wr.np_publish)
      };
      lane_words = {lane_pub[CPL_LANE], np_written_q};
      lane_order_re = {dut.cpl_order_re, dut.np_order_re};
      lane_hdr_re = {dut.cpl_hdr_re, dut.np_hdr_re};
      lane_install = {dut.u_cpl_clr.install_q, dut.u_np_clr.install_q};
      lane_head = {dut.u_rd_cpl.head_valid_q, dut.u_rd_np.state_q != NP_EMPTY};
      pub_count = {VIEW_W'(dut.u_cpl_pub.count_q), VIEW_W'(dut.u_np_pub.count_q)};
      pub_pending = {VIEW_W'(dut.u_cpl_pub.pending_q), VIEW_W'(dut.u_np_pub.pending_q)};
      pub_gray = {VIEW_W'(dut.u_cpl_pub.gray_q), VIEW_W'(dut.u_np_pub.gray_q)};
      rel_count = {VIEW_W'(dut.u_cpl_hdr_rel.count_q), VIEW_W'(dut.u_np_rel.count_q)};
      rel_pending = {VIEW_W'(dut.u_cpl_hdr_rel.pending_q), VIEW_W'(dut.u_np_rel.pending_q)};
      rel_gray = {VIEW_W'(dut.u_cpl_hdr_rel.gray_q), VIEW_W'(dut.u_np_rel.gray_q)};
      for (int stage = 0; stage < 2; stage++) begin
        pub_stage[NP_LANE][stage] = VIEW_W'(dut.u_np_pub_sync.u_sync.stage_q[stage]);
        pub_stage[CPL_LANE][stage] = VIEW_W'(dut.u_cpl_pub_sync.u_sync.stage_q[stage]);
        rel_stage[NP_LANE][stage] = VIEW_W'(dut.u_np_rel_sync.u_sync.stage_q[stage]);
        rel_stage[CPL_LANE][stage] = VIEW_W'(dut.u_cpl_hdr_rel_sync.u_sync.stage_q[stage]);
      end
      clr_requested = {VIEW_W'(dut.u_cpl_clr.requested_q), VIEW_W'(dut.u_np_clr.requested_q)};
      clr_request_idx = {VIEW_W'(dut.u_cpl_clr.request_idx_q), VIEW_W'(dut.u_np_clr.request_idx_q)};
      clr_arrived = {VIEW_W'(dut.u_cpl_clr.arrived_q), VIEW_W'(dut.u_np_clr.arrived_q)};
      clr_install_idx = {VIEW_W'(dut.u_cpl_clr.install_idx_q), VIEW_W'(dut.u_np_clr.install_idx_q)};
      clr_cleared = {LANE_DEPTH'(dut.u_cpl_clr.cleared_q), LANE_DEPTH'(dut.u_np_clr.cleared_q)};
      clr_waiting = {LANE_DEPTH'(dut.u_cpl_clr.waiting_q), LANE_DEPTH'(dut.u_np_clr.waiting_q)};
      order_rdata = {dut.cpl_order_rdata, dut.np_order_rdata};
      clr_snap = '0;
      order_mem = '0;
      for (int slot = 0; slot < int'(NP_DEPTH); slot++) begin
        clr_snap[NP_LANE][slot] = dut.u_np_clr.snap_q[slot];
        order_mem[NP_LANE][slot] = dut.u_np_order_array.g_flops.g_slice[0].mem[slot];
      end
      for (int slot = 0; slot < int'(CPL_HDR_DEPTH); slot++) begin
        clr_snap[CPL_LANE][slot] = dut.u_cpl_clr.snap_q[slot];
        order_mem[CPL_LANE][slot] = dut.u_cpl_order_array.g_flops.g_slice[0].mem[slot];
      end
      rd_fetched = {VIEW_W'(dut.u_rd_cpl.fetched_q), VIEW_W'(dut.u_rd_np.fetched_q)};
      rd_fetch_idx = {VIEW_W'(dut.u_rd_cpl.fetch_idx_q), VIEW_W'(dut.u_rd_np.fetch_idx_q)};
      rd_retired = {VIEW_W'(dut.u_rd_cpl.retired_q), VIEW_W'(dut.u_rd_np.retired_q)};
      rd_head_idx = {VIEW_W'(dut.u_rd_cpl.head_idx_q), VIEW_W'(dut.u_rd_np.head_idx_q)};
    end

    // Ghost counts of both crossings, and the age of each order word
    logic [1:0][1:0][SERIAL_W-1:0] pub_seen_q;
    logic [1:0][SERIAL_W-1:0] req_count_q;
    logic [1:0][SERIAL_W-1:0] arrived;
    logic [1:0][SERIAL_W-1:0] fetch_q;
    logic [1:0][SERIAL_W-1:0] retired;
    logic [1:0][2:0][SERIAL_W-1:0] rel_seen_q;
    logic [1:0][GHOST_DEPTH-1:0][2:0] age_q;

    always_comb begin
      for (int lane = 0; lane < 2; lane++) begin
        arrived[lane] = req_count_q[lane] - SERIAL_W'(lane_install[lane]);
        retired[lane] = fetch_q[lane] - SERIAL_W'(lane_head[lane]);
      end
    end

    always_ff @(posedge wr_clk) begin
      if (wr_rst) begin
        pub_seen_q <= '0;
        req_count_q <= '0;
        fetch_q <= '0;
        rel_seen_q <= '0;
        age_q <= '0;
      end else begin
        for (int lane = 0; lane < 2; lane++) begin
          pub_seen_q[lane] <= {pub_seen_q[lane][0], lane_pub[lane]};
          req_count_q[lane] <= req_count_q[lane] + SERIAL_W'(dut.rd_run && lane_order_re[lane]);
          fetch_q[lane] <= fetch_q[lane] + SERIAL_W'(dut.rd_run && lane_hdr_re[lane]);
          rel_seen_q[lane] <= {rel_seen_q[lane][1:0], retired[lane]};
          for (int slot = 0; slot < int'(GHOST_DEPTH); slot++) begin
            if (lane_write[lane] && lane_written[lane][GHOST_W-1:0] == GHOST_W'(slot)) begin
              age_q[lane][slot] <= '0;
            end else if (age_q[lane][slot] != 3'd7) begin
              age_q[lane][slot] <= age_q[lane][slot] + 1'b1;
            end
          end
        end
      end
    end

    // Order word of a written entry against its ghost need and age
    function automatic logic word_ok(input int lane, input logic [2*SERIAL_W:0] word,
                                     input logic [SERIAL_W-1:0] serial);
      logic wait_bit;
      logic [SERIAL_W-1:0] anchor;
      logic [SERIAL_W-1:0] snap;
      logic [SERIAL_W-1:0] need;
      logic [2:0] age;
      logic ok;
      {wait_bit, anchor, snap} = word;
      age = age_q[lane][GHOST_W'(serial)];
      ok = (anchor - p_gone_q <= SERIAL_W'(P_HDR_DEPTH)) || (p_gone_q - anchor <= SERIAL_W'(age));
      ok = ok && (p_written_q - anchor <= SERIAL_W'(age));
      need = need_q[lane][GHOST_W'(serial)];
      ok = ok && (ghost_met(lane, serial) || met(need, anchor));
      if (wait_bit) begin
        ok = ok && met(snap, anchor) && (anchor - snap < SERIAL_W'(7));
        ok = ok && (ghost_met(lane, serial) || (anchor - need >= anchor - snap));
      end else begin
        ok = ok && ghost_met(lane, serial);
      end
      return ok;
    endfunction

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      if (CHECKS[2+lane]) begin : g_on
        localparam int unsigned DEPTH = (lane == NP_LANE) ? NP_DEPTH : CPL_HDR_DEPTH;
        localparam int unsigned IDX_W = $clog2(DEPTH);
        localparam int unsigned CW = IDX_W + 1;

        initial begin
          if (2 ** IDX_W != DEPTH) begin
            $error("bn_ord_fv: the non-posted and completion induction needs power-of-two queues");
          end
        end

        function automatic logic [CW-1:0] gray_lane(input logic [CW-1:0] value);
          return value ^ (value >> 1);
        endfunction

        logic [10:0][SERIAL_W-1:0] chain;
        int chain_sum;
        logic [SERIAL_W-1:0] serial;
        logic [IDX_W-1:0] slot_idx;

        assign chain = {
          rel_seen_q[lane][2],
          rel_seen_q[lane][1],
          rel_seen_q[lane][0],
          retired[lane],
          fetch_q[lane],
          arrived[lane],
          req_count_q[lane],
          pub_seen_q[lane][1],
          pub_seen_q[lane][0],
          lane_pub[lane],
          lane_written[lane]
        };

        always_comb begin
          chain_sum = 0;
          serial = '0;
          slot_idx = '0;
          if (started && both_ran_q) begin
            // Chain of counts, each at most a queue behind the next
            for (int link = 0; link < 10; link++) begin
              if (link != 3 && link != 5) assert (span(chain[link], chain[link+1]) <= SERIAL_W'(1));
            end
            for (int link = 0; link < 10; link++) begin
              chain_sum += int'(span(chain[link], chain[link+1]));
            end
            assert (chain_sum == int'(span(chain[0], chain[10])));
            assert (lane_written[lane] - rel_seen_q[lane][2] <= SERIAL_W'(DEPTH));
            assert (lane_written[lane] - lane_pub[lane] <= SERIAL_W'(1));
            assert (req_count_q[lane] - arrived[lane] <= SERIAL_W'(1));
            assert (fetch_q[lane] - retired[lane] <= SERIAL_W'(1));
            assert (lane_written[lane] - lane_out_count[lane] <= SERIAL_W'(DEPTH + 1));

            // Crossing counts
            assert (CW'(pub_count[lane]) == CW'(lane_pub[lane]));
            assert (pub_pending[lane] == '0);
            assert (CW'(pub_gray[lane]) == gray_lane(CW'(pub_count[lane])));
            assert (CW'(rel_count[lane]) == CW'(retired[lane]));
            assert (rel_pending[lane] == '0);
            assert (CW'(rel_gray[lane]) == gray_lane(CW'(rel_count[lane])));
            for (int stage = 0; stage < 2; stage++) begin
              assert (CW'(pub_stage[lane][stage]) == gray_lane(CW'(pub_seen_q[lane][stage])));
              assert (CW'(rel_stage[lane][stage]) == gray_lane(CW'(rel_seen_q[lane][stage])));
            end

            // Cleared flags
            assert (CW'(clr_requested[lane]) == CW'(req_count_q[lane]));
            assert (IDX_W'(clr_request_idx[lane]) == IDX_W'(req_count_q[lane]));
            assert (CW'(clr_arrived[lane]) == CW'(arrived[lane]));
            if (lane_install[lane]) begin
              assert (IDX_W'(clr_install_idx[lane]) == IDX_W'(arrived[lane]));
              assert (word_ok(lane, order_rdata[lane], arrived[lane]));
              assert (age_q[lane][GHOST_W'(arrived[lane])] <= 3'd5);
            end

            // Read half
            assert (CW'(rd_fetched[lane]) == CW'(fetch_q[lane]));
            assert (IDX_W'(rd_fetch_idx[lane]) == IDX_W'(fetch_q[lane]));
            assert (CW'(rd_retired[lane]) == CW'(retired[lane]));
            if (lane_head[lane]) begin
              assert (IDX_W'(rd_head_idx[lane]) == IDX_W'(retired[lane]));
            end

            // Ghost needs of the live entries
            for (int index = 0; index < int'(DEPTH) + 1; index++) begin
              serial = lane_out_count[lane] + SERIAL_W'(index);
              if (SERIAL_W'(index) < lane_written[lane] - lane_out_count[lane] &&
                  !ghost_met(lane, serial)) begin
                assert (met(need_q[lane][GHOST_W'(serial)], p_written_q));
                assert (need_q[lane][GHOST_W'(serial)] - p_gone_q <= SERIAL_W'(P_HDR_DEPTH));
              end
            end

            // Cleared flags of the entries in the arrays, oldest first
            for (int index = 0; index < int'(DEPTH); index++) begin
              serial = retired[lane] + SERIAL_W'(index);
              slot_idx = IDX_W'(serial);
              if (SERIAL_W'(index) < arrived[lane] - retired[lane]) begin
                assert (clr_cleared[lane][slot_idx] != clr_waiting[lane][slot_idx]);
                if (clr_cleared[lane][slot_idx]) begin
                  assert (ghost_met(lane, serial));
                end else begin
                  assert (!met(clr_snap[lane][slot_idx], p_gone_q));
                  assert (met(clr_snap[lane][slot_idx], p_written_q));
                  assert (ghost_met(lane, serial) ||
                          met(need_q[lane][GHOST_W'(serial)], clr_snap[lane][slot_idx]));
                end
              end
            end

            // Order words not yet read, with the age each stage allows
            for (int index = 0; index < int'(DEPTH); index++) begin
              serial = req_count_q[lane] + SERIAL_W'(index);
              if (SERIAL_W'(index) < lane_words[lane] - req_count_q[lane]) begin
                assert (word_ok(lane, order_mem[lane][IDX_W'(serial)], serial));
                if (serial - lane_pub[lane] < SERIAL_W'(8)) begin
                  assert (age_q[lane][GHOST_W'(serial)] == 3'd0);
                end else if (serial - pub_seen_q[lane][0] < SERIAL_W'(8)) begin
                  assert (age_q[lane][GHOST_W'(serial)] == 3'd1);
                end else if (serial - pub_seen_q[lane][1] < SERIAL_W'(8)) begin
                  assert (age_q[lane][GHOST_W'(serial)] == 3'd2);
                end else begin
                  assert (int'(age_q[lane][GHOST_W'(serial)]) + index <= 4);
                end
              end
            end
          end

          if (started && !both_ran_q) begin
            assert (lane_written[lane] == '0 && lane_out_count[lane] == '0);
            assert (pub_seen_q[lane] == '0 && req_count_q[lane] == '0);
            assert (fetch_q[lane] == '0 && rel_seen_q[lane] == '0);
            assert (!lane_install[lane] && !lane_head[lane]);
          end
        end
      end
    end

    if (CHECKS[2]) begin : g_np
      localparam int unsigned NP_IDX_W = $clog2(NP_DEPTH);
      localparam int unsigned NP_CW = $clog2(NP_DEPTH) + 1;
      localparam int unsigned NP_ENTRY_W = HDR_W + $bits(bn_meta_t) + 2;

      logic [SERIAL_W-1:0] np_retired;
      logic [SERIAL_W-1:0] np_slot_count;
      logic [2:0][SERIAL_W-1:0] np_slot_seen_q;
      logic [4:0][SERIAL_W-1:0] np_slot_chain;
      int np_slot_sum;
      logic [NP_ENTRY_W-1:0] np_entry;
      bn_meta_t np_entry_meta;
      logic [SERIAL_W-1:0] np_serial;
      bn_meta_t np_head_meta;
      logic [1:0] np_head_gen;

      function automatic logic [NP_CW-1:0] gray_np(input logic [NP_CW-1:0] value);
        return value ^ (value >> 1);
      endfunction

      assign np_retired = retired[NP_LANE];
      assign np_head_meta = dut.np_hdr_rdata[HDR_W+:$bits(bn_meta_t)];
      assign np_head_gen = dut.np_hdr_rdata[NP_ENTRY_W-1-:2];

      // Follow the freed slots as the release crossing and the write half see them. They
      // lag the retired count while refusals hold their slots.
      assign np_slot_count = both_ran_q ? np_freed_q - SERIAL_W'(dut.u_np_slot_rel.pending_q) : '0;
      assign np_slot_chain = {
        np_freed_q, np_slot_count, np_slot_seen_q[0], np_slot_seen_q[1], np_slot_seen_q[2]
      };

      always_ff @(posedge wr_clk) begin
        if (wr_rst) begin
          np_slot_seen_q <= '0;
        end else begin
          np_slot_seen_q <= {np_slot_seen_q[1:0], np_slot_count};
        end
      end

      always_comb begin
        np_entry = '0;
        np_entry_meta = '0;
        np_serial = '0;
        np_slot_sum = 0;
        if (started && both_ran_q) begin
          assert (np_admitted_q - np_headers_q <= SERIAL_W'(NP_DEPTH));
          assert (np_admitted_q - np_headers_q + np_written_q - rel_seen_q[NP_LANE][2] <=
                  SERIAL_W'(NP_DEPTH));
          assert (np_admitted_q - np_headers_q + np_written_q - np_slot_seen_q[2] <=
                  SERIAL_W'(NP_DEPTH));
          assert (np_retired == np_out_count_q + SERIAL_W'(dut.u_rd_np.out_valid_q));

          // Write half
          assert (dut.u_wr.np_open_q == NP_CW'(np_admitted_q - np_headers_q));
          assert (dut.u_wr.np_idx_q == NP_IDX_W'(np_written_q));
          assert (dut.u_wr.np_used_q ==
                  NP_CW'(np_admitted_q - np_headers_q + np_written_q - rel_seen_q[NP_LANE][2]));
          assert (dut.u_wr.np_rel_q == NP_CW'(rel_seen_q[NP_LANE][2]));
          assert (dut.u_wr.np_freed_q == NP_CW'(np_slot_seen_q[2]));
          assert (dut.u_wr.np_claim_q ==
                  NP_CW'(np_admitted_q - np_headers_q + np_written_q - np_slot_seen_q[2]));
          if (dut.u_wr.quiet_q == '0) begin
            assert (ing.np_free == 8'(NP_DEPTH) - 8'(dut.u_wr.np_claim_q));
          end else begin
            assert (ing.np_free == '0);
          end

          // Slot release crossing, each count at most a queue behind the next
          assert (refusals_q <= SERIAL_W'(NP_DEPTH));
          assert (np_freed_q == np_retired - refusals_q);
          for (int link = 0; link < 4; link++) begin
            assert (span(np_slot_chain[link+1], np_slot_chain[link]) <= SERIAL_W'(NP_DEPTH));
            assert (span(np_slot_chain[4], np_slot_chain[link]) <= SERIAL_W'(NP_DEPTH));
            np_slot_sum += int'(span(np_slot_chain[link+1], np_slot_chain[link]));
          end
          assert (np_slot_sum == int'(span(np_slot_chain[4], np_slot_chain[0])));
          for (int stage = 0; stage < 3; stage++) begin
            assert (rel_seen_q[NP_LANE][stage] - np_slot_seen_q[stage] <= SERIAL_W'(NP_DEPTH));
          end
          if (!REFUSE_HOLD) begin
            assert (np_slot_seen_q == rel_seen_q[NP_LANE] && dut.u_np_slot_rel.pending_q == '0);
            assert (refusals_q == '0);
          end
          assert (dut.u_np_slot_rel.count_q == NP_CW'(np_slot_count));
          assert (dut.u_np_slot_rel.gray_q == gray_np(dut.u_np_slot_rel.count_q));
          for (int stage = 0; stage < 2; stage++) begin
            assert (dut.u_np_slot_rel_sync.u_sync.stage_q[stage] ==
                    gray_np(NP_CW'(np_slot_seen_q[stage])));
          end

          // Read half
          assert (dut.u_rd_np.state_q != 2'd3);
          assert (dut.u_rd_np.held_q == NP_CW'(refusals_q));
          if (!REFUSE_HOLD) assert (!dut.u_rd_np.refuse_q);
          assert (dut.u_wr.np_early_q == '0 && dut.u_rd_np.out_gen_q == '0);
          if (LEVEL == 0) assert (dut.u_rd_np.discard_left_q == '0 && !dut.u_rd_np.requester_down_q);
          assert (dut.down_gen_q == '0 && dut.down_gray_q == '0);
          assert (dut.u_down_pub_sync.u_sync.stage_q[0] == '0);
          assert (dut.u_down_pub_sync.u_sync.stage_q[1] == '0);
          // Match the discard count and the output stage against the queued mark
          if (LEVEL != 0) begin
            if (!level_seen_q) assert (!level_q && dut.u_rd_np.discard_left_q == '0);
            assert (span(level_queued_q, np_retired) <= SERIAL_W'(NP_DEPTH) ||
                    span(np_retired, level_queued_q) <= SERIAL_W'(3));
            assert (dut.u_rd_np.discard_left_q ==
                    (met(level_queued_q, np_retired) ? '0 : NP_CW'(level_queued_q - np_retired)));
            if (level_seen_q && dut.u_rd_np.out_valid_q) begin
              assert (met(level_queued_q, np_out_count_q));
            end
          end
          if (lane_head[NP_LANE]) begin
            assert (np_head_gen == '0);
            assert (np_head_meta.reg_data[4*SERIAL_W-1:3*SERIAL_W] == np_retired);
            assert (np_head_meta.route == ROUTE_FWD || np_head_meta.route == ROUTE_INT);
          end
          if (dut.u_rd_np.state_q == NP_ALLOC) begin
            assert (!dut.u_rd_np.out_valid_q);
            assert (dut.u_np_clr.cleared_q[dut.u_rd_np.head_idx_q]);
          end
          if (np_out.valid) begin
            assert (np_out.meta.reg_data[4*SERIAL_W-1:3*SERIAL_W] == np_out_count_q);
            assert (ghost_met(NP_LANE, np_out_count_q));
          end

          // Entries in the array, oldest first
          for (int index = 0; index < int'(NP_DEPTH); index++) begin
            np_serial = np_retired + SERIAL_W'(index);
            if (SERIAL_W'(index) < np_written_q - np_retired) begin
              np_entry = dut.u_np_hdr_array.g_flops.g_slice[0].mem[NP_IDX_W'(np_serial)];
              np_entry_meta = np_entry[HDR_W+:$bits(bn_meta_t)];
              assert (np_entry[NP_ENTRY_W-1-:2] == '0);
              assert (np_entry_meta.reg_data[4*SERIAL_W-1:3*SERIAL_W] == np_serial);
              assert (np_entry_meta.route == ROUTE_FWD || np_entry_meta.route == ROUTE_INT);
            end
          end
        end

        // Keep the level marks and the level state in step with the written count
        if (started && LEVEL != 0) begin
          assert (level_q || level_cycles_q == '0);
          assert (dut.u_rd_np.requester_down_q == (level_q && rd_ran_q));
          if (both_ran_q) assert (rd_ran_q);
          assert (np_written_ago_q == {pub_seen_q[NP_LANE], lane_pub[NP_LANE]});
          assert (met(level_queued_q, level_mark_q) && level_mark_q - level_queued_q <= SERIAL_W'(3));
          assert (met(level_mark_q, np_written_q) &&
                  np_written_q - level_mark_q <= SERIAL_W'(NP_DEPTH + LEVEL_LAG + 1));
        end

        if (started && !both_ran_q) begin
          assert (np_admitted_q == '0 && np_headers_q == '0 && !np_out.valid);
          assert (!dut.u_wr.np_publish);
          assert (refusals_q == '0 && np_freed_q == '0 && np_slot_seen_q == '0);
          if (LEVEL != 0) assert (level_mark_q == '0 && level_queued_q == '0);
        end
      end
    end

    if (CHECKS[3]) begin : g_cpl
      localparam int unsigned CH_IDX_W = $clog2(CPL_HDR_DEPTH);
      localparam int unsigned CH_CW = $clog2(CPL_HDR_DEPTH) + 1;
      localparam int unsigned CPL_ENTRY_W = HDR_W + $bits(bn_meta_t) + BEAT_CNT_W + DW_CNT_W +
          DOWN_GEN_W;

      logic [SERIAL_W-1:0] cpl_retired;
      logic [SERIAL_W-1:0] cpl_pub;
      logic cpl_loading;
      logic cpl_done_ro_q;
      logic cpl_done_ido_q;
      logic cpl_done_req_q;
      logic [NUM_RIDS-1:0] cpl_match;
      logic [NUM_RIDS-1:0] cpl_done_match;

      assign cpl_retired = retired[CPL_LANE];
      assign cpl_pub = lane_pub[CPL_LANE];
      assign cpl_loading = dut.u_rd_cpl.beat_num_q != '0;

      always_comb begin
        for (int entry = 0; entry < int'(NUM_RIDS); entry++) begin
          cpl_match[entry] = rid_valid_q[entry] && rid_value_q[entry] == {1'b0, cpl_req_q};
          cpl_done_match[entry] = rid_valid_q[entry] && rid_value_q[entry] == {1'b0, cpl_done_req_q};
        end
      end

      // Attributes of the last completion written
      always_ff @(posedge wr_clk) begin
        if (wr_rst) begin
          cpl_done_ro_q <= 1'b0;
          cpl_done_ido_q <= 1'b0;
          cpl_done_req_q <= 1'b0;
        end else if (cpl_done) begin
          cpl_done_ro_q <= cpl_ro_q;
          cpl_done_ido_q <= cpl_ido_q;
          cpl_done_req_q <= cpl_req_q;
        end
      end

      logic [CPL_ENTRY_W-1:0] cpl_entry;
      bn_meta_t cpl_entry_meta;
      logic [SERIAL_W-1:0] cpl_serial;
      bn_meta_t cpl_head_meta;

      assign cpl_head_meta = dut.cpl_hdr_rdata[HDR_W+:$bits(bn_meta_t)];

      always_comb begin
        cpl_entry = '0;
        cpl_entry_meta = '0;
        cpl_serial = '0;
        // The link-down counts are tied to zero, so every stamp is zero
        if (started) begin
          assert (dut.cpl_gen_q == '0 && dut.cpl_stamp_q == '0 && dut.u_wr_cpl.stamp_q == '0);
        end
        if (started && both_ran_q) begin
          assert (cpl_out_count_q == cpl_retired + SERIAL_W'(cpl_loading) -
                  SERIAL_W'(cpl_out.valid && cpl_out.sop));

          // Completion source and write half
          assert (cpl_beat_q < BEAT_CNT_W'(MAX_BEATS));
          if (!cpl_long_q) assert (cpl_beat_q == '0);
          if (cpl_long_q) assert (cpl_data_q);
          assert (dut.u_wr_cpl.owner_q == (cpl_valid_q && cpl_beat_q != '0 ? 2'd1 : 2'd0));
          assert (!dut.u_wr_cpl.last_regs_q);
          if (cpl_valid_q && cpl_beat_q != '0) begin
            assert (cpl_written_q - rel_seen_q[CPL_LANE][2] < SERIAL_W'(CPL_HDR_DEPTH));
            assert (dut.u_wr_cpl.hdr_q == cpl_npt.hdr);
            assert (dut.u_wr_cpl.meta_q.reg_data[3*SERIAL_W-1:2*SERIAL_W] == cpl_written_q);
            assert (dut.u_wr_cpl.match_q == cpl_match);
          end
          assert (dut.u_wr_cpl.hdr_idx_q == CH_IDX_W'(cpl_written_q));
          assert (dut.u_wr_cpl.hdr_used_q == CH_CW'(cpl_written_q - rel_seen_q[CPL_LANE][2]));
          assert (dut.u_wr_cpl.hdr_rel_q == CH_CW'(rel_seen_q[CPL_LANE][2]));
          if (dut.u_wr_cpl.room_q) begin
            assert (cpl_written_q - rel_seen_q[CPL_LANE][2] < SERIAL_W'(CPL_HDR_DEPTH));
          end
          if (dut.u_wr_cpl.pub_q) begin
            assert (dut.u_wr_cpl.pub_idx_q == CH_IDX_W'(cpl_pub));
            assert (dut.u_wr_cpl.pub_ro_q == cpl_done_ro_q);
            assert (dut.u_wr_cpl.pub_ido_q == cpl_done_ido_q);
            assert (dut.u_wr_cpl.pub_match_q == cpl_done_match);
            assert (age_q[CPL_LANE][GHOST_W'(cpl_pub)] == 3'd0);
            assert (word_ok(CPL_LANE, dut.cpl_order_wdata, cpl_pub));
          end

          // Read half and output stage
          assert (dut.u_rd_cpl.in_tlp_q == cpl_loading);
          if (cpl_loading) begin
            assert (dut.u_rd_cpl.head_valid_q);
            assert (dut.u_rd_cpl.beat_num_q < dut.u_rd_cpl.head_out_beats);
            assert (ghost_met(CPL_LANE, cpl_retired));
          end
          if (dut.u_rd_cpl.head_valid_q) begin
            assert (cpl_head_meta.reg_data[3*SERIAL_W-1:2*SERIAL_W] == cpl_retired);
            assert (dut.u_rd_cpl.head_gen == '0);
          end
          if (cpl_out.valid) begin
            assert (cpl_out.meta.reg_data[3*SERIAL_W-1:2*SERIAL_W] ==
                    cpl_out_count_q - SERIAL_W'(!cpl_out.sop));
            if (cpl_out.sop) assert (ghost_met(CPL_LANE, cpl_out_count_q));
            if (cpl_loading) begin
              assert (cpl_out.sop == (dut.u_rd_cpl.beat_num_q == BEAT_CNT_W'(1)));
              assert (!cpl_out.eop);
            end else begin
              assert (cpl_out.eop);
            end
          end

          // Entries in the array, oldest first
          for (int index = 0; index < int'(CPL_HDR_DEPTH); index++) begin
            cpl_serial = cpl_retired + SERIAL_W'(index);
            if (SERIAL_W'(index) < cpl_written_q - cpl_retired) begin
              cpl_entry = dut.u_cpl_hdr_array.g_flops.g_slice[0].mem[CH_IDX_W'(cpl_serial)];
              cpl_entry_meta = cpl_entry[HDR_W+:$bits(bn_meta_t)];
              assert (cpl_entry_meta.reg_data[3*SERIAL_W-1:2*SERIAL_W] == cpl_serial);
              assert (cpl_entry[CPL_ENTRY_W-1-:DOWN_GEN_W] == '0);
            end
          end
        end

        if (started && !both_ran_q) begin
          assert (!cpl_out.valid && !cpl_valid_q && cpl_beat_q == '0);
          assert (!cpl_loading && !dut.u_rd_cpl.in_tlp_q && !dut.u_wr_cpl.pub_q);
          assert (dut.u_wr_cpl.owner_q == 2'd0 && dut.u_wr_cpl.hdr_idx_q == '0);
          assert (dut.u_wr_cpl.hdr_used_q == '0 && dut.u_wr_cpl.hdr_rel_q == '0);
        end
      end
    end
  end

  `include "bn_ord_busy.svh"

  // Traffic: every queue full, every pointer, crossing count and the posted
  // sequence number wrapped, and TLPs of every class gone
  if (COVER != 0) begin : g_cover
    localparam int unsigned RD_WRAPS = 13;
    localparam int unsigned WR_WRAPS = 9;

    logic p_full_q;
    logic np_full_q;
    logic cpl_full_q;
    logic p_data_full_q;
    logic cpl_data_full_q;
    logic running;
    logic [RD_WRAPS-1:0][7:0] rd_value;
    logic [RD_WRAPS-1:0][7:0] rd_prev_q;
    logic [RD_WRAPS-1:0] rd_wrapped_q;
    logic [WR_WRAPS-1:0][7:0] wr_value;
    logic [WR_WRAPS-1:0][7:0] wr_prev_q;
    logic [WR_WRAPS-1:0] wr_wrapped_q;
    logic [2:0][1:0] left_q;

    assign running = !wr_rst && !rd_rst && dut.wr_run && dut.rd_run;

    always_ff @(posedge wr_clk) begin
      if (wr_rst) begin
        p_full_q <= 1'b0;
        np_full_q <= 1'b0;
        cpl_full_q <= 1'b0;
        p_data_full_q <= 1'b0;
        cpl_data_full_q <= 1'b0;
      end else begin
        if (int'(dut.u_wr.p_hdr_used_q) == int'(P_HDR_DEPTH)) p_full_q <= 1'b1;
        if (int'(dut.u_wr.np_used_q) == int'(NP_DEPTH)) np_full_q <= 1'b1;
        if (int'(dut.u_wr_cpl.hdr_used_q) == int'(CPL_HDR_DEPTH)) cpl_full_q <= 1'b1;
        if (int'(dut.u_wr.p_beat_used_q) == int'(P_DATA_BEATS)) p_data_full_q <= 1'b1;
        if (int'(dut.u_wr_cpl.beat_used_q) == int'(CPL_DATA_BEATS)) cpl_data_full_q <= 1'b1;
      end
    end

    // Read pointers 0 to 4, data read pointers 5 and 6, counts 7 to 12
    assign rd_value = {
      8'(dut.u_sent.count_q),
      8'(dut.u_cpl_beat_rel.count_q),
      8'(dut.u_cpl_hdr_rel.count_q),
      8'(dut.u_np_rel.count_q),
      8'(dut.u_p_beat_rel.count_q),
      8'(dut.u_p_hdr_rel.count_q),
      8'(dut.u_rd_cpl.data_idx_q),
      8'(dut.u_rd_p.data_idx_q),
      8'(dut.u_rd_cpl.fetch_idx_q),
      8'(dut.u_cpl_clr.request_idx_q),
      8'(dut.u_rd_np.fetch_idx_q),
      8'(dut.u_np_clr.request_idx_q),
      8'(dut.u_rd_p.hdr_idx_q)
    };

    // Write pointers 0 to 2, data write pointers 3 and 4, counts 5 to 7, and
    // the posted sequence number 8
    assign wr_value = {
      8'(dut.u_ido.p_count_q),
      8'(dut.u_cpl_pub.count_q),
      8'(dut.u_np_pub.count_q),
      8'(dut.u_p_pub.count_q),
      8'(dut.u_wr_cpl.data_idx_q),
      8'(dut.u_wr.data_idx_q),
      8'(dut.u_wr_cpl.hdr_idx_q),
      8'(dut.u_wr.np_idx_q),
      8'(dut.u_wr.hdr_idx_q)
    };

    // Each of these only counts up, so a smaller value means it wrapped
    always_ff @(posedge rd_clk) begin
      rd_prev_q <= rd_value;
      if (!running) begin
        rd_wrapped_q <= '0;
        left_q <= '0;
      end else begin
        for (int index = 0; index < int'(RD_WRAPS); index++) begin
          if (rd_value[index] < rd_prev_q[index]) rd_wrapped_q[index] <= 1'b1;
        end
        if (p_out_take && left_q[0] != 2'd3) left_q[0] <= left_q[0] + 1'b1;
        if (np_out_take && left_q[1] != 2'd3) left_q[1] <= left_q[1] + 1'b1;
        if (cpl_out_take && left_q[2] != 2'd3) left_q[2] <= left_q[2] + 1'b1;
      end
    end

    always_ff @(posedge wr_clk) begin
      wr_prev_q <= wr_value;
      if (!running) begin
        wr_wrapped_q <= '0;
      end else begin
        for (int index = 0; index < int'(WR_WRAPS); index++) begin
          if (wr_value[index] < wr_prev_q[index]) wr_wrapped_q[index] <= 1'b1;
        end
      end
    end

    always_ff @(posedge rd_clk) begin
      if (!rd_rst) begin
        cover (p_full_q && np_full_q && cpl_full_q);
        cover (p_data_full_q && cpl_data_full_q);
        cover (&rd_wrapped_q[4:0]);
        if (COVER > 1) begin
          cover (&wr_wrapped_q[2:0]);
          cover (&rd_wrapped_q[6:5] && &wr_wrapped_q[4:3]);
          cover (&rd_wrapped_q[12:7] && &wr_wrapped_q[7:5]);
          cover (wr_wrapped_q[8]);
          cover (left_q == {3{2'd3}});
        end
      end
    end
  end

endmodule

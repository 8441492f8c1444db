// Ingress receive port checker

module bn_rx_chk
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    localparam int unsigned BEAT_CNT_W = $clog2(MAX_PAYLOAD_BYTES * 8 / DATA_W + 1)
) (
    input logic clk,
    input logic rst,
    input logic p_valid,
    input logic p_ready,
    input logic np_valid,
    input logic np_ready,
    input logic cpl_valid,
    input logic cpl_ready,
    input logic sop,
    input logic eop,
    input logic [7:0] p_hdr_free,
    input logic [7:0] p_beat_free,
    input logic [7:0] np_free,
    input logic peer_held,
    input logic p_admit,
    input logic [BEAT_CNT_W-1:0] p_admit_beats,
    input logic np_admit,
    input logic beat_valid,
    input logic beat_sop,
    input logic beat_eop,
    input logic gen_avail,
    input logic gen_take,
    input logic cpl_out_valid,
    input logic cpl_out_ready,
    input logic hdr_valid,
    input bn_meta_t hdr_meta,
    input logic [BEAT_CNT_W-1:0] mps_beats,
    input logic hold,
    input logic ing_req
);

  localparam int unsigned HDR_BOUND = 3;

  // Track the open TLP at the port
  logic p_take;
  logic np_take;
  logic cpl_take;
  logic take;
  bn_class_e take_cls;
  logic open_q;
  bn_class_e open_cls_q;

  assign p_take = p_valid && p_ready;
  assign np_take = np_valid && np_ready;
  assign cpl_take = cpl_valid && cpl_ready;
  assign take = p_take || np_take || cpl_take;
  assign take_cls = p_take ? CLS_P : (np_take ? CLS_NP : CLS_CPL);

  always_ff @(posedge clk) begin
    if (rst) begin
      open_q <= 1'b0;
      open_cls_q <= CLS_P;
    end else if (take && (open_q || sop)) begin
      open_q <= !eop;
      open_cls_q <= take_cls;
    end
  end

  // Reset and port rules
  a_ready_low_in_reset :
  assert property (@(posedge clk) rst |-> !(p_ready || np_ready || cpl_ready));

  a_nothing_out_in_reset :
  assert property (@(posedge clk) rst |-> !(p_admit || np_admit || gen_take || beat_valid));

  a_one_valid :
  assert property (@(posedge clk) disable iff (rst) $onehot0({p_valid, np_valid, cpl_valid}));

  a_tlp_stays_on_channel :
  assert property (@(posedge clk) disable iff (rst)
      open_q |-> (open_cls_q == CLS_P || !p_valid) && (open_cls_q == CLS_NP || !np_valid) &&
                 (open_cls_q == CLS_CPL || !cpl_valid));

  a_ready_kept_to_last_beat :
  assert property (@(posedge clk) disable iff (rst)
      open_q |-> (open_cls_q != CLS_P || p_ready) && (open_cls_q != CLS_NP || np_ready) &&
                 (open_cls_q != CLS_CPL || (cpl_ready == cpl_out_ready)));

  a_hold_blocks_new_tlp :
  assert property (@(posedge clk) disable iff (rst)
      hold && !open_q |-> !(p_ready || np_ready || cpl_ready));

  // Admission only with space
  a_p_admit_space :
  assert property (@(posedge clk) disable iff (rst)
      p_admit |-> !peer_held && (p_hdr_free != '0) && (p_beat_free >= 8'(mps_beats)) &&
                  (p_admit_beats <= mps_beats));

  a_np_admit_space :
  assert property (@(posedge clk) disable iff (rst)
      np_admit |-> !peer_held && (np_free != '0) && gen_take);

  a_gen_take_avail :
  assert property (@(posedge clk) disable iff (rst) gen_take |-> gen_avail);

  a_admit_at_first_beat :
  assert property (@(posedge clk) disable iff (rst)
      (p_admit || np_admit || gen_take) |-> !open_q && sop);

  logic cpl_ready_q;
  logic rst_q;

  always_ff @(posedge clk) begin
    cpl_ready_q <= cpl_out_ready;
    rst_q <= rst;
  end

  a_cpl_beat_was_ready :
  assert property (@(posedge clk) disable iff (rst) cpl_out_valid |-> cpl_ready_q && !rst_q);

  // Posted payload beats exactly fill each reservation
  int unsigned resv_queue[$];
  int unsigned resv_left;

  always_ff @(posedge clk) begin
    if (rst) begin
      resv_queue.delete();
      resv_left <= 0;
    end else begin
      if (p_admit && p_admit_beats != '0) begin
        resv_queue.push_back(int'(p_admit_beats));
      end
      if (beat_valid) begin
        if (resv_left == 0) begin
          a_beat_has_reservation : assert (resv_queue.size() != 0);
          a_beat_sop_first : assert (beat_sop);
          if (resv_queue.size() != 0) begin
            a_beat_eop_last_new : assert (beat_eop == (resv_queue[0] == 1));
            resv_left <= resv_queue[0] - 1;
            resv_queue.pop_front();
          end
        end else begin
          a_beat_sop_inner : assert (!beat_sop);
          a_beat_eop_last : assert (beat_eop == (resv_left == 1));
          resv_left <= resv_left - 1;
        end
      end
    end
  end

  // One header per admitted posted or non-posted TLP, in order. A TLP that met the
  // crossing held at any cycle from its first beat on carries the no-reservation mark.
  bn_class_e   started_queue[$];
  bit          held_queue   [$];
  int unsigned finished;
  int unsigned wait_cycles;

  always_ff @(posedge clk) begin
    if (rst) begin
      started_queue.delete();
      held_queue.delete();
      finished <= 0;
      wait_cycles <= 0;
    end else begin
      if (started_queue.size() != 0) begin
        a_stages_request : assert (ing_req);
      end
      if (hdr_valid && hdr_meta.cls != CLS_CPL) begin
        a_header_was_admitted : assert (started_queue.size() != 0);
        a_header_after_last_beat : assert (finished != 0);
        if (started_queue.size() != 0) begin
          a_header_class_in_order : assert (hdr_meta.cls == started_queue[0]);
          a_header_marked_if_held : assert (hdr_meta.no_resv == held_queue[0]);
          started_queue.pop_front();
          held_queue.pop_front();
        end
      end
      if (take && !open_q && sop && take_cls != CLS_CPL) begin
        started_queue.push_back(take_cls);
        held_queue.push_back(1'b0);
      end
      if (peer_held) begin
        foreach (held_queue[index]) held_queue[index] = 1'b1;
      end
      if (take && eop && (open_q || sop) && take_cls != CLS_CPL) begin
        finished <= finished + 1 - ((hdr_valid && hdr_meta.cls != CLS_CPL) ? 1 : 0);
      end else if (hdr_valid && hdr_meta.cls != CLS_CPL && finished != 0) begin
        finished <= finished - 1;
      end
      wait_cycles <= (finished != 0 && !(hdr_valid && hdr_meta.cls != CLS_CPL)) ?
          wait_cycles + 1 : 0;
      a_header_within_bound : assert (wait_cycles <= HDR_BOUND);
    end
  end

  // Routes legal for the class
  a_route_legal :
  assert property (@(posedge clk) disable iff (rst)
      hdr_valid |->
      (hdr_meta.cls == CLS_CPL ? (hdr_meta.route == ROUTE_DROP && hdr_meta.err_valid) :
       hdr_meta.cls == CLS_P ? (hdr_meta.route != ROUTE_GEN_UR) :
       (hdr_meta.cls == CLS_NP)));

  a_route_err_consistent :
  assert property (@(posedge clk) disable iff (rst)
      hdr_valid && (hdr_meta.route == ROUTE_DROP || hdr_meta.route == ROUTE_GEN_UR) |->
      hdr_meta.err_valid);

endmodule

bind bn_rx bn_rx_chk #(
    .DATA_W(DATA_W)
) u_rx_chk (
    .clk          (clk),
    .rst          (rst),
    .p_valid      (rx.p_valid),
    .p_ready      (rx.p_ready),
    .np_valid     (rx.np_valid),
    .np_ready     (rx.np_ready),
    .cpl_valid    (rx.cpl_valid),
    .cpl_ready    (rx.cpl_ready),
    .sop          (rx.sop),
    .eop          (rx.eop),
    .p_hdr_free   (ing.p_hdr_free),
    .p_beat_free  (ing.p_beat_free),
    .np_free      (ing.np_free),
    .peer_held    (ing.peer_held),
    .p_admit      (ing.p_admit),
    .p_admit_beats(ing.p_admit_beats),
    .np_admit     (ing.np_admit),
    .beat_valid   (ing.beat_valid),
    .beat_sop     (ing.beat_sop),
    .beat_eop     (ing.beat_eop),
    .gen_avail    (gen_slot.avail),
    .gen_take     (gen_slot.take),
    .cpl_out_valid(cpl_out.valid),
    .cpl_out_ready(cpl_out.ready),
    .hdr_valid    (hdr_out.valid),
    .hdr_meta     (hdr_out.meta),
    .mps_beats    (mps_beats_q),
    .hold         (hold_q),
    .ing_req      (ing_req)
);

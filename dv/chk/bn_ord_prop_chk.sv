// Ordering properties of bn_ord for simulation

module bn_ord_prop_chk
  import bn_pkg::*;
#(
    parameter int unsigned P_WAIT_BOUND = 3,
    parameter int unsigned DRAIN_BOUND  = 256,
    parameter int unsigned HOLD_BOUND   = 16
) (
    // Write half
    input logic                  wr_clk,
    input logic                  wr_rst,
    input logic                  wr_run,
    input logic                  hdr_valid,
    input logic      [HDR_W-1:0] hdr,
    input bn_class_e             cls,
    input bn_route_e             route,
    input logic                  no_resv,
    input logic                  cpl_take,
    input logic      [HDR_W-1:0] cpl_hdr_in,
    input logic                  p_publish,
    input logic                  np_publish,
    input logic                  cpl_publish,

    // Read half
    input logic             rd_clk,
    input logic             rd_rst,
    input logic             rd_run,
    input logic             rd_contain,
    input logic             rd_drop,
    input logic             p_sent,
    input logic             p_valid,
    input logic             p_ready,
    input logic             p_sop,
    input logic [HDR_W-1:0] p_hdr,
    input logic             p_wait,
    input logic             p_drop_head,
    input logic             p_moved,
    input logic             np_retire,
    input logic             np_load,
    input logic [HDR_W-1:0] np_head_hdr,
    input logic             cpl_ready,
    input logic             cpl_skip,
    input logic             cpl_leave,
    input logic [HDR_W-1:0] cpl_head_hdr,
    input logic             np_valid,
    input logic             np_ready,
    input logic             alloc_valid,
    input logic             alloc_ready,
    input logic             p_unsent,
    input logic             wr_stopped,
    input logic             p_done,
    input logic             p_idle,
    input logic             np_out_held,
    input logic             np_slot_wait,
    input logic             cpl_retire,
    input logic             cpl_idle
);

  // Every check restarts from empty queues after a reset or a held reset
  logic active;
  assign active = !wr_rst && !rd_rst && wr_run && rd_run;

  // Posted headers in write order, and the P count each NP or Cpl must see sent
  logic [HDR_W-1:0] p_expect[$];
  logic [HDR_W-1:0] np_expect[$];
  logic [HDR_W-1:0] cpl_expect[$];
  int unsigned np_need[$];
  int unsigned cpl_need[$];
  int unsigned last_p_of[bit [15:0]];
  int unsigned p_written;
  int unsigned p_started;
  int unsigned p_gone;
  logic p_take;
  logic real_p;
  logic real_np;

  // A marked header has no reservation and is never queued
  assign real_p = hdr_valid && !no_resv && cls == CLS_P && (route == ROUTE_FWD || route == ROUTE_INT);
  assign real_np = hdr_valid && !no_resv && cls == CLS_NP &&
      (route == ROUTE_FWD || route == ROUTE_INT);

  // Record writes
  always @(posedge wr_clk) begin
    if (!active) begin
      p_expect.delete();
      np_expect.delete();
      cpl_expect.delete();
      np_need.delete();
      cpl_need.delete();
      last_p_of.delete();
      p_written <= 0;
    end else begin
      if (real_np) np_expect.push_back(hdr);
      if (cpl_take) cpl_expect.push_back(cpl_hdr_in);
      if (real_np) begin
        if (hdr_ido(hdr)) begin
          np_need.push_back(last_p_of.exists(hdr_req_id(hdr)) ? last_p_of[hdr_req_id(hdr)] : 0);
        end else begin
          np_need.push_back(p_written);
        end
      end
      if (cpl_take) begin
        if (hdr_ro(cpl_hdr_in)) begin
          cpl_need.push_back(0);
        end else if (hdr_ido(cpl_hdr_in)) begin
          cpl_need.push_back(last_p_of.exists(cpl_completer_id(cpl_hdr_in)
                             ) ? last_p_of[cpl_completer_id(cpl_hdr_in)] : 0);
        end else begin
          cpl_need.push_back(p_written);
        end
      end
      if (real_p) begin
        p_expect.push_back(hdr);
        // Update the map at once, it is read only by later headers
        /* verilator lint_off BLKSEQ */
        last_p_of[hdr_req_id(hdr)] = p_written + 1;
        /* verilator lint_on BLKSEQ */
        p_written <= p_written + 1;
      end
    end
  end

  // Count posted writes handed on or dropped, and those sent or dropped, in order
  always @(posedge rd_clk) begin
    if (!active) begin
      p_started <= 0;
      p_gone <= 0;
    end else begin
      p_started <= p_started + 32'(p_take) + 32'(rd_drop);
      p_gone <= p_gone + 32'(p_sent) + 32'(rd_drop);
    end
  end

  logic [HDR_W-1:0] p_head;
  logic [HDR_W-1:0] np_head;
  logic [HDR_W-1:0] cpl_head;
  int unsigned np_head_need;
  int unsigned cpl_head_need;
  logic p_known;
  logic np_known;
  logic cpl_known;

  assign p_take = p_valid && p_ready && p_sop;

  always_comb begin
    p_known = p_expect.size() != 0;
    np_known = np_need.size() != 0;
    cpl_known = cpl_need.size() != 0;
    p_head = p_known ? p_expect[0] : '0;
    np_head = np_known ? np_expect[0] : '0;
    cpl_head = cpl_known ? cpl_expect[0] : '0;
    np_head_need = np_known ? np_need[0] : 0;
    cpl_head_need = cpl_known ? cpl_need[0] : 0;
  end

  always @(posedge rd_clk) begin
    if (active) begin
      if (p_take || rd_drop) void'(p_expect.pop_front());
      if (np_retire) begin
        void'(np_need.pop_front());
        void'(np_expect.pop_front());
      end
      if (cpl_leave || cpl_skip) begin
        void'(cpl_need.pop_front());
        void'(cpl_expect.pop_front());
      end
    end
  end

  // Posted writes leave once each and in write order
  a_p_in_order :
  assert property (@(posedge rd_clk) disable iff (!active) p_take |-> p_known && p_hdr == p_head);

  a_drop_known :
  assert property (@(posedge rd_clk) disable iff (!active) rd_drop |-> p_known);

  // Non-posted requests and completions leave once each and in write order
  a_np_in_order :
  assert property (@(posedge rd_clk) disable iff (!active)
      np_retire |-> np_known && np_head_hdr == np_head);

  // A completion leaves its queue when its first beat moves to the output
  // stage or when it is skipped, and a later one can be skipped while an
  // earlier one still waits in the output stage
  a_cpl_in_order :
  assert property (@(posedge rd_clk) disable iff (!active)
      cpl_leave || cpl_skip |-> cpl_known && cpl_head_hdr == cpl_head);

  // An NP passes no earlier P unless IDO allows it
  a_np_after_p :
  assert property (@(posedge rd_clk) disable iff (!active)
      np_retire && np_load |-> np_known && p_gone >= np_head_need);

  // A Cpl passes no earlier P unless RO or IDO allows it
  a_cpl_after_p :
  assert property (@(posedge rd_clk) disable iff (!active)
      cpl_leave |-> cpl_known && p_gone >= cpl_head_need);

  // A visible P with credits and a free output moves on whatever NP and Cpl do.
  // A P to be dropped at the head needs neither, and waits only until every
  // earlier P has been sent or dropped, because a drop counts as sent.
  int unsigned p_wait_cycles;
  logic p_stalled;

  assign p_stalled = p_drop_head ? !rd_contain && !p_valid && p_started == p_gone : p_wait;

  always @(posedge rd_clk) begin
    if (!active || !p_stalled || p_moved) begin
      p_wait_cycles <= 0;
    end else begin
      p_wait_cycles <= p_wait_cycles + 1;
    end
  end

  a_p_never_waits :
  assert property (@(posedge rd_clk) disable iff (!active) p_wait_cycles <= P_WAIT_BOUND);

  // Local containment ends within its bound of the link going down, counted in
  // read clock cycles. The bound covers the TLPs held whole in the queues when
  // it starts, so a TLP whose last beat arrives later is left out. Cycles in
  // which an internal read queued at the start waits at the head for a
  // response slot of the register file are not counted, because that slot is
  // freed only as an earlier answer enters the completion queue of the other
  // side.
  int unsigned p_published;
  int unsigned np_published;
  int unsigned cpl_published;
  int unsigned p_left;
  int unsigned np_left;
  int unsigned cpl_left;

  always @(posedge wr_clk) begin
    if (!active) begin
      p_published   <= 0;
      np_published  <= 0;
      cpl_published <= 0;
    end else begin
      p_published   <= p_published + 32'(p_publish);
      np_published  <= np_published + 32'(np_publish);
      cpl_published <= cpl_published + 32'(cpl_publish);
    end
  end

  always @(posedge rd_clk) begin
    if (!active) begin
      p_left   <= 0;
      np_left  <= 0;
      cpl_left <= 0;
    end else begin
      p_left   <= p_left + 32'(p_done);
      np_left  <= np_left + 32'(np_retire);
      cpl_left <= cpl_left + 32'(cpl_retire);
    end
  end

  // Take the published counts at the start, and mark each lane clear once
  // every TLP counted there has left its queue and its output stage
  logic contained_q;
  int unsigned p_target;
  int unsigned np_target;
  int unsigned cpl_target;
  int unsigned drain_cycles;
  logic p_clear;
  logic np_clear;
  logic cpl_clear;
  logic p_clear_now;
  logic np_clear_now;
  logic cpl_clear_now;
  logic slot_wait;

  assign p_clear_now = contained_q && p_left >= p_target && p_idle;
  assign np_clear_now = contained_q && np_left >= np_target && !np_out_held;
  assign cpl_clear_now = contained_q && cpl_left >= cpl_target && cpl_idle;
  assign slot_wait = contained_q && np_slot_wait && np_left < np_target;

  always @(posedge rd_clk) begin
    if (!active || !rd_contain) begin
      contained_q <= 1'b0;
      drain_cycles <= 0;
      p_clear <= 1'b0;
      np_clear <= 1'b0;
      cpl_clear <= 1'b0;
    end else begin
      if (!contained_q) begin
        contained_q <= 1'b1;
        p_target <= p_published;
        np_target <= np_published;
        cpl_target <= cpl_published;
      end
      if (p_clear_now) p_clear <= 1'b1;
      if (np_clear_now) np_clear <= 1'b1;
      if (cpl_clear_now) cpl_clear <= 1'b1;
      if (!slot_wait && drain_cycles < DRAIN_BOUND + 1) drain_cycles <= drain_cycles + 1;
    end
  end

  a_drain_bound :
  assert property (@(posedge rd_clk) disable iff (!active)
      drain_cycles == DRAIN_BOUND && !slot_wait |->
      (p_clear || p_clear_now) && (np_clear || np_clear_now) && (cpl_clear || cpl_clear_now))
  else
    $error(
        "drain bound: queued at the start and not yet gone P %0d NP %0d Cpl %0d",
        p_clear || p_clear_now ? 0 : p_target - p_left,
        np_clear || np_clear_now ? 0 : np_target - np_left,
        cpl_clear || cpl_clear_now ? 0 : cpl_target - cpl_left
    );

  // The held reset handshake ends within HOLD_BOUND cycles of each clock after
  // the later of the reset release and the read half's stop at a TLP boundary
  logic handshake;
  logic rd_stopped_q;
  logic hold_counting;
  int unsigned hold_wr_cycles;
  int unsigned hold_rd_cycles;

  assign handshake = wr_rst || rd_rst || !wr_run || !rd_run;
  assign hold_counting = handshake && !wr_rst && !rd_rst && (rd_stopped_q || !rd_run);

  always @(posedge rd_clk) begin
    if (!handshake || (rd_run && wr_stopped)) begin
      rd_stopped_q <= 1'b0;
    end else if (!rd_run) begin
      rd_stopped_q <= 1'b1;
    end
  end

  // Restart both counts at any reset, even one that comes while a clock is stopped,
  // so a count left over from a handshake cut short by the stop is not carried on
  always @(posedge wr_clk or posedge wr_rst or posedge rd_rst) begin
    if (!hold_counting) begin
      hold_wr_cycles <= 0;
    end else if (hold_wr_cycles <= HOLD_BOUND) begin
      hold_wr_cycles <= hold_wr_cycles + 1;
    end
  end

  always @(posedge rd_clk or posedge wr_rst or posedge rd_rst) begin
    if (!hold_counting) begin
      hold_rd_cycles <= 0;
    end else if (hold_rd_cycles <= HOLD_BOUND) begin
      hold_rd_cycles <= hold_rd_cycles + 1;
    end
  end

  a_hold_bound :
  assert property (@(posedge rd_clk)
      !(hold_wr_cycles > HOLD_BOUND && hold_rd_cycles > HOLD_BOUND));

  // After a reset request the read half stops within HOLD_BOUND of its cycles
  // in which every output it has started is taken
  int unsigned stop_cycles;
  logic rd_fair;

  assign rd_fair = p_ready && cpl_ready && (np_ready || !np_valid) &&
      (alloc_ready || !alloc_valid) && (p_sent || !p_unsent);

  always @(posedge rd_clk) begin
    if (!handshake || rd_stopped_q || !rd_run) begin
      stop_cycles <= 0;
    end else if (rd_fair && stop_cycles <= HOLD_BOUND) begin
      stop_cycles <= stop_cycles + 1;
    end
  end

  a_hold_stop :
  assert property (@(posedge rd_clk) stop_cycles <= HOLD_BOUND);

endmodule

bind bn_ord bn_ord_prop_chk #(
    .DRAIN_BOUND(P_DATA_BEATS + P_HDR_DEPTH + CPL_DATA_BEATS + CPL_HDR_DEPTH + NP_DEPTH + 16)
) u_prop_chk (
    .wr_clk(wr_clk),
    .wr_rst(wr_rst),
    .wr_run(wr_run),
    .hdr_valid(hdr_in.valid),
    .hdr(hdr_in.hdr),
    .cls(hdr_in.meta.cls),
    .route(hdr_in.meta.route),
    .no_resv(hdr_in.meta.no_resv),
    .cpl_take(u_wr_cpl.take && u_wr_cpl.keep && u_wr_cpl.in_sop),
    .cpl_hdr_in(u_wr_cpl.in_hdr),
    .p_publish(p_publish),
    .np_publish(np_publish),
    .cpl_publish(cpl_publish),
    .rd_clk(rd_clk),
    .rd_rst(rd_rst),
    .rd_run(rd_run),
    .rd_contain(rd_contain),
    .rd_drop(rd_drop),
    .p_sent(egr.p_sent),
    .p_valid(p_out.valid),
    .p_ready(p_out.ready),
    .p_sop(p_out.sop),
    .p_hdr(p_out.hdr),
    .p_wait      (!rd_contain && p_out.ready && (u_rd_p.head_valid_q ?
                  (!u_rd_p.first || (u_rd_p.credit_ok && !u_rd_p.stopping)) :
                  (u_rd_p.published != u_rd_p.fetched_q))),
    .p_drop_head(u_rd_p.head_valid_q && u_rd_p.head_drop && u_rd_p.first),
    .p_moved(u_rd_p.load || u_rd_p.head_done),
    .np_retire(u_rd_np.retire),
    .np_load(u_rd_np.load),
    .np_head_hdr(u_rd_np.head_hdr),
    .cpl_ready(cpl_out.ready),
    .cpl_skip(u_rd_cpl.skip),
    .cpl_leave(u_rd_cpl.load && u_rd_cpl.first),
    .cpl_head_hdr(u_rd_cpl.head_hdr),
    .np_valid(np_out.valid),
    .np_ready(np_out.ready),
    .alloc_valid(alloc.valid),
    .alloc_ready(alloc.ready),
    .p_unsent(u_rd_p.unsent_q != '0),
    .wr_stopped(wr_state == 2'b01),
    .p_done(u_rd_p.head_done),
    .p_idle(u_rd_p.idle),
    .np_out_held(u_rd_np.out_valid_q),
    .np_slot_wait   (u_rd_np.state_q == 2'd1 && u_rd_np.head_internal && !u_rd_np.discard &&
                     u_rd_np.head_cleared && !u_rd_np.stopping && !u_rd_np.out_valid_q &&
                     !u_rd_np.slot_avail && u_rd_np.spare_q == '0),
    .cpl_retire(u_rd_cpl.retire),
    .cpl_idle(u_rd_cpl.idle)
);

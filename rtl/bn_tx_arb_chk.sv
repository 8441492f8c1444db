// bn_tx_arb assertions

module bn_tx_arb_chk
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W      = 512,
    parameter int unsigned DW_CNT_W    = 5,
    parameter int unsigned NUM_SRC     = 4,
    parameter int unsigned SHOW_CYCLES = 16
) (
    input logic clk,
    input logic rst,
    input bn_link_e link,

    // Port
    input logic [HDR_W-1:0] tx_hdr,
    input logic tx_sop,
    input logic tx_eop,
    input logic [DATA_W-1:0] tx_data,
    input logic [DW_CNT_W-1:0] tx_dw_count,
    input logic tx_p_valid,
    input logic tx_np_valid,
    input logic tx_cpl_valid,
    input logic tx_p_ready,
    input logic tx_np_ready,
    input logic tx_cpl_ready,
    input logic in_tlp,
    input logic [1:0] out_src,
    input logic [NUM_SRC-1:0] dropping,
    input logic cancel_first,
    input logic out_load,
    input logic busy,

    // Credits
    input logic [CRED_HDR_W-1:0] ph_avail,
    input logic [CRED_DATA_W-1:0] pd_avail,
    input logic [CRED_HDR_W-1:0] nph_avail,
    input logic [CRED_HDR_W-1:0] cplh_avail,
    input logic [CRED_DATA_W-1:0] cpld_avail,
    input logic take
);

  logic any_valid;
  logic taken;
  logic first_waiting;
  logic [7:0] wait_run;
  logic [2:0] valid_q;
  logic [HDR_W-1:0] hdr_q;
  logic [DATA_W-1:0] data_q;
  logic [DW_CNT_W-1:0] dw_count_q;
  logic eop_q;
  logic same_beat;
  logic first_waiting_q;
  logic [2:0] ready_now;
  logic [2:0] valid_now;
  logic [2:0] withdrawn;
  logic [2:0] withdrawn_q;
  logic new_first;
  logic [1:0] out_src_q;
  logic [NUM_SRC-1:0] src_withdrawn_q;
  logic [CRED_DATA_W-1:0] need_data;

  assign any_valid = tx_p_valid || tx_np_valid || tx_cpl_valid;
  assign taken = (tx_p_valid && tx_p_ready) || (tx_np_valid && tx_np_ready) ||
      (tx_cpl_valid && tx_cpl_ready);
  assign need_data = hdr_has_data(tx_hdr) ? CRED_DATA_W'((hdr_len_dw(tx_hdr) + 11'd3) >> 2) : '0;

  // One channel at a time
  a_one_valid :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {tx_p_valid, tx_np_valid, tx_cpl_valid}
  ));

  // Start only in L0, finish in L0 or L1
  a_start_l0 :
  assert property (@(posedge clk) disable iff (rst) (any_valid && !in_tlp) |-> (link == LINK_L0));
  a_not_down :
  assert property (@(posedge clk) disable iff (rst) any_valid |-> (link != LINK_DOWN));

  // Count the cycles the first beat on show has waited
  assign first_waiting = any_valid && !in_tlp && !taken;

  always_ff @(posedge clk) begin
    if (rst || !first_waiting) begin
      wait_run <= '0;
    end else if (wait_run != '1) begin
      wait_run <= wait_run + 1'b1;
    end
  end

  // Compare the port with the cycle before
  always_ff @(posedge clk) begin
    valid_q <= valid_now;
    hdr_q <= tx_hdr;
    data_q <= tx_data;
    dw_count_q <= tx_dw_count;
    eop_q <= tx_eop;
  end

  assign valid_now = {tx_cpl_valid, tx_np_valid, tx_p_valid};
  assign same_beat = (valid_now == valid_q) && (tx_hdr == hdr_q) && (tx_data == data_q) &&
      (tx_dw_count == dw_count_q) && (tx_eop == eop_q);

  // Keep a first beat on the port until taken, or for SHOW_CYCLES cycles in L0
  a_first_kept :
  assert property (@(posedge clk) disable iff (rst)
      first_waiting && (wait_run < 8'(SHOW_CYCLES - 1)) |=> (link != LINK_L0) || same_beat ||
      cancel_first);

  // Track channels whose first beat left the port untaken in L0, until their ready rises
  assign ready_now = {tx_cpl_ready, tx_np_ready, tx_p_ready};
  assign withdrawn =
      (first_waiting_q && (link == LINK_L0) && !same_beat && !cancel_first) ? valid_q : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      first_waiting_q <= 1'b0;
      withdrawn_q <= '0;
    end else begin
      first_waiting_q <= first_waiting;
      withdrawn_q <= (withdrawn_q | withdrawn) & ~ready_now;
    end
  end

  // Track sources whose first beat was withdrawn, until that TLP is taken or discarded
  always_ff @(posedge clk) begin
    out_src_q <= out_src;
    if (rst || (link == LINK_DOWN)) begin
      src_withdrawn_q <= '0;
    end else begin
      for (int src = 0; src < NUM_SRC; src++) begin
        if (dropping[src] || (taken && !in_tlp && (out_src == 2'(src)))) begin
          src_withdrawn_q[src] <= 1'b0;
        end else if ((withdrawn != '0) && (out_src_q == 2'(src))) begin
          src_withdrawn_q[src] <= 1'b1;
        end
      end
    end
  end

  // Withdraw a TLP at most once, and keep it on the port until taken when it comes back
  a_withdraw_once :
  assert property (@(posedge clk) disable iff (rst)
      (withdrawn != '0) |-> !src_withdrawn_q[out_src_q]);
  a_kept_after_withdraw :
  assert property (@(posedge clk) disable iff (rst)
      first_waiting && src_withdrawn_q[out_src] |=> (link != LINK_L0) || same_beat || cancel_first);

  // Present a withdrawn channel again only after its ready has been high
  assign new_first = any_valid && !in_tlp && !(first_waiting_q && same_beat);

  a_retry_after_ready :
  assert property (@(posedge clk) disable iff (rst) new_first |-> (valid_now & withdrawn_q) == '0);

  // Presented only with credits
  a_p_credits :
  assert property (@(posedge clk) disable iff (rst)
      (tx_p_valid && tx_sop && !in_tlp) |-> (ph_avail != '0) && (pd_avail >= need_data));
  a_np_credits :
  assert property (@(posedge clk) disable iff (rst)
      (tx_np_valid && tx_sop && !in_tlp) |-> (nph_avail != '0));
  a_cpl_credits :
  assert property (@(posedge clk) disable iff (rst)
      (tx_cpl_valid && tx_sop && !in_tlp) |-> (cplh_avail != '0) && (cpld_avail >= need_data));

  // Once a TLP has started, every beat is held until taken
  a_hold_p :
  assert property (@(posedge clk) disable iff (rst || link == LINK_DOWN)
      (tx_p_valid && !tx_p_ready && in_tlp) |=> tx_p_valid && $stable(
      tx_hdr
  ) && $stable(
      tx_data
  ) && $stable(
      tx_dw_count
  ) && $stable(
      tx_sop
  ) && $stable(
      tx_eop
  ));
  a_hold_cpl :
  assert property (@(posedge clk) disable iff (rst || link == LINK_DOWN)
      (tx_cpl_valid && !tx_cpl_ready && in_tlp) |=> tx_cpl_valid && $stable(
      tx_hdr
  ) && $stable(
      tx_data
  ) && $stable(
      tx_dw_count
  ) && $stable(
      tx_eop
  ));

  // Nothing but the started TLP's channel while it is open
  a_stay_on_channel :
  assert property (@(posedge clk) disable iff (rst)
      (in_tlp && tx_p_valid) |-> !tx_np_valid && !tx_cpl_valid);
  a_later_beats :
  assert property (@(posedge clk) disable iff (rst) (any_valid && in_tlp) |-> !tx_sop);

  // Credits spent with a first beat only
  a_take :
  assert property (@(posedge clk) disable iff (rst) take |-> taken && tx_sop && !in_tlp);

  // Every load of the output register has the egress clock, which busy requests
  a_egr_clock :
  assert property (@(posedge clk) disable iff (rst) out_load |-> busy);

endmodule

bind bn_tx_arb bn_tx_arb_chk #(
    .DATA_W     (DATA_W),
    .DW_CNT_W   (DW_CNT_W),
    .NUM_SRC    (NUM_SRC),
    .SHOW_CYCLES(SHOW_CYCLES)
) u_bn_tx_arb_chk (
    .clk         (clk),
    .rst         (rst),
    .link        (link),
    .tx_hdr      (tx.hdr),
    .tx_sop      (tx.sop),
    .tx_eop      (tx.eop),
    .tx_data     (tx.data),
    .tx_dw_count (tx.dw_count),
    .tx_p_valid  (tx.p_valid),
    .tx_np_valid (tx.np_valid),
    .tx_cpl_valid(tx.cpl_valid),
    .tx_p_ready  (tx.p_ready),
    .tx_np_ready (tx.np_ready),
    .tx_cpl_ready(tx.cpl_ready),
    .in_tlp      (in_tlp),
    .out_src     (out_src),
    .dropping    (dropping),
    .cancel_first(cancel_first),
    .out_load    (out_load),
    .busy        (busy),
    .ph_avail    (ph_avail),
    .pd_avail    (pd_avail),
    .nph_avail   (nph_avail),
    .cplh_avail  (cplh_avail),
    .cpld_avail  (cpld_avail),
    .take        (take)
);

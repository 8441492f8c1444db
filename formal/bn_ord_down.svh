// Link downs of the requester side

// Each read carries its admission epoch, the number of rises of wr_link_down before its
// admission cycle, in the ghost field np_down_tag of its header, beside a flag for a header
// that arrived after a rise and one for a read admitted in the first cycle of a return
localparam int unsigned EPOCH_W = 4;
localparam int unsigned EPOCH_LSB = 4 * SERIAL_W;
localparam int unsigned NP_SLOTS = 2 ** $clog2(NP_DEPTH + 1);
localparam int unsigned NP_SLOT_W = $clog2(NP_SLOTS);
// An earlier read can still leave in the cycle of the rise and the two after it, while
// the count crosses to the read half
localparam int unsigned DOWN_SEEN = 3;

logic link_q;
logic [3:0] link_age_q;
logic link_move;
logic link_rise;
logic link_fall;
logic [EPOCH_W-1:0] epoch_q;
logic [3:0] rise_age_q;
logic [NP_SLOTS-1:0][EPOCH_W-1:0] admit_epoch_q;
logic [NP_SLOTS-1:0] admit_fresh_q;
logic [EPOCH_W-1:0] hdr_epoch;

initial begin
  if (DOWN != 0 && (!ONE_CLOCK || HOLD || INDUCT || DOWN_MIN == 0 || DOWN_MIN > 15 ||
                    UP_MIN == 0 || UP_MIN > 15)) begin
    $error("bn_ord_fv: the link-down checks need one clock, no hold and no induction");
  end
end

// Drive the link flag, moving only while both halves run and after the shortest stay
assign link_move = DOWN != 0 && dut.wr_run && dut.rd_run && any_link_down != link_q &&
    link_age_q >= 4'(link_q ? DOWN_MIN : UP_MIN);
assign link_rise = link_q && link_age_q == 4'd1;
assign link_fall = !link_q && link_age_q == 4'd1;
assign wr_link_down = DOWN != 0 && link_q;

always_ff @(posedge wr_clk) begin
  if (wr_rst) begin
    link_q <= 1'b0;
    link_age_q <= '1;
    epoch_q <= '0;
    rise_age_q <= '0;
  end else begin
    if (link_move) begin
      link_q <= any_link_down;
      link_age_q <= 4'd1;
    end else if (link_age_q != '1) begin
      link_age_q <= link_age_q + 1'b1;
    end
    epoch_q <= epoch_q + EPOCH_W'(link_rise);
    if (link_rise) begin
      rise_age_q <= 4'd1;
    end else if (rise_age_q != '0 && rise_age_q != '1) begin
      rise_age_q <= rise_age_q + 1'b1;
    end
  end
end

// Stamp each admitted read, and hand the stamp on with its header
always_ff @(posedge wr_clk) begin
  if (wr_rst) begin
    admit_epoch_q <= '0;
    admit_fresh_q <= '0;
  end else if (ing.np_admit) begin
    admit_epoch_q[NP_SLOT_W'(np_admitted_q)] <= epoch_q;
    admit_fresh_q[NP_SLOT_W'(np_admitted_q)] <= link_fall;
  end
end

assign hdr_epoch = admit_epoch_q[NP_SLOT_W'(np_headers_q)];
assign np_down_tag = {admit_fresh_q[NP_SLOT_W'(np_headers_q)], hdr_epoch != epoch_q, hdr_epoch};

// Epochs of the reads at the head and in the output stage
logic [EPOCH_W-1:0] head_epoch;
logic [EPOCH_W-1:0] out_epoch;
logic head_late;
logic out_fresh;
logic head_gone;
logic out_gone;

assign head_epoch = dut.u_rd_np.head_meta.reg_data[EPOCH_LSB+:EPOCH_W];
assign head_late = dut.u_rd_np.head_meta.reg_data[EPOCH_LSB+EPOCH_W];
assign out_epoch = dut.u_rd_np.out_meta.reg_data[EPOCH_LSB+:EPOCH_W];
assign out_fresh = dut.u_rd_np.out_meta.reg_data[EPOCH_LSB+EPOCH_W+1];

// A read is gone for the read half once a rise after its admission is DOWN_SEEN cycles old
function automatic logic epoch_gone(input logic [EPOCH_W-1:0] epoch);
  return epoch != epoch_q && (epoch != epoch_q - 1'b1 || rise_age_q >= 4'(DOWN_SEEN));
endfunction

assign head_gone = epoch_gone(head_epoch);
assign out_gone = epoch_gone(out_epoch);

logic down_check;
logic head_grant;
logic head_lost;
logic out_lost;

assign down_check = DOWN != 0 && CHECKS[2] && check;
assign head_grant = alloc.valid && alloc.ready;
assign head_lost = dut.u_rd_np.discard && head_epoch == epoch_q;
assign out_lost = dut.u_rd_np.withdraw && out_epoch == epoch_q &&
    !(dut.u_rd_np.out_meta.route != ROUTE_INT && dut.u_rd_np.out_dead_q);

// An earlier read never leaves, takes a tag or a refusal, or starts on a peer slot once the
// count has crossed
a_down_out_gone :
assert property (@(posedge rd_clk) disable iff (!down_check) !(np_out_take && out_gone));
a_down_grant_gone :
assert property (@(posedge rd_clk) disable iff (!down_check) !(head_grant && head_gone));
a_down_slot_gone :
assert property (@(posedge rd_clk) disable iff (!down_check)
    !(dut.u_rd_np.start_int && head_gone));

// A read admitted after the last rise is neither discarded nor withdrawn for a down
a_down_no_discard :
assert property (@(posedge rd_clk) disable iff (!down_check) !head_lost);
a_down_no_withdraw :
assert property (@(posedge rd_clk) disable iff (!down_check) !out_lost);

// Epochs stay within the ghost width over every run
a_down_epoch_room :
assert property (@(posedge rd_clk) disable iff (!down_check) epoch_q != '1);

// Cover a late header discarded, reads leaving and taking a tag in the last cycle allowed,
// a held read and a tag request withdrawn, a write leaving while the link is down, and a
// read admitted in the first cycle of a return leaving
if (DOWN > 1) begin : g_down_cover
  logic cover_on;

  assign cover_on = check && !rd_contain;

  c_down_late_discard :
  cover property (@(posedge rd_clk) disable iff (!cover_on) dut.u_rd_np.discard && head_late);
  c_down_out_last :
  cover property (@(posedge rd_clk) disable iff (!cover_on)
      np_out_take && out_epoch != epoch_q && rise_age_q == 4'(DOWN_SEEN - 1));
  c_down_grant_last :
  cover property (@(posedge rd_clk) disable iff (!cover_on)
      head_grant && !alloc.refuse && head_epoch != epoch_q &&
      rise_age_q == 4'(DOWN_SEEN - 1));
  c_down_withdraw :
  cover property (@(posedge rd_clk) disable iff (!cover_on)
      dut.u_rd_np.withdraw && out_epoch != epoch_q);
  c_down_alloc_drop :
  cover property (@(posedge rd_clk) disable iff (!cover_on)
      dut.u_rd_np.state_q == 2'd2 && dut.u_rd_np.discarding);
  c_down_p_out :
  cover property (@(posedge rd_clk) disable iff (!cover_on) p_out_take && wr_link_down);
  c_down_fresh_out :
  cover property (@(posedge rd_clk) disable iff (!cover_on) np_out_take && out_fresh);
end

// Requester down level toward the read half of bn_ord

// A read enters the read half's published count four cycles after its header is taken, so the
// written count of this many cycles before a rise counts the reads queued there at the rise
localparam int unsigned LEVEL_LAG = 3;

logic [3:0] level_cycles_q;
logic level_q;
logic level_seen_q;
logic rd_ran_q;
logic level_rise;
logic [LEVEL_LAG-1:0][SERIAL_W-1:0] np_written_ago_q;
logic [SERIAL_W-1:0] level_mark_q;
logic [SERIAL_W-1:0] level_mark;
logic [SERIAL_W-1:0] level_queued_q;
logic [SERIAL_W-1:0] level_queued;
logic [SERIAL_W-1:0] np_head_serial;
logic [SERIAL_W-1:0] np_out_serial;
logic np_head_old;

// Hold each level for LEVEL_MIN cycles or more
if (LEVEL != 0) begin : g_level_drive
  assign rd_requester_down = any_requester_down ||
      (level_cycles_q != '0 && level_cycles_q < 4'(LEVEL_MIN));
end else begin : g_level_tie
  assign rd_requester_down = 1'b0;
end

always_ff @(posedge rd_clk) begin
  if (rd_rst || !rd_requester_down) begin
    level_cycles_q <= '0;
  end else if (level_cycles_q != '1) begin
    level_cycles_q <= level_cycles_q + 1'b1;
  end
end

// Mark the reads written before the last rise, and those queued in the read half then. Each
// mark follows the reads gone from the read half, so it never lies a serial wrap behind.
assign level_rise = rd_requester_down && !level_q;
assign level_mark = level_rise ? np_written_q :
    met(level_mark_q, np_out_count_q) ? np_out_count_q : level_mark_q;
assign level_queued = level_rise ? np_written_ago_q[LEVEL_LAG-1] :
    met(level_queued_q, np_out_count_q) ? np_out_count_q : level_queued_q;

always_ff @(posedge rd_clk) begin
  if (rd_rst) begin
    level_q <= 1'b0;
    level_seen_q <= 1'b0;
    rd_ran_q <= 1'b0;
    np_written_ago_q <= '0;
    level_mark_q <= '0;
    level_queued_q <= '0;
  end else begin
    level_q <= rd_requester_down;
    if (rd_requester_down) level_seen_q <= 1'b1;
    rd_ran_q <= dut.rd_run;
    np_written_ago_q <= {np_written_ago_q[LEVEL_LAG-2:0], np_written_q};
    level_mark_q <= level_mark;
    level_queued_q <= level_queued;
  end
end

// Take the serial numbers of the reads at the head and in the output stage
assign np_head_serial = dut.u_rd_np.head_meta.reg_data[4*SERIAL_W-1:3*SERIAL_W];
assign np_head_old = !met(level_mark, np_head_serial);
assign np_out_serial = np_out.meta.reg_data[4*SERIAL_W-1:3*SERIAL_W];

if (LEVEL != 0) begin : g_level
  initial begin
    if (!ONE_CLOCK || HOLD || CONTAIN || REFUSE_HOLD || DOWN != 0) begin
      $error("bn_ord_fv: the level checks need ONE_CLOCK, no HOLD, CONTAIN, REFUSE_HOLD or DOWN");
    end
    if (LEVEL_MIN > 15) begin
      $error("bn_ord_fv: LEVEL_MIN is wider than the level cycle count");
    end
  end

  always_comb begin
    if (check) begin
      // Offer no read, tag request or refusal while the requester is down
      if (rd_requester_down) begin
        assert (!np_out.valid);
        assert (!alloc.valid);
        assert (!dut.u_rd_np.start_int && !int_rd_slot.take);
        assert (!dut.u_rd_np.load);
      end

      // Discard after the level only reads written before it rose
      if (dut.u_rd_np.discard && !rd_requester_down) assert (level_seen_q && np_head_old);

      // Send no read that was queued in the read half at a rise, however short the level
      if (np_out_take && level_seen_q) assert (met(level_queued, np_out_serial));
    end
  end

  // Cover a read written after the rise and discarded by the level, a counted read discarded
  // after the fall, a tag request and a held read withdrawn, posted writes leaving during a
  // level and reads leaving after one
  if (LEVEL > 1) begin : g_level_cover
    always_ff @(posedge rd_clk) begin
      if (check) begin
        cover (dut.u_rd_np.discard && rd_requester_down && !np_head_old &&
               dut.u_rd_np.discard_left_q == '0);
        cover (dut.u_rd_np.discard && !rd_requester_down);
        cover (rd_requester_down && dut.u_rd_np.state_q == 2'd2);
        cover (np_withdrawn && rd_requester_down && np_out_fwd);
        cover (p_out_take && rd_requester_down);
        cover (np_out_take && level_seen_q && !rd_requester_down && met(level_mark, np_out_serial));
      end
    end
  end
end

// Read status of bn_ord toward the owed-read tracker

localparam int unsigned NP_COUNT_W = $clog2(NP_DEPTH) + 1;

logic [SERIAL_W-1:0] np_freed_q;
logic [SERIAL_W-1:0] np_claims;
logic [NP_COUNT_W-1:0] np_held_reads;
logic np_loaded_q;
logic np_kept_q;

// Count the slots the read half frees, in the cycle it frees them
always_ff @(posedge rd_clk) begin
  if (rd_rst) begin
    np_freed_q <= '0;
  end else if (dut.rd_run) begin
    np_freed_q <= np_freed_q + SERIAL_W'(dut.np_slot_free);
  end
end

// Take the reads admitted less those given back at their header and those whose slot was freed
assign np_claims = np_admitted_q - (np_headers_q - np_written_q) - np_freed_q;

// Take the reads published to the read half less those that left it toward bn_tx, as a
// refusal or withdrawn
assign np_held_reads = dut.np_published_rd - NP_COUNT_W'(np_out_count_q);

// Mark a read half that has just loaded its output stage or kept a refused slot
always_ff @(posedge rd_clk) begin
  if (rd_rst) begin
    np_loaded_q <= 1'b0;
    np_kept_q <= 1'b0;
  end else begin
    np_loaded_q <= dut.rd_run && dut.u_rd_np.load;
    np_kept_q <= dut.rd_run && dut.u_rd_np.keep;
  end
end

if (OWED != 0) begin : g_owed
  always_comb begin
    if (check) begin
      // Claimed from the cycle after admission until the slot is freed
      assert (np_claims <= SERIAL_W'(NP_DEPTH));
      if (np_claims != '0) assert (wr_np_claimed);

      // Owed while the read half holds a read, and only then
      assert (rd_np_owed == (dut.rd_run && np_held_reads != '0));

      // A read leaving the read half is still owed in that cycle
      if (dut.rd_run && dut.np_retire) assert (rd_np_owed);

      // A slot is freed only by a read leaving the read half or by a refusal completion
      if (dut.rd_run && dut.np_slot_free != '0) begin
        assert ((dut.np_retire && !dut.u_rd_np.keep) || alloc.refuse_done);
      end

      // A granted or internal read is offered in the next cycle
      if (np_loaded_q) assert (np_out.valid && rd_np_owed);

      // A kept refusal still holds its slot in the next cycle. bn_npt's own status covers it
      // from its refusal completion on, which this harness does not see.
      if (np_kept_q) assert (dut.u_rd_np.held_q != '0);
      if (REFUSE_HOLD) begin
        assert (dut.u_rd_np.held_q == NP_COUNT_W'(refusals_q));
      end
    end
  end

  // Cover each kind of read that leaves, the write half's lag and a refusal completion
  // that frees its slot once the read half holds nothing
  if (OWED > 1) begin : g_owed_cover
    always_ff @(posedge rd_clk) begin
      if (check) begin
        cover (np_loaded_q && np_out.meta.route == ROUTE_INT);
        cover (np_loaded_q && np_out.meta.route == ROUTE_FWD);
        cover (np_kept_q);
        cover (alloc.refuse_done && !rd_np_owed && np_claims == SERIAL_W'(1));
        cover (wr_np_claimed && np_claims == '0 && !rd_np_owed);
      end
    end
  end
end

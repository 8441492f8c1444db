// Top-level tests: transmit port, generated completions and the L1 permit
// Included in the body of class bn_tests.

  // Wait on side s's clock until its channel c has taken count more first beats
  task await_first(int s, int c, int unsigned start_count, int unsigned count, int unsigned max_cycles,
                   output int unsigned waited);
    waited = 0;
    while (env.ctrl[s].tx_first[c] - start_count < count && waited < max_cycles) begin
      cycles(1, s);
      waited++;
    end
  endtask

  // Wait on side s's clock for its L1 permit, up to a cycle budget
  task await_permit(int s, int unsigned max_cycles, output int unsigned waited);
    waited = 0;
    while (!env.ctrl[s].vif.l1_permit && waited < max_cycles) begin
      cycles(1, s);
      waited++;
    end
  endtask

  // Completion held at side A's transmit port: 0 peer register read, 1 forwarded read,
  // 2 local register read
  task cpl_held_round(int kind);
    string what;
    int unsigned sent;
    int unsigned answers;
    int unsigned high;
    int unsigned waited;
    what = kind == 0 ? "peer scratchpad read" : kind == 1 ? "4-dword read through BAR2" :
        "local scratchpad read";

    // Hold the completion ready and send the read
    say($sformatf("side A completion ready held low, %s from side A", what));
    env.ctrl[0].tx_ready_pct[2] = 0;
    cycles(4, 0);
    sent = env.ctrl[0].tx_first[CLS_CPL];
    answers = env.ctrl[1].rx_first[CLS_CPL];
    case (kind)
      0: void'(env.reg_read(0, REG_PEER_SPAD));
      1: void'(env.read(0, BAR2 + off(32'h3000), 16, BAR_2));
      default: void'(env.reg_read(0, REG_SPAD + 13'd4));
    endcase
    cycles(300, 0);
    env.check(env.ctrl[0].rx_idle() && env.ctrl[0].tx_first[CLS_CPL] == sent
              && env.sb.exp_cpl[0].size() == 1, $sformatf(
              "completion of the %s still inside the bridge 300 cycles after the read", what));
    if (kind == 1)
      env.check(env.ctrl[1].rx_first[CLS_CPL] > answers,
                "side B's link partner answered the read, so its completion is toward side A");

    // Count the permit while the completion waits
    high = 0;
    for (int n = 0; n < 200; n++) begin
      cycles(1, 0);
      if (env.ctrl[0].vif.l1_permit) high++;
    end
    env.check(high == 0, $sformatf(
              "side A L1 permit low while the completion of the %s waits (high in %0d of 200 cycles)",
              what, high));

    // Put the link in L1 and give the ready back
    say("side A link goes to L1 and its completion ready returns");
    env.ctrl[0].tx_ready_pct[2] = 100;
    env.ctrl[0].link_timer = 0;
    env.ctrl[0].set_link(LINK_L1);
    waited = 0;
    while (!env.ctrl[0].vif.wake && waited < 500) begin
      cycles(1, 0);
      waited++;
    end
    env.check(env.ctrl[0].vif.wake && waited <= 16, $sformatf(
              "side A wake rises within 16 cycles in L1 with the completion of the %s held (%0s after %0d cycles)",
              what, env.ctrl[0].vif.wake ? "rose" : "still low", waited));

    // Return to L0 by hand when wake stayed low, so that the completion still drains
    if (!env.ctrl[0].vif.wake) env.ctrl[0].set_link(LINK_L0);
    waited = 0;
    while (env.ctrl[0].tx_first[CLS_CPL] == sent && waited < 2000) begin
      cycles(1, 0);
      waited++;
    end
    env.check(env.ctrl[0].tx_first[CLS_CPL] == sent + 1 && env.ctrl[0].link == LINK_L0, $sformatf(
              "completion of the %s left side A once the link returned to L0", what));
    env.drain(4000);
    env.check(env.sb.exp_cpl[0].size() == 0, $sformatf(
              "completion of the %s matched the model", what));
  endtask

  // A completion waiting at the requester side's transmit port keeps that side busy
  task test_cpl_held_l1();
    setup();
    env.reg_write(1, REG_SPAD, 32'h5a5a_0001);
    env.reg_write(0, REG_SPAD + 13'd4, 32'h5a5a_0002);
    env.drain();
    for (int kind = 0; kind < 3; kind++) cpl_held_round(kind);
    env.check(env.sb.pending() == 0, "every completion held in L1 matched the model");
  endtask

  // A completion at side A's port is withdrawn for a write and then waits for its ready alone,
  // no longer on show, while the link goes to L1
  task test_cpl_withdrawn_l1();
    int unsigned sent;
    int unsigned writes;
    int unsigned high;
    int unsigned shown;
    int unsigned waited;
    setup();
    env.reg_write(0, REG_L1_HYST, 32'd255);
    env.drain();

    // Hold the completion of a read at side A's port
    say("side A completion ready held low, 4-dword read through BAR2 from side A");
    env.ctrl[0].tx_ready_pct[2] = 0;
    cycles(4, 0);
    sent = env.ctrl[0].tx_first[CLS_CPL];
    void'(env.read(0, BAR2 + off(32'h3000), 16, BAR_2));
    cycles(300, 0);
    env.check(env.ctrl[0].tx_first[CLS_CPL] == sent && env.sb.exp_cpl[0].size() == 1,
              "completion still inside the bridge 300 cycles after the read");

    // Send a write toward side A, which takes the port from the completion
    say("one write from side B toward side A");
    writes = env.ctrl[0].tx_first[CLS_P];
    void'(env.write(1, BAR2 + off(32'h3400), 16, BAR_2));
    await_first(0, CLS_P, writes, 1, 2000, waited);
    env.check(env.ctrl[0].tx_first[CLS_P] == writes + 1, "write left side A ahead of the completion");
    high = 0;
    shown = 0;
    for (int n = 0; n < 60; n++) begin
      cycles(1, 0);
      if (env.ctrl[0].vif.l1_permit) high++;
      if (env.ctrl[0].vif.tx_cpl_valid) shown++;
    end
    env.check(shown == 0 && env.ctrl[0].tx_first[CLS_CPL] == sent, $sformatf(
              "withdrawn completion waits off side A's port (on show in %0d of 60 cycles)", shown));
    env.check(high == 0, $sformatf(
              "side A L1 permit low while the withdrawn completion waits (high in %0d of 60 cycles)",
              high));

    // Put the link in L1 and give the ready back
    say("side A link goes to L1 and its completion ready returns");
    env.ctrl[0].tx_ready_pct[2] = 100;
    env.ctrl[0].link_timer = 0;
    env.ctrl[0].set_link(LINK_L1);
    waited = 0;
    while (!env.ctrl[0].vif.wake && waited < 500) begin
      cycles(1, 0);
      waited++;
    end
    env.check(env.ctrl[0].vif.wake && waited <= 16, $sformatf(
              "side A wake rises within 16 cycles in L1 with the withdrawn completion held (%0s after %0d cycles)",
              env.ctrl[0].vif.wake ? "rose" : "still low", waited));

    // Return to L0 by hand when wake stayed low, so that the completion still drains
    if (!env.ctrl[0].vif.wake) env.ctrl[0].set_link(LINK_L0);
    await_first(0, CLS_CPL, sent, 1, 2000, waited);
    env.check(env.ctrl[0].tx_first[CLS_CPL] == sent + 1 && env.ctrl[0].link == LINK_L0,
              "completion left side A once the link returned to L0");
    env.drain(4000);
    env.check(env.sb.pending() == 0, "the write and the completion matched the model");
    env.reg_write(0, REG_L1_HYST, 32'd32);
    env.drain();
  endtask

  // One channel of side B pulsed one cycle in every period, with eight TLPs on it
  task pulse_round(int c, int unsigned period, int unsigned offset);
    string names[3] = '{"posted", "non-posted", "completion"};
    int unsigned start_count;
    int unsigned waited;
    int unsigned left;
    say($sformatf("side B %s ready high one cycle in %0d (phase %0d), eight TLPs toward it",
                  names[c], period, offset));
    start_count = env.ctrl[1].tx_first[c];
    env.ctrl[1].set_ready_pulse(c, period, offset);

    // Send writes or reads from A, or reads from B whose completions return to B
    for (int k = 0; k < 8; k++) begin
      case (c)
        0: void'(env.write(0, BAR2 + off(32'h4000 + 64 * k), 16, BAR_2));
        1: void'(env.read(0, BAR2 + off(32'h4800 + 64 * k), 16, BAR_2));
        default:
        if (k < 6) void'(env.read(1, BAR2 + off(32'h5000 + 64 * k), 16, BAR_2));
        else void'(env.reg_read(1, REG_SPAD + 13'(4 * k)));
      endcase
    end

    // Every TLP must leave while the pulses go on
    await_first(1, c, start_count, 8, 5000, waited);
    left = env.ctrl[1].tx_first[c] - start_count;
    env.check(left == 8, $sformatf(
              "all 8 %s TLPs left side B within 5000 cycles of a ready high one cycle in %0d (%0d left, %0d cycles)",
              names[c], period, left, waited));

    // Give the ready back, so that what is stuck still drains
    env.ctrl[1].set_ready_pulse(c, 0);
    env.drain(4000);
  endtask

  // A transmit ready high in one cycle of every 2 to 5, regardless of valid, then one cycle in
  // 17 or more on NP and Cpl while writes compete on P
  task test_tx_ready_pulse();
    int unsigned periods[3] = '{17, 20, 24};
    setup();
    for (int c = 0; c < 3; c++) begin
      for (int unsigned period = 2; period <= 5; period++) pulse_round(c, period, (period + c) % period);
    end
    for (int c = 1; c < 3; c++) begin
      foreach (periods[i]) begin
        for (int unsigned phase = 0; phase < periods[i]; phase++)
          sparse_pulse_round(c, periods[i], phase);
      end
    end
    env.check(env.sb.pending() == 0, "every TLP under pulsed readies matched the model");
  endtask

  // Send a 64-byte write from side A toward side B every 4 cycles while the stream is on.
  // Narrow builds space the writes by 4 cycles per beat, so that they never fill the posted
  // channel and the read behind them still gets in.
  localparam int unsigned STREAM_GAP = 4 * ((512 + DATA_W - 1) / DATA_W);
  bit write_stream_on;
  int unsigned stream_writes;

  task write_stream();
    stream_writes = 0;
    while (write_stream_on) begin
      void'(env.write(0, BAR2 + off(32'h8000 + 64 * (stream_writes % 256)), 64, BAR_2,
                      9000 + stream_writes));
      stream_writes++;
      cycles(STREAM_GAP, 0);
    end
  endtask

  // One TLP on NP or Cpl of side B, whose ready is high one cycle in every period, with the
  // P ready high and writes arriving on it. The controller's stall limit is lifted for the
  // round, because the pulse leaves the ready low for longer than its random policy allows.
  task sparse_pulse_round(int c, int unsigned period, int unsigned phase);
    string names[3] = '{"posted", "non-posted", "completion"};
    int unsigned bound;
    int unsigned start_count;
    int unsigned taken_before;
    int unsigned waited;
    int unsigned left;
    bound = 50 * period;
    say($sformatf("side B %s ready high one cycle in %0d (phase %0d), posted writes every %0d cycles",
                  names[c], period, phase, STREAM_GAP));
    env.ctrl[1].tx_stall_max = period;
    env.ctrl[1].set_ready_pulse(c, period, phase);
    start_count = env.ctrl[1].tx_first[c];
    taken_before = c == 1 ? env.ctrl[0].rx_first[CLS_NP] : env.ctrl[0].rx_first[CLS_CPL];

    // Start the writes, then send the read whose request or completion leaves on channel c
    write_stream_on = 1'b1;
    fork
      write_stream();
    join_none
    cycles(40, 0);
    if (c == 1) void'(env.read(0, BAR2 + off(32'h4c00 + 64 * period), 16, BAR_2));
    else void'(env.read(1, BAR2 + off(32'h5c00 + 64 * period), 16, BAR_2));

    // Count from the cycle side A takes the read or its completion
    waited = 0;
    while ((c == 1 ? env.ctrl[0].rx_first[CLS_NP] : env.ctrl[0].rx_first[CLS_CPL]) == taken_before
           && waited < 4000) begin
      cycles(1, 0);
      waited++;
    end
    env.check(waited < 4000, $sformatf("side A took the %s TLP of the round", names[c]));
    await_first(1, c, start_count, 1, bound, waited);
    left = env.ctrl[1].tx_first[c] - start_count;
    env.check(left == 1, $sformatf(
              "%s TLP left side B within %0d cycles (50 ready periods of %0d, phase %0d) with writes on P (%s after %0d cycles, %0d writes)",
              names[c], bound, period, phase, left == 1 ? string'("left") : "still waiting",
              waited, stream_writes));

    // Stop the writes and give the ready back, so that what is stuck still drains
    write_stream_on = 1'b0;
    cycles(8, 0);
    env.ctrl[1].set_ready_pulse(c, 0);
    cycles(20, 1);
    env.ctrl[1].tx_stall_max = 16;
    env.drain(8000);
  endtask

  // Request of a type the bridge does not support, with its header fields set directly
  function bn_tlp make_other(int s, logic [2:0] fmt, logic [4:0] kind, int unsigned length,
                             logic [3:0] first_be, logic [3:0] last_be, logic [31:0] dword2,
                             logic [2:0] bar);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b0, {32'd0, dword2}, 4, env_t::SHARED_RID, env.take_tag(s), bar);
    tlp.hdr[31:29] = fmt;
    tlp.hdr[28:24] = kind;
    tlp.hdr[9:0] = 10'(length);
    tlp.hdr[35:32] = first_be;
    tlp.hdr[39:36] = last_be;
    tlp.hdr[95:64] = dword2;
    if (fmt[1]) tlp.fill(tlp.serial);
    return tlp;
  endfunction

  // Send one unsupported request at side s and check its UR completion at the port
  task ur_round(int s, string what, bn_tlp tlp, logic [4:0] cpl_type, int unsigned byte_count);
    bn_pred pred;
    int unsigned start_count;
    int unsigned waited;
    logic [HDR_W-1:0] hdr;
    start_count = env.ctrl[s].tx_first[CLS_CPL];
    pred = env.send(s, tlp);
    env.check(pred.route == ROUTE_GEN_UR && pred.err_kind == ERR_UR && hdr_type(pred.out.hdr) == cpl_type
              && int'(cpl_byte_count(pred.out.hdr)) == byte_count, $sformatf(
              "model answers the %s at side %0d with type %02x, Byte Count %0d", what, s, cpl_type,
              byte_count));
    await_first(s, CLS_CPL, start_count, 1, 2000, waited);
    hdr = env.ctrl[s].tx_first_hdr[CLS_CPL];
    env.check(env.ctrl[s].tx_first[CLS_CPL] - start_count == 1 && hdr_type(hdr) == cpl_type
              && cpl_status(hdr) == CPL_UR && int'(cpl_byte_count(hdr)) == byte_count
              && hdr_has_data(hdr) == 1'b0, $sformatf(
              "UR completion of the %s at side %0d has type %02x and Byte Count %0d (observed type %02x, status %0d, Byte Count %0d, header %032x)",
              what, s, cpl_type, byte_count, hdr_type(hdr), cpl_status(hdr), cpl_byte_count(hdr),
              hdr));
    env.drain(2000);
  endtask

  // UR completions of locked reads, configuration, IO and AtomicOp requests
  task test_ur_cpl_types();
    logic [31:0] window;
    setup(1'b0);
    for (int s = 0; s < 2; s++) begin
      window = 32'(BAR2) + 32'h2000;
      say($sformatf("unsupported requests at side %0d", s));

      // Locked reads
      ur_round(s, "MRdLk of Length 2", make_other(s, FMT_3DW_ND, TYPE_MEM_LK, 2, 4'hf, 4'hf, window,
                                                  BAR_2), TYPE_CPL_LK, 8);
      ur_round(s, "MRdLk of one byte", make_other(s, FMT_3DW_ND, TYPE_MEM_LK, 1, 4'h2, 4'h0,
                                                  window + 32'h80, BAR_2), TYPE_CPL_LK, 1);

      // Configuration and IO requests
      ur_round(s, "CfgRd0", make_other(s, FMT_3DW_ND, TYPE_CFG0, 1, 4'h1, 4'h0, 32'h0200_0010,
                                       BAR_NONE), TYPE_CPL, 4);
      ur_round(s, "CfgWr0", make_other(s, FMT_3DW_D, TYPE_CFG0, 1, 4'h1, 4'h0, 32'h0200_0010,
                                       BAR_NONE), TYPE_CPL, 4);
      ur_round(s, "CfgWr1", make_other(s, FMT_3DW_D, TYPE_CFG1, 1, 4'h6, 4'h0, 32'h0308_0044,
                                       BAR_NONE), TYPE_CPL, 4);
      ur_round(s, "IORd", make_other(s, FMT_3DW_ND, TYPE_IO, 1, 4'h3, 4'h0, 32'h0000_1000,
                                     BAR_NONE), TYPE_CPL, 4);
      ur_round(s, "IOWr", make_other(s, FMT_3DW_D, TYPE_IO, 1, 4'h1, 4'h0, 32'h0000_1004,
                                     BAR_NONE), TYPE_CPL, 4);

      // AtomicOps of each operand size
      ur_round(s, "FetchAdd of 4 bytes", make_other(s, FMT_3DW_D, TYPE_FETCH_ADD, 1, 4'h0, 4'h0,
                                                    window + 32'h100, BAR_2), TYPE_CPL, 4);
      ur_round(s, "FetchAdd of 8 bytes", make_other(s, FMT_3DW_D, TYPE_FETCH_ADD, 2, 4'h0, 4'h0,
                                                    window + 32'h108, BAR_2), TYPE_CPL, 8);
      ur_round(s, "Swap of 4 bytes", make_other(s, FMT_3DW_D, TYPE_SWAP, 1, 4'h0, 4'h0,
                                                window + 32'h110, BAR_2), TYPE_CPL, 4);
      ur_round(s, "Swap of 8 bytes", make_other(s, FMT_3DW_D, TYPE_SWAP, 2, 4'h0, 4'h0,
                                                window + 32'h118, BAR_2), TYPE_CPL, 8);
      ur_round(s, "CAS of 4-byte operands", make_other(s, FMT_3DW_D, TYPE_CAS, 2, 4'h0, 4'h0,
                                                       window + 32'h120, BAR_2), TYPE_CPL, 4);
      ur_round(s, "CAS of 8-byte operands", make_other(s, FMT_3DW_D, TYPE_CAS, 4, 4'h0, 4'h0,
                                                       window + 32'h140, BAR_2), TYPE_CPL, 8);
      ur_round(s, "CAS of 16-byte operands", make_other(s, FMT_3DW_D, TYPE_CAS, 8, 4'h0, 4'h0,
                                                        window + 32'h160, BAR_2), TYPE_CPL, 16);

      // A memory read refused the same way keeps its byte count
      ur_round(s, "MRd to an unused BAR", make_other(s, FMT_3DW_ND, TYPE_MEM, 2, 4'he, 4'h3,
                                                      window + 32'h180, BAR_1), TYPE_CPL, 5);
    end
    env.check(env.sb.pending() == 0, "every UR completion and report matched the model");
  endtask

  // Send one forwarded TLP at side x and check EP at side y's port
  task ep_round(int x, string what, bn_tlp tlp, bit ep_out);
    bn_pred pred;
    int y;
    int c;
    int unsigned start_count;
    int unsigned waited;
    logic [HDR_W-1:0] hdr;
    y = 1 - x;
    c = int'(tlp.cls());
    start_count = env.ctrl[y].tx_first[c];
    pred = env.send(x, tlp);
    env.check(pred.route == ROUTE_FWD && hdr_ep(pred.out.hdr) == ep_out, $sformatf(
              "model forwards the %s from side %0d with EP %0d", what, x, ep_out));
    await_first(y, c, start_count, 1, 2000, waited);
    hdr = env.ctrl[y].tx_first_hdr[c];
    env.check(env.ctrl[y].tx_first[c] - start_count == 1 && hdr_ep(hdr) == ep_out, $sformatf(
              "the %s from side %0d leaves side %0d with EP %0d (observed EP %0d, header %032x)",
              what, x, y, ep_out, hdr_ep(hdr), hdr));
    env.drain(4000);
  endtask

  // Reads received with EP set leave without it
  task test_ep_read();
    bn_tlp tlp;
    setup();
    for (int x = 0; x < 2; x++) begin
      say($sformatf("poisoned reads from side %0d", x));
      tlp = make_read(x, BAR2 + off(32'h6000), 16, BAR_2);
      tlp.set_ep(1'b1);
      ep_round(x, "4-dword read through BAR2 with EP set", tlp, 1'b0);
      tlp = make_read(x, seg_address(x, 1, 32'h240), 256, BAR_4);
      tlp.set_ep(1'b1);
      ep_round(x, "256-byte read through BAR4 with EP set", tlp, 1'b0);
      tlp = make_read(x, BAR2 + off(32'h6100), 0, BAR_2);
      tlp.set_ep(1'b1);
      ep_round(x, "zero-length read with EP set", tlp, 1'b0);

      // A poisoned write keeps EP
      tlp = make_write(BAR2 + off(32'h6200), 64, BAR_2, 620 + x);
      tlp.set_ep(1'b1);
      ep_round(x, "poisoned 64-byte write", tlp, 1'b1);
    end
    env.check(env.sb.pending() == 0, "every poisoned request matched the model");
  endtask

  // L1_HYST raised from old to 255 while side A's permit is high
  task hyst_round(int unsigned old);
    int unsigned waited;
    int unsigned start_count;
    int unsigned taken;
    int unsigned fell;
    int unsigned early;
    int unsigned rise;
    bit seen;

    // Settle at the old value with the permit high
    env.reg_write(0, REG_L1_HYST, 32'(old));
    env.drain(1000);
    await_permit(0, 400, waited);
    cycles(10, 0);
    env.check(env.ctrl[0].vif.l1_permit, $sformatf("side A permits L1 with L1_HYST %0d", old));

    // Write 255 and note the cycle the beat is taken
    say($sformatf("L1_HYST raised from %0d to 255 while side A permits L1", old));
    start_count = env.ctrl[0].rx_first[CLS_P];
    env.reg_write(0, REG_L1_HYST, 32'd255);
    seen = 1'b0;
    waited = 0;
    while (!seen && waited < 200) begin
      cycles(1, 0);
      waited++;
      seen = env.ctrl[0].rx_first[CLS_P] != start_count;
    end
    env.check(seen, "the L1_HYST write was taken");

    // Follow the permit from the cycle after the take
    taken = env.ctrl[0].cycle;
    fell = 0;
    early = 0;
    rise = 0;
    while (rise == 0 && env.ctrl[0].cycle < taken + 600) begin
      cycles(1, 0);
      if (!env.ctrl[0].vif.l1_permit && fell == 0) fell = env.ctrl[0].cycle - taken;
      if (env.ctrl[0].vif.l1_permit && fell != 0) begin
        if (env.ctrl[0].cycle - taken < 255) early++;
        else rise = env.ctrl[0].cycle - taken;
      end
    end
    env.check(fell != 0 && fell <= 4, $sformatf(
              "side A permit falls %0d cycles after the L1_HYST write is taken", fell));
    env.check(early == 0, $sformatf(
              "side A permit low for 255 cycles after the write of L1_HYST 255 (high in %0d cycles before that)",
              early));
    env.check(rise >= 255 && rise <= 255 + 64, $sformatf(
              "side A permit rises again %0d cycles after the write (255 to 319 expected)", rise));
  endtask

  // L1_HYST raised while the permit is high waits for the new idle count
  task test_l1_hyst_raise();
    setup(1'b0);
    for (int unsigned old = 0; old < 4; old++) hyst_round(old);
    env.reg_write(0, REG_L1_HYST, 32'd32);
    env.drain();
    env.check(env.sb.pending() == 0, "every register write matched the model");
  endtask

  // One side's permit at power-up while the other side's clock has not started. Side B is
  // the stopped side unless +UNCLOCKED_SIDE=0 names side A.
  task test_l1_peer_unclocked();
    int x;
    int y;
    int unsigned waited;
    int unsigned high;
    string names[2] = '{"A", "B"};
    if (!$value$plusargs("UNCLOCKED_SIDE=%d", x)) x = 1;
    y = 1 - x;
    env.check(!started, "the test runs first in its simulation, from power-up");
    if (started) return;

    // Power up with x's clock stopped and its reset held
    say($sformatf("side %s clock stopped and reset held from power-up, side %s released alone",
                  names[x], names[y]));
    env.ctrl[x].vif.clk_run = 1'b0;
    for (int s = 0; s < 2; s++) begin
      env.ctrl[s].drive_idle();
      env.ctrl[s].vif.rst_n = 1'b1;
    end
    #0.2;
    for (int s = 0; s < 2; s++) env.ctrl[s].vif.rst_n = 1'b0;
    env.set_cfg(0, 16'h0100);
    env.set_cfg(1, 16'h0200);
    cycles(8, y);
    env.ctrl[y].vif.rst_n = 1'b1;
    while (env.ctrl[y].vif.rst) cycles(1, y);
    cycles(4, y);
    env.start();
    started = 1'b1;
    env.check(env.ctrl[x].vif.rst && env.ctrl[x].cycle == 0, $sformatf(
              "side %s internal reset asserted and its clock never ran", names[x]));
    env.model.side[x].in_reset = 1'b1;

    // Configure the running side and leave it idle in L0
    env.configure(y);
    settle(y, 2000);
    env.check(env.ctrl[y].rx_idle() && env.ctrl[y].link == LINK_L0, $sformatf(
              "side %s configured, idle and in L0", names[y]));
    await_permit(y, 32 + 400, waited);
    high = 0;
    for (int n = 0; n < 200; n++) begin
      cycles(1, y);
      if (env.ctrl[y].vif.l1_permit) high++;
    end
    env.check(high == 200, $sformatf(
              "side %s permits L1 while side %s's clock has not started (high in %0d of the 200 cycles after a wait of %0d, L1_HYST %0d)",
              names[y], names[x], high, waited, env.model.side[y].l1_hyst));

    // Start the stopped side and check clean traffic
    restart_side(x);
  endtask

// Top-level tests: reads refused as the far link goes down
// Included in the body of class bn_tests.

  // A read from side A that may leave at side B or be refused, and is owed exactly one
  // UR completion either way, because side B's completer holds every read it gets
  function void refusal_read(logic [63:0] address, int unsigned size);
    bn_tlp tlp;
    bn_pred pred;
    tlp  = make_read(0, address, size, BAR_2);
    pred = env.model.predict(0, tlp);
    env.check(pred.route == ROUTE_FWD, "read toward side B is forwarded while its link is up");
    pred.optional = 1'b1;
    env.sb.add(pred);
    env.expect_owed(0, tlp, CPL_UR);
    env.ctrl[0].send(tlp);
  endfunction

  // Open expectations that are not optional
  function int unsigned refusal_open();
    int unsigned count;
    count = 0;
    for (int s = 0; s < 2; s++) begin
      foreach (env.sb.exp_p[s][i]) count += !env.sb.exp_p[s][i].optional;
      foreach (env.sb.exp_np[s][i]) count += !env.sb.exp_np[s][i].optional;
      foreach (env.sb.exp_cpl[s][key]) foreach (env.sb.exp_cpl[s][key][i])
        count += !env.sb.exp_cpl[s][key][i].optional;
    end
    return count;
  endfunction

  // Reads admitted at side A while side B's link goes down and side A's completion port is
  // stalled. Side B's NP ready is held low, so the NP queue toward B is full and more reads
  // wait at A. Side B then takes reads for a few cycles, which returns NP slots to side A,
  // and its link goes down 0 to 11 cycles later, so that A admits reads in the cycles in
  // which the returned slots and the link state cross into its domain. Every read must get
  // one UR completion once A's completion port runs again.
  task test_refusal_window();
    int unsigned depth;
    int unsigned extra;
    int unsigned issued;
    int unsigned pulse;
    int unsigned waited;
    int unsigned sent;
    int unsigned taken_before;
    int unsigned admitted;
    int unsigned left_at_b;
    int unsigned refused_most;
    int unsigned window_most;
    int unsigned before_down;
    int unsigned refused_before;
    setup();
    depth = env.np_depth;
    refused_most = 0;
    window_most = 0;

    // Shorten the timeout, so that the tags flushed in each round leave their quarantine
    for (int s = 0; s < 2; s++) env.reg_write(s, REG_CPL_TIMEOUT, 1024);
    env.drain();
    env.sb.optional_err[0][ERR_UR] = 1'b1;
    for (int round = 0; round < 24; round++) begin
      extra  = depth * (round % 3);
      issued = (round >= 12) ? 3 : 0;
      pulse  = 2 + round % 4;
      say($sformatf(
          "round %0d: %0d reads toward side B, %0d outstanding on its link, B's NP ready high for %0d cycles and its link down %0d cycles later",
          round, depth + extra, issued, pulse, round % 12));
      sent = 0;
      env.completer_on[1] = 1'b0;

      // Reads outstanding on side B's link, which its link-down flush owes a UR completion
      if (issued > 0) begin
        env.ctrl[1].tx_ready_pct[1] = 100;
        for (int k = 0; k < issued; k++) refusal_read(BAR2 + off(32'h1_0000 * round + 64 * k), 64);
        sent += issued;
        waited = 0;
        while (env.held_reads[1].size() < issued && waited < 2000) begin
          cycles(1, 1);
          waited++;
        end
        env.check(env.held_reads[1].size() == issued, $sformatf(
                  "round %0d: %0d reads outstanding on side B's link", round, issued));
      end

      // Fill the NP queue toward side B and leave reads waiting at side A
      env.ctrl[1].tx_ready_pct[1] = 0;
      env.ctrl[0].tx_ready_pct[2] = 0;
      cycles(4, 1);
      taken_before = env.ctrl[0].rx_first[CLS_NP];
      left_at_b = env.ctrl[1].tx_first[CLS_NP];
      for (int k = 0; k < depth + extra; k++)
      refusal_read(BAR2 + off(32'h1_0000 * round + 32'h2000 + 128 * k), 4 * (1 + k % 16));
      sent += depth + extra;
      waited = 0;
      while (waited < 400 && !(env.ctrl[0].rx_queue.size() == 0 && !env.ctrl[0].rx_presenting)) begin
        cycles(1, 0);
        waited++;
      end
      admitted = env.ctrl[0].rx_first[CLS_NP] - taken_before;
      say($sformatf("round %0d: side A admitted %0d of %0d reads, NP ready %0b", round, admitted,
                    depth + extra, env.ctrl[0].vif.rx_np_ready));

      // Let side B take reads for a few cycles, then take its link down
      @(posedge env.ctrl[1].vif.clk);
      env.ctrl[1].tx_ready_pct[1] = 100;
      cycles(pulse, 1);
      env.ctrl[1].tx_ready_pct[1] = 0;
      cycles(round % 12, 1);
      before_down = env.ctrl[0].rx_first[CLS_NP] - taken_before;
      refused_before = env.sb.optional_seen[0];
      env.model.side[1].link = LINK_DOWN;
      env.ctrl[1].set_link(LINK_DOWN);
      cycles(400, 0);
      admitted = env.ctrl[0].rx_first[CLS_NP] - taken_before;
      say($sformatf(
          "round %0d: side B took %0d reads before its link went down, side A took %0d of %0d, %0d still wait at A",
          round, env.ctrl[1].tx_first[CLS_NP] - left_at_b, admitted, depth + extra,
          env.ctrl[0].rx_queue.size() + env.ctrl[0].rx_presenting));

      // Run side A's completion port again and wait for every owed completion
      env.ctrl[0].tx_ready_pct[2] = 100;
      waited = 0;
      while (waited < 6000 && (refusal_open() > 0 || !env.ctrl[0].rx_idle())) begin
        cycles(1, 0);
        waited++;
      end
      env.check(refusal_open() == 0 && env.ctrl[0].rx_idle(), $sformatf(
                "round %0d: every one of %0d reads got its completion, %0d cycles after side A's completion port ran again (%0d open)",
                round, sent, waited, refusal_open()));
      say($sformatf("round %0d: %0d reads taken at side A before the link went down and %0d after, %0d UR reports at A",
                    round, before_down, admitted - before_down,
                    env.sb.optional_seen[0] - refused_before));
      if (before_down > refused_most) refused_most = before_down;
      if (admitted - before_down > window_most) window_most = admitted - before_down;

      // Bring the link back and forget the reads side B held
      env.sb.forget_optional();
      env.held_reads[1].delete();
      env.model.read_by_tag[1].delete();
      env.model.side[1].link = LINK_L0;
      env.ctrl[1].set_link(LINK_L0);
      env.ctrl[1].tx_ready_pct[1] = 100;
      env.completer_on[1] = 1'b1;
      cycles(200, 1);

      // The port carries reads again
      for (int k = 0; k < 2; k++) void'(env.read(0, BAR2 + off(32'h40_0000 + 256 * k), 256, BAR_2));
      env.drain(6000);
      env.check(env.sb.pending() == 0, $sformatf("round %0d: reads after the link returned completed",
                                                 round));
    end
    env.sb.optional_err[0].delete();
    say($sformatf(
        "at most %0d reads of one round taken at side A before side B's link went down and %0d after it, NP_DEPTH %0d",
        refused_most, window_most, depth));
  endtask

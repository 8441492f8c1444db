// Top-level tests: reads refused as the far link goes down
// Included in the body of class bn_tests.

  // A read from side x that may leave at side y or be refused, and is owed exactly one
  // UR completion either way, because side y's completer holds every read it gets
  function void refusal_read(int x, logic [63:0] address, int unsigned size);
    bn_tlp tlp;
    bn_pred pred;
    tlp  = make_read(x, address, size, BAR_2);
    pred = env.model.predict(x, tlp);
    env.check(pred.route == ROUTE_FWD, "read toward the far side is forwarded while its link is up");
    pred.optional = 1'b1;
    env.sb.add(pred);
    env.expect_owed(x, tlp, CPL_UR);
    env.ctrl[x].send(tlp);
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

  task test_refusal_window();
    refusal_window(0);
  endtask

  task test_refusal_window_ba();
    refusal_window(1);
  endtask

  // Reads admitted at side x while side y's link goes down and side x's completion port is
  // stalled. Side y's NP ready is held low, so the NP queue toward y is full and more reads
  // wait at x. Side y then takes reads for a few cycles, which returns NP slots to side x,
  // and its link goes down 0 to 11 cycles later, so that x admits reads in the cycles in
  // which the returned slots and the link state cross into its domain. Every read must get
  // one UR completion once x's completion port runs again.
  task refusal_window(int x);
    int y;
    string near;
    string far;
    int unsigned depth;
    int unsigned extra;
    int unsigned issued;
    int unsigned pulse;
    int unsigned waited;
    int unsigned sent;
    int unsigned taken_before;
    int unsigned admitted;
    int unsigned left_at_far;
    int unsigned refused_most;
    int unsigned window_most;
    int unsigned before_down;
    int unsigned refused_before;
    y = 1 - x;
    near = x == 0 ? "A" : "B";
    far = y == 0 ? "A" : "B";
    setup();
    depth = env.np_depth;
    refused_most = 0;
    window_most = 0;
    say($sformatf("reads from side %s toward side %s, NP_DEPTH %0d, clocks %.3f and %.3f ns", near,
                  far, depth, env.ctrl[0].period_ns, env.ctrl[1].period_ns));

    // Shorten the timeout, so that the tags flushed in each round leave their quarantine
    for (int s = 0; s < 2; s++) env.reg_write(s, REG_CPL_TIMEOUT, 1024);
    env.drain();
    env.sb.optional_err[x][ERR_UR] = 1'b1;
    for (int round = 0; round < 24; round++) begin
      extra  = depth * (round % 3);
      issued = (round >= 12) ? 3 : 0;
      pulse  = 2 + round % 4;
      say($sformatf(
          "round %0d: %0d reads toward side %s, %0d outstanding on its link, %s's NP ready high for %0d cycles and its link down %0d cycles later",
          round, depth + extra, far, issued, far, pulse, round % 12));
      sent = 0;
      env.completer_on[y] = 1'b0;

      // Reads outstanding on side y's link, which its link-down flush owes a UR completion
      if (issued > 0) begin
        env.ctrl[y].tx_ready_pct[1] = 100;
        for (int k = 0; k < issued; k++)
        refusal_read(x, BAR2 + off(32'h1_0000 * round + 64 * k), 64);
        sent += issued;
        waited = 0;
        while (env.held_reads[y].size() < issued && waited < 2000) begin
          cycles(1, y);
          waited++;
        end
        env.check(env.held_reads[y].size() == issued, $sformatf(
                  "round %0d: %0d reads outstanding on side %s's link", round, issued, far));
      end

      // Fill the NP queue toward side y and leave reads waiting at side x
      env.ctrl[y].tx_ready_pct[1] = 0;
      env.ctrl[x].tx_ready_pct[2] = 0;
      cycles(4, y);
      taken_before = env.ctrl[x].rx_first[CLS_NP];
      left_at_far = env.ctrl[y].tx_first[CLS_NP];
      for (int k = 0; k < depth + extra; k++)
      refusal_read(x, BAR2 + off(32'h1_0000 * round + 32'h2000 + 128 * k), 4 * (1 + k % 16));
      sent += depth + extra;
      waited = 0;
      while (waited < 400 && !env.ctrl[x].rx_idle()) begin
        cycles(1, x);
        waited++;
      end
      admitted = env.ctrl[x].rx_first[CLS_NP] - taken_before;
      say($sformatf("round %0d: side %s admitted %0d of %0d reads, NP ready %0b", round, near,
                    admitted, depth + extra, env.ctrl[x].vif.rx_np_ready));

      // Let side y take reads for a few cycles, then take its link down
      @(posedge env.ctrl[y].vif.clk);
      env.ctrl[y].tx_ready_pct[1] = 100;
      cycles(pulse, y);
      env.ctrl[y].tx_ready_pct[1] = 0;
      cycles(round % 12, y);
      before_down = env.ctrl[x].rx_first[CLS_NP] - taken_before;
      refused_before = env.sb.optional_seen[x];
      env.model.side[y].link = LINK_DOWN;
      env.ctrl[y].set_link(LINK_DOWN);
      cycles(400, x);
      admitted = env.ctrl[x].rx_first[CLS_NP] - taken_before;
      say($sformatf(
          "round %0d: side %s took %0d reads before its link went down, side %s took %0d of %0d, %0d still wait at %s",
          round, far, env.ctrl[y].tx_first[CLS_NP] - left_at_far, near, admitted, depth + extra,
          env.ctrl[x].rx_queue.size() + env.ctrl[x].rx_presenting, near));

      // Run side x's completion port again and wait for every owed completion
      env.ctrl[x].tx_ready_pct[2] = 100;
      waited = 0;
      while (waited < 6000 && (refusal_open() > 0 || !env.ctrl[x].rx_idle())) begin
        cycles(1, x);
        waited++;
      end
      env.check(refusal_open() == 0 && env.ctrl[x].rx_idle(), $sformatf(
                "round %0d: every one of %0d reads got its completion, %0d cycles after side %s's completion port ran again (%0d open)",
                round, sent, waited, near, refusal_open()));
      say($sformatf("round %0d: %0d reads taken at side %s before the link went down and %0d after, %0d UR reports at %s",
                    round, before_down, near, admitted - before_down,
                    env.sb.optional_seen[x] - refused_before, near));
      if (before_down > refused_most) refused_most = before_down;
      if (admitted - before_down > window_most) window_most = admitted - before_down;

      // Bring the link back and forget the reads side y held
      env.sb.forget_optional();
      env.held_reads[y].delete();
      env.model.read_by_tag[y].delete();
      env.model.side[y].link = LINK_L0;
      env.ctrl[y].set_link(LINK_L0);
      env.ctrl[y].tx_ready_pct[1] = 100;
      env.completer_on[y] = 1'b1;
      cycles(200, y);

      // The port carries reads again
      for (int k = 0; k < 2; k++) void'(env.read(x, BAR2 + off(32'h40_0000 + 256 * k), 256, BAR_2));
      env.drain(6000);
      env.check(env.sb.pending() == 0, $sformatf("round %0d: reads after the link returned completed",
                                                 round));
    end
    env.sb.optional_err[x].delete();
    say($sformatf(
        "at most %0d reads of one round taken at side %s before side %s's link went down and %0d after it, NP_DEPTH %0d",
        refused_most, near, far, window_most, depth));
  endtask

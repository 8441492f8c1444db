// Top-level tests: reset of one side while the other side's clock is stopped
// Included in the body of class bn_tests.

  // Requester key of a read, as its completions carry it
  static function int unsigned read_key(bn_tlp request);
    return {hdr_req_id(request.hdr), 6'd0, hdr_req_tag(request.hdr)};
  endfunction

  // Whether side x's ports are between TLPs, or inside one, at the edge just past
  function bit ports_between(int x);
    return !env.ctrl[x].tx_in_tlp && !(env.ctrl[x].rx_presenting && env.ctrl[x].rx_beat > 0);
  endfunction

  function bit ports_inside(int x, bit both);
    bit rx_inside;
    rx_inside = env.ctrl[x].rx_presenting && env.ctrl[x].rx_beat > 0;
    return env.ctrl[x].tx_in_tlp && (rx_inside || !both);
  endfunction

  // Wait on side x's clock for the chosen point, then stop the clock low before its next edge
  task stop_clock_at(int x, bit mid_tlp);
    int y;
    int unsigned waited;
    bit found;
    y = 1 - x;
    waited = 0;
    found = 1'b0;
    while (!found && waited < 4000) begin
      @(posedge env.ctrl[x].vif.clk);
      #0.1;
      waited++;
      if (waited < 100 || !owes_cpl(y) || env.sb.exp_p[x].size() == 0) continue;
      if (mid_tlp) found = ports_inside(x, waited < 2000);
      else found = ports_between(x);
    end
    env.ctrl[x].vif.clk_run = 1'b0;
    say($sformatf("side %0d clock stopped after %0d cycles: transmit %s, receive %s", x, waited,
                  env.ctrl[x].tx_in_tlp ? "inside a TLP" : "between TLPs",
                  env.ctrl[x].rx_presenting && env.ctrl[x].rx_beat > 0 ?
                  $sformatf("at beat %0d", env.ctrl[x].rx_beat) : "between TLPs"));
    if (mid_tlp)
      env.check(env.ctrl[x].tx_in_tlp, $sformatf(
                "side %0d transmit port is inside a multi-beat TLP as its clock stops", x));
    else
      env.check(ports_between(x), $sformatf("side %0d ports are between TLPs as its clock stops", x));
    env.check(owes_cpl(y) && env.sb.exp_p[x].size() > 0, $sformatf(
              "writes toward side %0d and completions at side %0d still in flight", x, y));
  endtask

  // Wait on side s's clock until none of the given predictions waits, or a cycle budget ends
  task await_preds(int s, bn_pred preds[$], int unsigned max_cycles);
    int unsigned waited;
    bit open;
    waited = 0;
    open = 1'b1;
    while (open && waited < max_cycles) begin
      cycles(1, s);
      waited++;
      open = 1'b0;
      foreach (preds[i]) if (waiting(preds[i])) open = 1'b1;
    end
    cycles(20, s);
  endtask

  // Side y's traffic while side x's clock is still stopped, after y's reset has ended
  task held_peer_phase(int y);
    int x;
    bn_pred pred;
    bn_pred preds[$];
    string names[$];
    x = 1 - y;
    say($sformatf("side %0d configured and accessed while side %0d is stopped", y, x));
    env.configure(y);
    env.reg_write(y, REG_SPAD + 13'd16, 32'h5700_0000 + 32'(y));
    preds.push_back(env.reg_read(y, REG_SPAD + 13'd16));
    names.push_back("local scratchpad read");
    preds.push_back(env.reg_read(y, REG_ID));
    names.push_back("ID register read");
    for (int k = 0; k < 3; k++) begin
      pred = env.write(y, BAR2 + off(32'h5000 + 512 * k), 512, BAR_2, 700 + k);
      env.check(pred.route == ROUTE_DROP && pred.err_kind == ERR_PEER_DROP,
                "model drops a write toward the stopped side with ERR_PEER_DROP");
      preds.push_back(pred);
      names.push_back("write toward the stopped side");
      pred = env.read(y, seg_address(y, 1, 256 * k), 256, BAR_4);
      env.check(pred.route == ROUTE_GEN_UR, "model refuses a read toward the stopped side with UR");
      preds.push_back(pred);
      names.push_back("read toward the stopped side");
    end
    preds.push_back(env.reg_read(y, REG_PEER_SPAD + 13'd4));
    names.push_back("peer scratchpad read");
    await_preds(y, preds, 4000);
    foreach (preds[i])
      env.check(!waiting(preds[i]), $sformatf("side %0d %s ends as specified while side %0d is stopped",
                                             y, names[i], x));
    env.check(env.ctrl[y].rx_idle(), $sformatf("side %0d took every TLP while side %0d is stopped",
                                               y, x));
  endtask

  // Side y reset from start to end while side x's clock is stopped under traffic, then x restarts
  task stopped_reset_round(int x, bit mid_tlp, int round);
    int y;
    int unsigned edges;
    int unsigned cut_before;
    int unsigned taken_before;
    int unsigned waited;
    int unsigned stop_seen[2];
    bn_tlp late[$];
    bn_pred late_preds[$];
    bn_tlp orphan_cpls[$];
    bit late_part[int unsigned][int unsigned];
    bit stale_key[2][int unsigned];
    bn_pred pred;
    bn_pred reg_first;
    bn_tlp reg_tlp;
    int unsigned saved_count[2];
    bit saved_had_last[2];
    int unsigned saved_last[2];
    bn_pred forwarded[2];
    bn_pred dropped[2];
    bn_tlp first_write[2];
    int unsigned ends[int unsigned];
    int unsigned bytes[int unsigned];
    int unsigned late_seen;
    int unsigned stale_seen;
    int unsigned duplicates;
    int unsigned owed_after;
    int unsigned keys[$];
    y = 1 - x;
    owed_after = 0;
    say($sformatf("round %0d: side %0d clock stops %s, side %0d is reset meanwhile", round, x,
                  mid_tlp ? "inside a TLP" : "between TLPs", y));
    env.drain();

    // Start multi-beat writes and reads both ways with slow completers
    for (int s = 0; s < 2; s++) begin
      env.ctrl[s].tx_ready_pct = '{60, 60, 60};
      env.completer_latency[s] = 1000.0;
    end
    watch_cpls();
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < 8; k++) begin
        pred = env.read(s, BAR4 + off(512 * k), 512, BAR_4);
        stale_key[s][read_key(pred.request)] = 1'b1;
      end
    end
    for (int k = 0; k < 40; k++) begin
      for (int s = 0; s < 2; s++)
        void'(env.write(s, BAR2 + off(512 * (k % 32)), 512, BAR_2, 4000 + 128 * round + 2 * k + s));
    end

    // Stop side x's clock at the chosen point
    stop_clock_at(x, mid_tlp);
    edges = env.ctrl[x].cycle;
    cut_before = env.ctrl[x].tx_cut;
    cycles(20, y);

    // Reset side y just after an edge, so a TLP taken on that edge is not lost to the flush.
    // Completions y's completer still owes arrive after the release, for tags that the reset
    // quarantined, and must never reach x.
    #0.3;
    say($sformatf("side %0d reset while side %0d is stopped", y, x));
    env.sb.lossy = '{1, 1};
    env.ctrl[y].vif.rst_n = 1'b0;
    env.ctrl[y].abort_rx();
    foreach (env.ctrl[y].rx_queue[i])
      if (env.ctrl[y].rx_queue[i].cls() == CLS_CPL) late.push_back(env.ctrl[y].rx_queue[i]);
    env.ctrl[y].rx_queue.delete();
    late_preds.delete();
    foreach (late[i]) begin
      foreach (env.sb.exp_cpl[x][key]) begin
        foreach (env.sb.exp_cpl[x][key][j]) begin
          if (env.sb.exp_cpl[x][key][j].request == late[i]) late_preds.push_back(env.sb.exp_cpl[x][key][j]);
        end
      end
    end
    foreach (late_preds[i]) begin
      late_part[bn_scoreboard::cpl_key(late_preds[i].out.hdr)][int'(cpl_byte_count(late_preds[i].out.hdr))] = 1'b1;
      env.sb.withdraw(late_preds[i]);
    end

    // Keep the completions queued at x, which end orphaned reads of y, and drop x's requests
    // not yet taken, whose outcome depends on when the handshake ends. A first beat already
    // presented is withdrawn, which x sees at its next edge.
    if (env.ctrl[x].rx_presenting && env.ctrl[x].rx_beat == 0) begin
      if (env.ctrl[x].rx_cur.cls() == CLS_CPL) orphan_cpls.push_back(env.ctrl[x].rx_cur);
      env.ctrl[x].abort_rx();
    end
    foreach (env.ctrl[x].rx_queue[i]) begin
      if (env.ctrl[x].rx_queue[i].cls() == CLS_CPL) orphan_cpls.push_back(env.ctrl[x].rx_queue[i]);
    end
    env.ctrl[x].rx_queue = orphan_cpls;
    restart_credits(y);
    env.model.side[y].reset();
    env.model.side[y].in_reset = 1'b1;
    env.sb.flush(y);
    cycles(24, y);
    stop_seen[y] = cpl_seen[y].size();
    env.ctrl[y].vif.rst_n = 1'b1;
    waited = 0;
    while (env.ctrl[y].vif.rst && waited < 10) begin
      cycles(1, y);
      waited++;
    end
    env.check(!env.ctrl[y].vif.rst, $sformatf("side %0d left reset with side %0d stopped", y, x));
    env.model.side[y].in_reset = 1'b0;
    env.model.side[y].peer_held = 1'b1;
    foreach (late[i]) env.ctrl[y].rx_queue.push_back(late[i]);
    say($sformatf("%0d late completions sent at side %0d, %0d completions for orphaned reads queued at side %0d",
                  late.size(), y, orphan_cpls.size(), x));

    // Serve side y alone while x stays stopped
    held_peer_phase(y);
    env.check(env.ctrl[x].cycle == edges, $sformatf("side %0d clock made no edge while stopped (%0d)", x,
                                                  env.ctrl[x].cycle - edges));

    // Restart x with a register read at x and a write each way right behind it
    env.model.side[y].peer_held = 1'b0;
    reg_tlp = make_read(x, BAR0 + off(int'(REG_SPAD) + 16), 4, BAR_0);
    reg_first = expect_only(x, reg_tlp);
    for (int s = 0; s < 2; s++) begin
      first_write[s] = make_write(BAR2 + off(32'h7000), 256, BAR_2, 800 + 2 * round + s);
      expect_either(s, first_write[s], forwarded[s], dropped[s]);
      saved_count[s] = either_count;
      saved_had_last[s] = either_had_last;
      saved_last[s] = either_last;
    end
    env.ctrl[x].rx_queue.push_front(first_write[x]);
    env.ctrl[x].rx_queue.push_front(reg_tlp);
    env.ctrl[y].rx_queue.push_back(first_write[y]);
    stop_seen[x] = cpl_seen[x].size();
    taken_before = env.ctrl[x].tx_first[CLS_P] + env.ctrl[x].tx_first[CLS_NP]
        + env.ctrl[x].tx_first[CLS_CPL];
    say($sformatf("side %0d clock restarts", x));
    env.ctrl[x].vif.clk_run = 1'b1;

    // The transmit port of x finishes the TLP it had started and cuts nothing
    waited = 0;
    while (env.ctrl[x].tx_in_tlp && waited < 200) begin
      cycles(1, x);
      waited++;
    end
    env.check(!env.ctrl[x].tx_in_tlp && env.ctrl[x].tx_cut == cut_before, $sformatf(
              "side %0d transmit port ended its TLP whole after the restart (%0d cycles, %0d cut)", x,
              waited, env.ctrl[x].tx_cut - cut_before));
    cycles(1500, x);

    // Check the accesses after the restart
    env.check(!waiting(reg_first), $sformatf("side %0d register read after the restart is served", x));
    for (int s = 0; s < 2; s++) begin
      either_count = saved_count[s];
      either_had_last = saved_had_last[s];
      either_last = saved_last[s];
      resolve_either(s, first_write[s], forwarded[s], dropped[s]);
    end
    env.check(env.ctrl[x].rx_idle() && env.ctrl[y].rx_idle(), $sformatf(
              "both sides took every TLP after the restart (%0d and %0d left)",
              env.ctrl[x].rx_queue.size() + env.ctrl[x].rx_presenting,
              env.ctrl[y].rx_queue.size() + env.ctrl[y].rx_presenting));
    say($sformatf("side %0d sent %0d TLPs after its restart", x, env.ctrl[x].tx_first[CLS_P]
                  + env.ctrl[x].tx_first[CLS_NP] + env.ctrl[x].tx_first[CLS_CPL] - taken_before));
    cpl_watch_on = 1'b0;

    // No completion for a read of y from before its reset reaches y
    stale_seen = 0;
    for (int i = stop_seen[y]; i < cpl_seen[y].size(); i++) begin
      if (stale_key[y].exists(bn_scoreboard::cpl_key(cpl_seen[y][i].hdr))) begin
        say($sformatf("side %0d stale completion %s", y, cpl_seen[y][i].describe()));
        stale_seen++;
      end
    end
    env.check(stale_seen == 0, $sformatf(
              "no completion for a read from before its reset reached side %0d (%0d did)", y,
              stale_seen));

    // No late completion reaches x, and no read of x ends twice or takes too many bytes
    late_seen = 0;
    foreach (cpl_seen[x][i]) begin
      int unsigned key;
      key = bn_scoreboard::cpl_key(cpl_seen[x][i].hdr);
      if (!stale_key[x].exists(key)) continue;
      if (i >= stop_seen[x]) owed_after++;
      if (cpl_status(cpl_seen[x][i].hdr) == CPL_SC && late_part.exists(key)
          && late_part[key].exists(int'(cpl_byte_count(cpl_seen[x][i].hdr)))) begin
        say($sformatf("side %0d late completion %s", x, cpl_seen[x][i].describe()));
        late_seen++;
      end
      if (!ends.exists(key)) begin
        ends[key]  = 0;
        bytes[key] = 0;
      end
      if (bn_scoreboard::cpl_ends_read(cpl_seen[x][i].hdr)) ends[key]++;
      bytes[key] += cpl_seen[x][i].payload.size();
    end
    env.check(late_seen == 0, $sformatf(
              "no completion that side %0d took after its reset reached side %0d (%0d did)", y, x,
              late_seen));
    duplicates = 0;
    foreach (ends[key]) begin
      if (ends[key] > 1 || bytes[key] > 512) begin
        say($sformatf("read %08x of side %0d ended %0d times with %0d bytes", key, x, ends[key],
                      bytes[key]));
        duplicates++;
      end
    end
    env.check(duplicates == 0, $sformatf(
              "every read of side %0d from before the stop ended at most once, within its length", x));
    keys.delete();
    foreach (stale_key[x][key]) if (!ends.exists(key) || ends[key] == 0) keys.push_back(key);
    say($sformatf("side %0d: %0d completions for its reads after the restart, %0d reads lost with side %0d",
                  x, owed_after, keys.size(), y));

    // Forget what the reset lost, then check clean traffic both ways
    env.drain(3000);
    env.sb.flush(0);
    env.sb.flush(1);
    env.sb.lossy = '{0, 0};
    for (int s = 0; s < 2; s++) begin
      env.ctrl[s].tx_ready_pct = '{100, 100, 100};
      env.completer_latency[s] = 200.0;
      env.sb.delivered_p[s] = env.model.p_count[s];
      env.model.side[s].in_reset = 1'b0;
      env.model.side[s].peer_held = 1'b0;
    end
    env.wait_quarantine();
    say("clean traffic both ways after the restart");
    for (int k = 0; k < 12; k++) begin
      for (int s = 0; s < 2; s++) begin
        void'(env.write(s, BAR2 + off(512 * k), 512 - 64 * (k % 4), BAR_2, 5000 + 64 * round + 2 * k + s));
        void'(env.read(s, seg_address(s, 1 + k % 3, 256 * k), 256, BAR_4));
      end
    end
    env.reg_write(x, REG_PEER_SPAD + 13'd8, 32'h7a7a_0000 + 32'(round));
    void'(env.reg_read(x, REG_PEER_SPAD + 13'd8));
    void'(env.reg_read(y, REG_PEER_SPAD + 13'd8));
    env.drain(20000);
    env.check(env.sb.pending() == 0, $sformatf("traffic after round %0d is exact", round));
  endtask

  task test_stopped_reset();
    setup();
    for (int round = 0; round < 4; round++) stopped_reset_round(round < 2 ? 0 : 1, round % 2, round);
  endtask

  // Reset side y with nothing in flight and wait for its release
  task reset_quiet(int y, int unsigned held_cycles);
    int unsigned waited;
    env.ctrl[y].vif.rst_n = 1'b0;
    env.ctrl[y].abort_rx();
    restart_credits(y);
    env.model.side[y].reset();
    env.model.side[y].in_reset = 1'b1;
    cycles(held_cycles, y);
    env.ctrl[y].vif.rst_n = 1'b1;
    waited = 0;
    while (env.ctrl[y].vif.rst && waited < 10) begin
      cycles(1, y);
      waited++;
    end
    env.check(!env.ctrl[y].vif.rst, $sformatf("side %0d left reset", y));
    env.model.side[y].in_reset = 1'b0;
  endtask

  // Side x's clock stops the given number of its edges after a reset of side y ends, while x's
  // crossing halves are in their held-reset handshake. Y is reset again from start to end while
  // x is stopped, then x restarts and both directions must carry exact traffic.
  task stopped_handshake_round(int x, int unsigned offset, int round);
    int y;
    int unsigned edges;
    bn_tlp first_write[2];
    bn_pred forwarded[2];
    bn_pred dropped[2];
    int unsigned saved_count[2];
    bit saved_had_last[2];
    int unsigned saved_last[2];
    y = 1 - x;
    say($sformatf("round %0d: side %0d reset, side %0d clock stops %0d edges after its release",
                  round, y, x, offset));

    // Move the counts of both crossings away from zero
    for (int k = 0; k < 6; k++) begin
      for (int s = 0; s < 2; s++)
        void'(env.write(s, BAR2 + off(512 * k), 512, BAR_2, 6000 + 64 * round + 2 * k + s));
    end
    env.drain();
    env.check(env.sb.pending() == 0, $sformatf("traffic before round %0d is exact", round));

    // Start a handshake with a short reset of y and stop x inside it
    reset_quiet(y, 8);
    cycles(offset, x);
    #0.1;
    env.ctrl[x].vif.clk_run = 1'b0;
    edges = env.ctrl[x].cycle;

    // Reset y from start to end while x is stopped, and serve y alone
    cycles(20, y);
    say($sformatf("side %0d reset again while side %0d is stopped", y, x));
    reset_quiet(y, 24);
    env.model.side[y].peer_held = 1'b1;
    env.configure(y);
    cycles(300, y);
    env.check(env.ctrl[x].cycle == edges, $sformatf("side %0d clock made no edge while stopped (%0d)",
                                                  x, env.ctrl[x].cycle - edges));

    // Restart x with a write each way waiting
    env.model.side[y].peer_held = 1'b0;
    for (int s = 0; s < 2; s++) begin
      first_write[s] = make_write(BAR2 + off(32'h7000), 256, BAR_2, 900 + 2 * round + s);
      expect_either(s, first_write[s], forwarded[s], dropped[s]);
      saved_count[s] = either_count;
      saved_had_last[s] = either_had_last;
      saved_last[s] = either_last;
      env.ctrl[s].rx_queue.push_back(first_write[s]);
    end
    say($sformatf("side %0d clock restarts", x));
    env.ctrl[x].vif.clk_run = 1'b1;
    cycles(1500, x);
    for (int s = 0; s < 2; s++) begin
      either_count = saved_count[s];
      either_had_last = saved_had_last[s];
      either_last = saved_last[s];
      resolve_either(s, first_write[s], forwarded[s], dropped[s]);
    end
    env.check(env.ctrl[x].rx_idle() && env.ctrl[y].rx_idle(), $sformatf(
              "both sides took every TLP after the restart (%0d and %0d left)",
              env.ctrl[x].rx_queue.size() + env.ctrl[x].rx_presenting,
              env.ctrl[y].rx_queue.size() + env.ctrl[y].rx_presenting));

    // Check clean traffic both ways
    env.wait_quarantine();
    say("clean traffic both ways after the restart");
    for (int k = 0; k < 12; k++) begin
      for (int s = 0; s < 2; s++) begin
        void'(env.write(s, BAR2 + off(512 * k), 512 - 64 * (k % 4), BAR_2, 7000 + 64 * round + 2 * k + s));
        void'(env.read(s, seg_address(s, 1 + k % 3, 256 * k), 256, BAR_4));
      end
    end
    env.reg_write(x, REG_PEER_SPAD + 13'd8, 32'h7b7b_0000 + 32'(round));
    void'(env.reg_read(x, REG_PEER_SPAD + 13'd8));
    void'(env.reg_read(y, REG_PEER_SPAD + 13'd8));
    env.drain(20000);
    env.check(env.sb.pending() == 0, $sformatf("traffic after round %0d is exact", round));
  endtask

  // Sweep the stop over every step of the handshake, with each side stopped in turn
  task test_stopped_handshake();
    int round;
    setup();
    round = 0;
    for (int x = 1; x >= 0; x--) begin
      for (int unsigned offset = 0; offset < 16; offset++) begin
        stopped_handshake_round(x, offset, round);
        round++;
      end
    end
  endtask

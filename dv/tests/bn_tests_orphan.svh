// Top-level tests: Orphaned reads

  // A first beat taken at a port, in cycles of side x from cycle 0 of the round
  typedef struct {
    int cycle;
    logic [HDR_W-1:0] hdr;
  } orphan_beat_t;

  // A request of side x and the cycle its first beat was taken
  typedef struct {
    logic [HDR_W-1:0] hdr;
    int taken;
  } orphan_take_t;

  // Age tick of both sides during these tests. A discarded read's tag is quarantined for
  // 8 ticks, so a short tick gives it back within the round, and 7 ticks stay longer than a
  // held read waits for its credits.
  localparam int unsigned ORPHAN_TICK = 256;
  localparam int unsigned ORPHAN_QUIET = 2000;
  localparam int unsigned ORPHAN_IDLE = 50;

  // Watch of one round, counted in cycles of side x
  int orphan_x;
  int unsigned orphan_gen = 0;
  int orphan_cycle;
  int orphan_zero;
  int orphan_down_at;
  int orphan_up_at;
  orphan_take_t orphan_takes[$];
  orphan_beat_t orphan_y_np[$];
  orphan_beat_t orphan_y_p[$];
  orphan_beat_t orphan_x_cpl[$];
  int unsigned orphan_y_np_shown;
  int unsigned orphan_x_err;
  int unsigned orphan_msix;
  int unsigned orphan_adv[6];
  bit orphan_held[6];

  // Name of the round and the failures counted before it
  string orphan_round;
  int unsigned orphan_failures;

  task run_orphan(string name);
    case (name)
      "orphan_read": test_orphan_read();
      "orphan_bme": test_orphan_bme();
      "orphan_peer": test_orphan_peer();
      default: test_orphan_return();
    endcase
  endtask

  function string orphan_name(int s);
    return s == 0 ? "A" : "B";
  endfunction

  static function string orphan_dwords(logic [HDR_W-1:0] hdr);
    return $sformatf("%08x %08x %08x %08x", hdr[31:0], hdr[63:32], hdr[95:64], hdr[127:96]);
  endfunction

  // First beats of a port, listed only when their number is not the one expected
  function string orphan_list(orphan_beat_t beats[$], int unsigned expected);
    string text;
    text = "";
    if (beats.size() == expected) return text;
    foreach (beats[i]) text = {text, $sformatf("\n      cycle %0d: %s", beats[i].cycle,
                                                orphan_dwords(beats[i].hdr))};
    return text;
  endfunction

  // Local containment bound of side x in its cycles. The queue depths of the build come in
  // plusargs, with the testbench's defaults.
  function int unsigned orphan_bound();
    int unsigned p_hdr;
    int unsigned p_data;
    int unsigned cpl_hdr;
    int unsigned cpl_data;
    if (!$value$plusargs("P_HDR_DEPTH=%d", p_hdr)) p_hdr = 8;
    if (!$value$plusargs("P_DATA_BEATS=%d", p_data)) p_data = MAX_PAYLOAD_BYTES * 8 / DATA_W + 8;
    if (!$value$plusargs("CPL_HDR_DEPTH=%d", cpl_hdr)) cpl_hdr = 8;
    if (!$value$plusargs("CPL_DATA_BEATS=%d", cpl_data)) cpl_data = MAX_PAYLOAD_BYTES * 8 / DATA_W + 8;
    return p_data + p_hdr + cpl_data + cpl_hdr + env.np_depth + 16;
  endfunction

  // Freeze one credit limit of side y at its consumed count
  function void orphan_hold(int y, int kind);
    orphan_adv[kind] = env.ctrl[y].cred_adv[kind];
    orphan_held[kind] = 1'b1;
    env.ctrl[y].cred_delay = 32'h4000_0000;
    foreach (env.ctrl[y].cred_pending[i]) env.ctrl[y].cred_pending[i].due = 32'hffff_ffff;
    env.ctrl[y].cred_adv[kind] = env.ctrl[y].cred_out[kind];
  endfunction

  function void orphan_release(int y);
    foreach (orphan_held[kind]) begin
      if (orphan_held[kind]) env.ctrl[y].cred_adv[kind] = orphan_adv[kind];
      orphan_held[kind] = 1'b0;
    end
    foreach (env.ctrl[y].cred_pending[i]) env.ctrl[y].cred_pending[i].due = env.ctrl[y].cycle;
    env.ctrl[y].cred_delay = 20;
  endfunction

  // Sample side x's ports at each of its edges, as the bridge samples them
  task orphan_watch_x(int x, int unsigned gen);
    orphan_beat_t beat;
    while (gen == orphan_gen) begin
      @(posedge env.ctrl[x].vif.clk);
      if (gen != orphan_gen) break;
      orphan_cycle++;
      if (env.ctrl[x].vif.rx_np_valid && env.ctrl[x].vif.rx_np_ready && env.ctrl[x].vif.rx_sop)
      begin
        foreach (orphan_takes[i])
        if (orphan_takes[i].taken < 0 && orphan_takes[i].hdr == env.ctrl[x].vif.rx_hdr)
          orphan_takes[i].taken = orphan_cycle;
      end
      if (orphan_down_at < 0 && env.ctrl[x].vif.link_state == LINK_DOWN)
        orphan_down_at = orphan_cycle;
      if (orphan_down_at >= 0 && orphan_up_at < 0 && env.ctrl[x].vif.link_state == LINK_L0)
        orphan_up_at = orphan_cycle;
      if (env.ctrl[x].vif.tx_cpl_valid && env.ctrl[x].vif.tx_cpl_ready && env.ctrl[x].vif.tx_sop)
      begin
        beat.cycle = orphan_cycle - orphan_zero;
        beat.hdr = env.ctrl[x].vif.tx_hdr;
        orphan_x_cpl.push_back(beat);
      end
      if (env.ctrl[x].vif.err_valid) orphan_x_err++;
    end
  endtask

  // Log the requests taken at side y's transmit port
  task orphan_watch_y(int y, int unsigned gen);
    orphan_beat_t beat;
    while (gen == orphan_gen) begin
      @(posedge env.ctrl[y].vif.clk);
      if (gen != orphan_gen) break;
      if (env.ctrl[y].vif.rst || !env.ctrl[y].vif.tx_sop) continue;
      beat.cycle = orphan_cycle - orphan_zero;
      beat.hdr = env.ctrl[y].vif.tx_hdr;
      if (env.ctrl[y].vif.tx_np_valid) orphan_y_np_shown++;
      if (env.ctrl[y].vif.tx_np_valid && env.ctrl[y].vif.tx_np_ready) orphan_y_np.push_back(beat);
      if (env.ctrl[y].vif.tx_p_valid && env.ctrl[y].vif.tx_p_ready) orphan_y_p.push_back(beat);
    end
  endtask

  // Step to 0.1 ns after side x's next edge. A change handed to a controller there is driven
  // at the following edge and sampled by the bridge at the one after.
  task orphan_step();
    @(posedge env.ctrl[orphan_x].vif.clk);
    #0.1;
  endtask

  task orphan_until(int cycle);
    while (orphan_cycle < cycle) orphan_step();
  endtask

  // Hand a request over so that its first beat is taken in the given cycle
  task orphan_present(bn_tlp tlp, int cycle, bit expected);
    orphan_take_t take;
    orphan_until(cycle - 2);
    take.hdr = tlp.hdr;
    take.taken = -1;
    orphan_takes.push_back(take);
    if (expected) void'(env.send(orphan_x, tlp));
    else env.ctrl[orphan_x].send(tlp);
  endtask

  // Change side x's link state so that it shows from the given cycle
  task orphan_link(bn_link_e state, int cycle);
    orphan_until(cycle - 2);
    env.model.side[orphan_x].link = state;
    env.ctrl[orphan_x].set_link(state);
  endtask

  function void orphan_taken_at(int index, int cycle, string what);
    int taken;
    taken = orphan_takes[index].taken;
    env.check(taken == cycle, $sformatf("%s taken at side %s in cycle %0d (%0d expected)", what,
                                        orphan_name(orphan_x), taken < 0 ? -1 : taken - orphan_zero,
                                        cycle - orphan_zero));
  endfunction

  // A read with a 4DW header, addressed above 4 GB into side x's BAR2 window, of 2 dwords
  // and with a new requester tag of x unless given others
  function bn_tlp orphan_read_tlp(int x, int unsigned offset, int unsigned size = 8, int tag = -1);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b0, 64'h0000_0004_0000_0000 + BAR2 + off(offset), size, env_t::SHARED_RID,
                     tag < 0 ? env.take_tag(x) : 10'(tag), BAR_2);
    return tlp;
  endfunction

  // A read of side x from PEER_SPAD[index] on, of one dword and with a new requester tag of x
  // unless given others
  function bn_tlp orphan_peer_tlp(int x, int unsigned index, int unsigned size = 4, int tag = -1);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b0, BAR0 + off(int'(REG_PEER_SPAD) + 4 * index), size, env_t::SHARED_RID,
                     tag < 0 ? env.take_tag(x) : 10'(tag), BAR_0);
    return tlp;
  endfunction

  // Predict a request that the bridge must discard, without expecting anything of it
  function void orphan_unexpected(int x, bn_tlp tlp, bn_route_e route, string what);
    bn_pred pred;
    pred = env.predict(x, tlp);
    env.check(pred.route == route, $sformatf("%s is routed toward side %s at ingress", what,
                                             orphan_name(1 - x)));
  endfunction

  // Set both sides' tick and clear what earlier tests left in the ports
  task orphan_setup();
    setup();
    for (int s = 0; s < 2; s++) begin
      env.reg_write(s, REG_CPL_TIMEOUT, ORPHAN_TICK);
      env.ctrl[s].rx_gap_max = 0;
      foreach (env.ctrl[s].tx_ready_pct[c]) env.ctrl[s].tx_ready_pct[c] = 100;
    end
    env.drain(4000);
    say($sformatf("age tick %0d cycles, local containment bound %0d cycles", ORPHAN_TICK,
                  orphan_bound()));
  endtask

  task orphan_finish();
    for (int s = 0; s < 2; s++) env.reg_write(s, REG_CPL_TIMEOUT, 32'(CPL_TIMEOUT_RESET_DEFAULT));
    env.drain(4000);
  endtask

  function int unsigned orphan_failed();
    return env.check_failures + env.sb.mismatches + env.violations() + env.owed.errors;
  endfunction

  // Clear the error counters, stop side y's credits and start the watch. Cycle 0 follows
  // the idle cycles.
  task orphan_begin(int x, string round, bit hold_posted);
    int y;
    y = 1 - x;
    orphan_round = round;
    orphan_failures = orphan_failed();
    for (int s = 0; s < 2; s++) begin
      env.reg_write(s, REG_CNT_UR, 0);
      env.reg_write(s, REG_CNT_UNEXP_CPL, 0);
      env.reg_write(s, REG_CNT_TIMEOUT, 0);
      env.reg_write(s, REG_ERR_STATUS, 1);
    end
    env.drain(4000);
    orphan_msix = env.ctrl[x].msix_log.size();
    orphan_hold(y, 2);
    if (hold_posted) orphan_hold(y, 0);

    orphan_gen++;
    orphan_x = x;
    orphan_cycle = 0;
    orphan_zero = 0;
    orphan_down_at = -1;
    orphan_up_at = -1;
    orphan_takes.delete();
    orphan_y_np.delete();
    orphan_y_p.delete();
    orphan_x_cpl.delete();
    orphan_y_np_shown = 0;
    orphan_x_err = 0;
    fork
      orphan_watch_x(x, orphan_gen);
      orphan_watch_y(y, orphan_gen);
    join_none
    orphan_step();
    orphan_zero = orphan_cycle + ORPHAN_IDLE;
  endtask

  // First cycle in L0 after side x's link was down from cycle d for the containment bound
  // plus 100 cycles
  function int orphan_up(int d);
    return orphan_zero + d + int'(orphan_bound()) + 100;
  endfunction

  task orphan_down(int d);
    orphan_link(LINK_DOWN, orphan_zero + d);
    orphan_link(LINK_L0, orphan_up(d));
  endtask

  function void orphan_check_link(int d);
    env.check(orphan_down_at == orphan_zero + d && orphan_up_at == orphan_up(d), $sformatf(
              "side %s link shows down from cycle %0d and L0 again from cycle %0d (%0d and %0d expected)",
              orphan_name(orphan_x), orphan_down_at - orphan_zero, orphan_up_at - orphan_zero, d,
              orphan_up(d) - orphan_zero));
  endfunction

  // Report what the round left unmet and give its verdict
  function void orphan_close();
    int unsigned failures;
    close_round();
    failures = orphan_failed() - orphan_failures;
    say($sformatf("round %s %s", orphan_round, failures == 0 ? "passed" :
                  $sformatf("FAILED with %0d errors", failures)));
  endfunction

  task orphan_stop();
    orphan_gen++;
    cycles(2, orphan_x);
    cycles(2, 1 - orphan_x);
  endtask

  // Nothing of the discarded request at either port, and no error at side x
  function void orphan_check_silent(string what, int unsigned reads_out);
    int x;
    int y;
    x = orphan_x;
    y = 1 - x;
    env.check(orphan_y_np.size() == reads_out, $sformatf(
              "%0d reads left side %s's NP transmit port, %0d expected (presented in %0d cycles)%s",
              orphan_y_np.size(), orphan_name(y), reads_out, orphan_y_np_shown,
              orphan_list(orphan_y_np, reads_out)));
    env.check(orphan_x_cpl.size() == reads_out, $sformatf(
              "%0d completions reached side %s's Cpl transmit port, %0d expected, none for the %s%s",
              orphan_x_cpl.size(), orphan_name(x), reads_out, what,
              orphan_list(orphan_x_cpl, reads_out)));
    env.check(orphan_x_err == 0, $sformatf("no error report at side %s (valid in %0d cycles)",
                                           orphan_name(x), orphan_x_err));
  endfunction

  task orphan_counter(int s, logic [12:0] offset, string name);
    void'(env.reg_read_expect(s, offset, 0));
    settle(s, 2000);
    env.check(env.last_reg_value(s) == 0, $sformatf("%s of side %s reads %0d, 0 expected", name,
                                                     orphan_name(s), env.last_reg_value(s)));
  endtask

  // No error status or MSI-X request at side x, and no timeout or unexpected completion at y
  task orphan_check_status();
    int x;
    int y;
    x = orphan_x;
    y = 1 - x;
    orphan_counter(x, REG_ERR_STATUS, "ERR_STATUS");
    orphan_counter(x, REG_CNT_UR, "CNT_UR");
    orphan_counter(x, REG_CNT_UNEXP_CPL, "CNT_UNEXP_CPL");
    orphan_counter(x, REG_CNT_TIMEOUT, "CNT_TIMEOUT");
    orphan_counter(y, REG_CNT_TIMEOUT, "CNT_TIMEOUT");
    orphan_counter(y, REG_CNT_UNEXP_CPL, "CNT_UNEXP_CPL");
    env.check(env.ctrl[x].msix_log.size() == orphan_msix, $sformatf(
              "no MSI-X request at side %s (%0d made)", orphan_name(x),
              env.ctrl[x].msix_log.size() - orphan_msix));
  endtask

  // Side y's STATUS reads PEER_DOWN clear with x's link in L0
  task orphan_check_peer_up(int y);
    void'(env.reg_read(y, REG_STATUS));
    settle(y, 2000);
    env.check(env.last_reg_value(y) [2] == 1'b0, $sformatf(
              "STATUS.PEER_DOWN of side %s reads 0 with side %s in L0 (STATUS %08x)", orphan_name(y),
              orphan_name(1 - y), env.last_reg_value(y)));
  endtask

  // A read taken by side x after the round is answered in full
  task orphan_served(int x, bn_tlp tlp, string what);
    int unsigned cpl_before;
    int unsigned errors_before;
    cpl_before = env.ctrl[x].tx_first[CLS_CPL];
    errors_before = env.sb.mismatches;
    say($sformatf("side %s takes a new %s", orphan_name(x), what));
    void'(env.send(x, tlp));
    env.drain(6000);
    env.check(env.sb.pending() == 0 && env.sb.mismatches == errors_before
              && env.ctrl[x].tx_first[CLS_CPL] - cpl_before == 1, $sformatf(
              "new %s answered with one completion as predicted (%0d completions, %0d pending)",
              what, env.ctrl[x].tx_first[CLS_CPL] - cpl_before, env.sb.pending()));
  endtask

  // (a) and (b): a BAR2 read taken in cycle 0 meets side x's link down from cycle d
  task test_orphan_read();
    int d_values[8] = '{1, 2, 3, 4, 5, 6, 8, 20};
    orphan_setup();
    for (int x = 1; x >= 0; x--) foreach (d_values[i]) orphan_read_round(x, d_values[i], 1'b0);
    orphan_finish();
  endtask

  task test_orphan_bme();
    int d_values[8] = '{1, 2, 3, 4, 5, 6, 8, 20};
    orphan_setup();
    for (int x = 1; x >= 0; x--) foreach (d_values[i]) orphan_read_round(x, d_values[i], 1'b1);
    orphan_finish();
  endtask

  task orphan_read_round(int x, int d, bit bme);
    int y;
    bn_tlp read;
    int release_at;
    y = 1 - x;
    say($sformatf("round %s x=%s D=%0d: side %s BAR2 read in cycle 0, its link down from cycle %0d%s",
                  bme ? "(b)" : "(a)", orphan_name(x), d, orphan_name(x), d,
                  bme ? $sformatf(", side %s bus master enable clear after the return",
                                  orphan_name(y)) : ""));
    orphan_begin(x, $sformatf("%s x=%s D=%0d", bme ? "(b)" : "(a)", orphan_name(x), d), 1'b0);
    read = orphan_read_tlp(x, 32'h6_0000 + 64 * d + (bme ? 32'h1000 : 0));
    orphan_unexpected(x, read, ROUTE_FWD, "read");
    orphan_present(read, orphan_zero, 1'b0);
    orphan_down(d);

    // Clear the enable 100 cycles after the return, and return the credits 50 cycles later
    release_at = orphan_up(d) + 150;
    if (bme) begin
      orphan_until(orphan_up(d) + 100);
      say($sformatf("side %s bus master enable clear", orphan_name(y)));
      env.model.side[y].cfg.bus_master_en = 1'b0;
      env.drive_cfg(y);
    end
    orphan_until(release_at);
    say($sformatf("side %s NP credits return in cycle %0d", orphan_name(y), release_at - orphan_zero));
    orphan_release(y);
    orphan_until(release_at + ORPHAN_QUIET);
    orphan_stop();

    orphan_taken_at(0, orphan_zero, "read");
    orphan_check_link(d);
    orphan_check_silent("discarded read", 0);
    if (bme) begin
      env.model.side[y].cfg.bus_master_en = 1'b1;
      env.drive_cfg(y);
      cycles(20, y);
    end
    orphan_check_status();
    orphan_served(x, orphan_read_tlp(x, 32'h7_0000 + 64 * d + (bme ? 32'h1000 : 0)), "BAR2 read");
    orphan_close();
  endtask

  // (c): a peer register read waits behind a write that side y's controller holds
  task test_orphan_peer();
    orphan_setup();
    for (int x = 1; x >= 0; x--) for (int d = 1; d <= 5; d++) orphan_peer_round(x, d);
    orphan_finish();
  endtask

  task orphan_peer_round(int x, int d);
    int y;
    bn_tlp write;
    bn_tlp peer;
    bn_pred pred;
    int release_at;
    logic [31:0] value;
    y = 1 - x;
    value = 32'h5a00_0000 | 32'(x << 8) | 32'(d);
    say($sformatf("round (c) x=%s D=%0d: side %s write and PEER_SPAD[%0d] read wait for side %s's credits",
                  orphan_name(x), d, orphan_name(x), d, orphan_name(y)));
    env.reg_write(y, REG_SPAD + 13'(4 * d), value);
    orphan_begin(x, $sformatf("(c) x=%s D=%0d", orphan_name(x), d), 1'b1);

    // Queue the write at side y's egress
    write = make_write(BAR2 + off(32'h8_0000 + 64 * d), 8, BAR_2, 9000 + 16 * x + d);
    pred = env.send(x, write);
    env.check(pred.route == ROUTE_FWD, "write is forwarded at ingress");
    orphan_until(orphan_zero - 2);
    env.check(orphan_y_p.size() == 0 && env.ctrl[x].rx_idle(), $sformatf(
              "write taken at side %s waits at side %s's egress", orphan_name(x), orphan_name(y)));

    peer = orphan_peer_tlp(x, d);
    orphan_unexpected(x, peer, ROUTE_INT, "PEER_SPAD read");
    orphan_present(peer, orphan_zero, 1'b0);
    orphan_down(d);
    release_at = orphan_up(d) + 150;
    orphan_until(release_at);
    say($sformatf("side %s P and NP credits return in cycle %0d", orphan_name(y),
                  release_at - orphan_zero));
    orphan_release(y);
    orphan_until(release_at + ORPHAN_QUIET);
    orphan_stop();

    orphan_taken_at(0, orphan_zero, "PEER_SPAD read");
    orphan_check_link(d);
    env.check(orphan_y_p.size() == 1 && orphan_y_p[0].hdr == pred.out.hdr, $sformatf(
              "the write left side %s once after its credits returned (%0d posted TLPs)%s",
              orphan_name(y), orphan_y_p.size(), orphan_list(orphan_y_p, 1)));
    orphan_check_silent("peer register read", 0);
    orphan_check_status();
    orphan_served(x, orphan_peer_tlp(x, d), "PEER_SPAD read");
    env.check(env.last_reg_value(x) == value, $sformatf(
              "new PEER_SPAD[%0d] read returns %08x (%08x expected)", d, env.last_reg_value(x),
              value));
    orphan_close();
  endtask

  // (d): reads taken in the first cycles after the return are answered, the one before is not
  task test_orphan_return();
    int single[$];
    int every[$] = '{0, 1, 2, 3};
    orphan_setup();
    for (int x = 1; x >= 0; x--) begin
      for (int k = 0; k < 4; k++) begin
        single = '{k};
        orphan_return_round(x, 2, single);
      end
      orphan_return_round(x, 1, every);
      orphan_return_round(x, 5, every);
    end
    orphan_finish();
  endtask

  task orphan_return_round(int x, int d, int offsets[$]);
    int y;
    int up;
    bn_tlp read;
    bn_tlp later[$];
    string list;
    bit match;
    int unsigned key;
    y = 1 - x;
    list = "";
    foreach (offsets[i]) list = {list, i == 0 ? "" : ", ", $sformatf("%0d", offsets[i])};
    say($sformatf("round (d) x=%s D=%0d after %s: side %s BAR2 read in cycle 0, new reads in cycles %s after the return",
                  orphan_name(x), d, list, orphan_name(x), list));
    orphan_begin(x, $sformatf("(d) x=%s D=%0d after %s", orphan_name(x), d, list), 1'b0);
    read = orphan_read_tlp(x, 32'h9_0000 + 64 * d);
    key = {hdr_req_id(read.hdr), 6'd0, hdr_req_tag(read.hdr)};
    orphan_unexpected(x, read, ROUTE_FWD, "read");
    orphan_present(read, orphan_zero, 1'b0);

    // Return the link and side y's credits together, and hand the new reads over
    up = orphan_up(d);
    orphan_link(LINK_DOWN, orphan_zero + d);
    orphan_link(LINK_L0, up);
    orphan_release(y);
    foreach (offsets[i]) begin
      later.push_back(orphan_read_tlp(x, 32'ha_0000 + 256 * d + 64 * offsets[i]));
      orphan_present(later[i], up + offsets[i], 1'b1);
    end
    orphan_until(up + ORPHAN_QUIET);
    orphan_stop();

    orphan_taken_at(0, orphan_zero, "read before the down");
    orphan_check_link(d);
    foreach (later[i])
      orphan_taken_at(i + 1, up + offsets[i], $sformatf("read %0d after the return", i));
    orphan_check_silent("read before the down", offsets.size());
    foreach (orphan_y_np[i]) begin
      match = 1'b0;
      foreach (later[j]) match |= hdr_addr(orphan_y_np[i].hdr) [19:0] == later[j].addr() [19:0];
      env.check(match, $sformatf("read leaving side %s in cycle %0d is one taken after the return",
                                 orphan_name(y), orphan_y_np[i].cycle));
    end
    foreach (orphan_x_cpl[i])
    env.check(bn_scoreboard::cpl_key(orphan_x_cpl[i].hdr) != key, $sformatf(
              "completion at side %s in cycle %0d is not for the read before the down",
              orphan_name(x), orphan_x_cpl[i].cycle));
    env.check(env.sb.pending() == 0, "reads after the return answered as predicted");
    orphan_check_status();
    orphan_close();
  endtask

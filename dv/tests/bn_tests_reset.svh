// Top-level tests: Reset of one side and stopped clocks
// Included in the body of class bn_tests.

  // Reset of each side in mid-traffic, with an access right after release
  task test_reset_mid();
    bn_pred first_read;
    int x;
    setup(1'b0);
    for (int round = 0; round < 2; round++) begin
      x = round;
      say($sformatf("reset side %0d under traffic", x));
      for (int k = 0; k < 60; k++) begin
        void'(env.write(0, BAR2 + off(512 * (k & (64 - 1))), 512, BAR_2, $urandom()));
        void'(env.write(1, BAR4 + off(256 * (k & (64 - 1))), 256, BAR_4, $urandom()));
      end
      cycles(60, x);
      env.sb.lossy = '{1, 1};
      env.ctrl[x].vif.rst_n = 1'b0;
      env.ctrl[x].abort_rx();
      cycles(5, x);
      env.model.side[x].reset();
      env.ctrl[x].rx_queue.delete();
      first_read = env.reg_read(x, REG_ID);
      cycles(20, x);
      env.ctrl[x].vif.rst_n = 1'b1;
      while (env.ctrl[x].vif.rst) cycles(1, x);
      cycles(1, x);
      env.check(!env.ctrl[x].rx_idle(), "an access is waiting as the reset ends");
      cycles(30, x);
      env.check(!env.sb.exp_cpl[x].exists(bn_scoreboard::cpl_key(first_read.out.hdr)),
                "register read right after the reset completes");
      env.drain(3000);
      env.ctrl[1-x].rx_queue.delete();
      cycles(200, x);
      env.sb.flush(0);
      env.sb.flush(1);
      env.sb.lossy = '{0, 0};
      say("reconfigure and check clean traffic");
      env.configure(x);
      for (int k = 0; k < 20; k++) begin
        void'(env.write(0, BAR2 + off(512 * k), 512, BAR_2, $urandom()));
        void'(env.write(1, BAR2 + off(512 * k), 512, BAR_2, $urandom()));
        void'(env.read(k % 2, BAR4 + off(64 * k), 64, BAR_4));
      end
      env.drain();
      env.check(env.sb.pending() == 0, $sformatf("traffic after reset of side %0d is exact", x));
    end
  endtask

  // Ports of a side whose logic is in reset, sampled on the other side's clock
  bit port_watch_on = 1'b0;
  int unsigned port_watch_samples;
  int unsigned port_watch_high;

  function bit port_outputs_high(int x);
    return env.ctrl[x].vif.rx_p_ready || env.ctrl[x].vif.rx_np_ready
        || env.ctrl[x].vif.rx_cpl_ready || env.ctrl[x].vif.tx_p_valid
        || env.ctrl[x].vif.tx_np_valid || env.ctrl[x].vif.tx_cpl_valid
        || env.ctrl[x].vif.l1_permit || env.ctrl[x].vif.wake || env.ctrl[x].vif.msix_valid
        || env.ctrl[x].vif.err_valid;
  endfunction

  task watch_ports(int x);
    port_watch_on = 1'b1;
    port_watch_samples = 0;
    port_watch_high = 0;
    fork
      begin
        while (port_watch_on) begin
          @(posedge env.ctrl[1-x].vif.clk);
          port_watch_samples++;
          if (port_watch_samples % 500 == 0)
            say($sformatf("side %0d receive readies P NP Cpl %0b%0b%0b, %0d TLPs taken, %0d waiting",
                          1 - x, env.ctrl[1-x].vif.rx_p_ready, env.ctrl[1-x].vif.rx_np_ready,
                          env.ctrl[1-x].vif.rx_cpl_ready, env.ctrl[1-x].rx_taken,
                          env.ctrl[1-x].rx_queue.size() + env.ctrl[1-x].rx_presenting));
          if (port_outputs_high(x)) begin
            if (port_watch_high == 0)
              say($sformatf(
                  "side %0d in reset: readies P NP Cpl %0b%0b%0b, valids P NP Cpl %0b%0b%0b, permit %0b, wake %0b, msix %0b, err %0b",
                  x, env.ctrl[x].vif.rx_p_ready, env.ctrl[x].vif.rx_np_ready,
                  env.ctrl[x].vif.rx_cpl_ready, env.ctrl[x].vif.tx_p_valid,
                  env.ctrl[x].vif.tx_np_valid, env.ctrl[x].vif.tx_cpl_valid,
                  env.ctrl[x].vif.l1_permit, env.ctrl[x].vif.wake, env.ctrl[x].vif.msix_valid,
                  env.ctrl[x].vif.err_valid));
            port_watch_high++;
          end
        end
      end
    join_none
  endtask

  // Restart the controller's credit accounting of side x along with the bridge's reset.
  // The bridge clears its consumed counters in reset, so limits that kept advancing would
  // read as more than half the counter space ahead and block the port for good.
  function void restart_credits(int x);
    foreach (env.ctrl[x].cred_out[i]) begin
      env.ctrl[x].cred_out[i] = 0;
      env.ctrl[x].cred_returned[i] = 0;
    end
    env.ctrl[x].cred_pending.delete();
  endfunction

  // Predict a TLP without handing it to the controller yet
  function bn_pred expect_only(int s, bn_tlp tlp);
    bn_pred pred;
    pred = env.predict(s, tlp);
    env.sb.add(pred);
    return pred;
  endfunction

  function bn_tlp make_write(logic [63:0] address, int unsigned size, logic [2:0] bar,
                             int unsigned seed);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b1, address, size, env_t::SHARED_RID, 10'(seed & 8'hff), bar);
    tlp.fill(seed);
    return tlp;
  endfunction

  function bn_tlp make_read(int s, logic [63:0] address, int unsigned size, logic [2:0] bar);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b0, address, size, env_t::SHARED_RID, env.take_tag(s), bar);
    return tlp;
  endfunction

  // Both outcomes of a write from y that may meet the crossing toward x still held
  int unsigned either_count;
  bit either_had_last;
  int unsigned either_last;

  function void expect_either(int y, bn_tlp tlp, output bn_pred forwarded,
                              output bn_pred dropped);
    int x;
    bit in_reset;
    int unsigned rid;
    x = 1 - y;
    in_reset = env.model.side[x].in_reset;
    env.model.side[x].in_reset = 1'b1;
    dropped = env.model.predict(y, tlp);
    env.model.side[x].in_reset = 1'b0;
    rid = int'(hdr_req_id(tlp.hdr));
    either_count = env.model.p_count[y];
    either_had_last = env.model.p_last_of_rid[y].exists(rid);
    if (either_had_last) either_last = env.model.p_last_of_rid[y][rid];
    forwarded = env.model.predict(y, tlp);
    env.model.side[x].in_reset = in_reset;
    env.sb.add(dropped);
    env.sb.add(forwarded);
  endfunction

  // Keep the outcome that happened and forget the other one
  function void resolve_either(int y, bn_tlp tlp, bn_pred forwarded, bn_pred dropped);
    int x;
    int out_index;
    int report_index;
    int unsigned rid;
    x = 1 - y;
    out_index = -1;
    report_index = -1;
    foreach (env.sb.exp_p[x][i]) if (env.sb.exp_p[x][i] == forwarded) out_index = i;
    foreach (env.sb.exp_err[y][i]) if (env.sb.exp_err[y][i] == dropped) report_index = i;
    env.check((out_index < 0) != (report_index < 0), $sformatf(
              "write from side %0d was forwarded or dropped with ERR_PEER_DROP, exactly once (%s)",
              y, out_index < 0 ? "forwarded" : report_index < 0 ? "dropped" : "neither"));
    if (out_index >= 0) begin
      env.sb.exp_p[x].delete(out_index);
      rid = int'(hdr_req_id(tlp.hdr));
      env.model.p_count[y] = either_count;
      if (either_had_last) env.model.p_last_of_rid[y][rid] = either_last;
      else env.model.p_last_of_rid[y].delete(rid);
    end
    if (report_index >= 0) env.sb.exp_err[y].delete(report_index);
  endfunction

  // Whether a prediction still waits in the scoreboard
  function bit waiting(bn_pred pred);
    for (int s = 0; s < 2; s++) begin
      foreach (env.sb.exp_p[s][i]) if (env.sb.exp_p[s][i] == pred) return 1'b1;
      foreach (env.sb.exp_np[s][i]) if (env.sb.exp_np[s][i] == pred) return 1'b1;
      foreach (env.sb.exp_err[s][i]) if (env.sb.exp_err[s][i] == pred) return 1'b1;
      foreach (env.sb.exp_cpl[s][key]) begin
        foreach (env.sb.exp_cpl[s][key][i]) if (env.sb.exp_cpl[s][key][i] == pred) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Wait on one side's clock until every expectation is met or a cycle budget ends
  task settle(int s, int unsigned max_cycles);
    int unsigned waited;
    int unsigned quiet;
    waited = 0;
    quiet  = 0;
    while (quiet < 20 && waited < max_cycles) begin
      cycles(1, s);
      waited++;
      if (env.sb.pending() == 0 && env.ctrl[s].rx_idle()) quiet++;
      else quiet = 0;
    end
    cycles(30, s);
  endtask

  // Present a TLP at side y in its next cycle. A first beat not yet taken is withdrawn and
  // presented again right after it.
  int unsigned present_cycle[2];

  function void present_next(int y, bn_tlp tlp);
    present_cycle[y] = env.ctrl[y].cycle + 1;
    if (env.ctrl[y].rx_presenting && env.ctrl[y].rx_beat == 0) begin
      say($sformatf("side %0d withdraws %s", y, env.ctrl[y].rx_cur.describe()));
      env.ctrl[y].abort_rx();
      env.ctrl[y].rx_queue.push_front(env.ctrl[y].rx_cur);
    end
    env.ctrl[y].rx_queue.push_front(tlp);
  endfunction

  function bit presenting(int s, bn_tlp tlp);
    bit valid;
    case (tlp.cls())
      CLS_P:   valid = env.ctrl[s].vif.rx_p_valid;
      CLS_NP:  valid = env.ctrl[s].vif.rx_np_valid;
      default: valid = env.ctrl[s].vif.rx_cpl_valid;
    endcase
    return valid && env.ctrl[s].vif.rx_sop && env.ctrl[s].vif.rx_hdr == tlp.hdr;
  endfunction

  // Release the reset of side x just after an edge of its clock. The internal reset ends on
  // the third edge, so first_x is handed over before that edge and is presented in the
  // first cycle out of reset. first_y is presented at the other side in its first cycle
  // after that edge.
  task release_side(int x, bn_tlp first_x, bn_tlp first_y);
    int y;
    bit in_reset_before;
    y = 1 - x;
    @(posedge env.ctrl[x].vif.clk);
    #0.3;
    env.ctrl[x].vif.rst_n = 1'b1;
    cycles(2, x);
    #0.3;
    if (first_x != null) env.ctrl[x].rx_queue.push_front(first_x);
    @(posedge env.ctrl[x].vif.clk);
    in_reset_before = env.ctrl[x].vif.rst;
    present_cycle[x] = env.ctrl[x].cycle;
    #0.01;
    if (first_y != null) present_next(y, first_y);
    fork
      begin
        @(posedge env.ctrl[x].vif.clk);
        env.check(in_reset_before && !env.ctrl[x].vif.rst, $sformatf(
                  "side %0d internal reset ends on the third edge after its reset input rises", x));
        if (first_x != null)
          env.check(presenting(x, first_x), $sformatf(
                    "side %0d presents %s in its first cycle out of reset", x, first_x.describe()));
      end
      begin
        if (first_y != null) begin
          cycles(2, y);
          env.check(presenting(y, first_y), $sformatf(
                    "side %0d presents %s in its first cycle after side %0d left reset", y,
                    first_y.describe(), x));
        end
      end
    join
  endtask

  // Cycles from the first cycle a TLP was presented to the cycle its first beat was taken
  function string taken_after(int s, bn_tlp tlp);
    if (tlp.t_enter == 0) return "never taken";
    return $sformatf("taken %0d cycles after first presented", int'(tlp.enter_cycle) - int'(
                     present_cycle[s]) - 1);
  endfunction

  // Traffic from side y toward side x while x's logic is in reset
  task send_toward_reset(int y);
    int x;
    bn_pred pred;
    logic [31:0] value;
    int unsigned drops;
    int unsigned refusals;
    x = 1 - y;
    drops = 0;
    refusals = 0;
    env.reg_write(y, REG_CNT_PEER_DROP, 0);
    env.reg_write(y, REG_CNT_UR, 0);
    say($sformatf("side %0d sends writes, reads and peer register traffic toward side %0d", y, x));
    for (int k = 0; k < 4; k++) begin
      pred = env.write(y, BAR2 + off(32'h6000 + 512 * k), 256, BAR_2, 300 + k);
      env.check(pred.route == ROUTE_DROP && pred.err_kind == ERR_PEER_DROP,
                "write toward the side in reset is dropped with ERR_PEER_DROP");
      drops++;
      pred = env.read(y, seg_address(y, 2, 128 * k), 128, BAR_4);
      env.check(pred.route == ROUTE_GEN_UR && pred.err_kind == ERR_UR,
                "read toward the side in reset gets UR at ingress");
      refusals++;
    end
    env.reg_write(y, REG_PEER_SPAD + 13'd4, 32'h5a5a_0000 + 32'(y));
    env.reg_write(y, REG_PEER_DB_SET, 32'h0000_0100);
    drops += 2;
    pred = env.reg_read(y, REG_PEER_SPAD + 13'd4);
    env.check(pred.route == ROUTE_GEN_UR, "peer scratchpad read gets UR");
    refusals++;

    // Local registers are served
    value = 32'h0c0f_fee0 + 32'(y);
    env.reg_write(y, REG_SPAD + 13'd12, value);
    void'(env.reg_read(y, REG_SPAD + 13'd12));
    void'(env.reg_read(y, REG_ID));
    pred = env.reg_read(y, REG_STATUS);
    env.check(pred.out.payload[0][2], "model expects STATUS.PEER_DOWN set");
    settle(y, 4000);
    env.check(env.ctrl[y].rx_idle(), $sformatf(
              "side %0d took every TLP toward the side in reset (%0d left, readies P %0b NP %0b)",
              y, env.ctrl[y].rx_queue.size() + env.ctrl[y].rx_presenting,
              env.ctrl[y].vif.rx_p_ready, env.ctrl[y].vif.rx_np_ready));
    void'(env.reg_read_expect(y, REG_CNT_PEER_DROP, drops));
    settle(y, 2000);
    env.check(env.last_reg_value(y) == drops, $sformatf(
              "CNT_PEER_DROP of side %0d counts %0d of %0d dropped writes", y,
              env.last_reg_value(y), drops));
    void'(env.reg_read_expect(y, REG_CNT_UR, refusals));
    settle(y, 2000);
    env.check(env.last_reg_value(y) == refusals, $sformatf(
              "CNT_UR of side %0d counts %0d of %0d refused reads", y, env.last_reg_value(y),
              refusals));
    env.check(env.sb.pending() == 0, "every drop, refusal and register access toward the reset side is as specified");
  endtask

  // Restart the clock of side x, release its reset and check clean traffic both ways
  task restart_side(int x);
    int y;
    bn_tlp first_x;
    bn_tlp first_y;
    bn_pred forwarded;
    bn_pred dropped;
    bn_pred pred_x;
    int unsigned link_events;
    y = 1 - x;
    say($sformatf("side %0d clock restarts with its reset held for 8 cycles", x));
    link_events = env.vector_count(y, VEC_LINK);
    env.ctrl[x].vif.clk_run = 1'b1;
    cycles(8, x);
    env.check(env.ctrl[x].vif.rst, $sformatf("side %0d still in reset before release", x));

    // A register read at x and a forwarded write at y in their first cycles
    first_x = new();
    first_x.make_request(1'b0, BAR0 + off(int'(REG_ID)), 4, env_t::SHARED_RID, env.take_tag(x),
                         BAR_0);
    pred_x = expect_only(x, first_x);
    first_y = make_write(BAR2 + off(32'h7000), 256, BAR_2, 401 + x);
    expect_either(y, first_y, forwarded, dropped);
    say($sformatf("side %0d released, register read at side %0d and write at side %0d follow at once",
                  x, x, y));
    release_side(x, first_x, first_y);
    settle(y, 600);
    env.check(!waiting(pred_x), $sformatf("register read at side %0d in its first cycle is served",
                                          x));
    resolve_either(y, first_y, forwarded, dropped);
    say($sformatf("side %0d register read %s, side %0d write %s", x, taken_after(x, first_x), y,
                  taken_after(y, first_y)));
    env.model.side[x].in_reset = 1'b0;
    env.check(env.vector_count(y, VEC_LINK) > link_events, $sformatf(
              "side %0d raised its link vector when side %0d came back", y, x));

    say("clean traffic both ways after the restart");
    env.wait_quarantine();
    env.configure(x);
    env.drain();
    for (int k = 0; k < 12; k++) begin
      for (int s = 0; s < 2; s++) begin
        void'(env.write(s, BAR2 + off(512 * k), 512 - 64 * (k % 4), BAR_2, 500 + 16 * k + s));
        void'(env.read(s, seg_address(s, 1 + k % 3, 256 * k), 256, BAR_4));
      end
    end
    env.reg_write(y, REG_PEER_SPAD + 13'd8, 32'h7777_0000 + 32'(x));
    void'(env.reg_read(y, REG_PEER_SPAD + 13'd8));
    env.reg_write(x, REG_PEER_SPAD + 13'd20, 32'h7777_1000 + 32'(x));
    void'(env.reg_read(x, REG_PEER_SPAD + 13'd20));
    env.drain(20000);
    env.check(env.sb.pending() == 0, $sformatf("traffic after side %0d restarted is exact", x));
  endtask

  // Hold side x in reset with its clock stopped while side y sends toward it
  task stopped_phase(int x, bit powerup);
    int y;
    int unsigned edges;
    int unsigned link_events;
    y = 1 - x;
    edges = env.ctrl[x].cycle;
    link_events = env.vector_count(y, VEC_LINK);
    watch_ports(x);
    cycles(60, y);
    send_toward_reset(y);
    cycles(100, y);
    port_watch_on = 1'b0;
    env.check(env.ctrl[x].cycle == edges, $sformatf(
              "side %0d clock made no edge while stopped (%0d)", x, env.ctrl[x].cycle - edges));
    env.check(port_watch_high == 0 && port_watch_samples > 0, $sformatf(
              "side %0d readies, valids, permit and wake low in reset (%0d of %0d samples high)",
              x, port_watch_high, port_watch_samples));
    if (!powerup)
      env.check(env.vector_count(y, VEC_LINK) > link_events, $sformatf(
                "side %0d raised its link vector when side %0d went into reset", y, x));
  endtask

  // One side held in reset with its clock stopped, then restarted
  task test_stopped_clock();
    int x;
    int y;

    // Bring up side A alone, with side B's clock stopped from power-up
    if (!started) begin
      say("side B clock stopped from power-up, side A comes out of reset alone");
      env.ctrl[1].vif.clk_run = 1'b0;
      for (int s = 0; s < 2; s++) begin
        env.ctrl[s].drive_idle();
        env.ctrl[s].vif.rst_n = 1'b1;
      end
      #0.2;
      for (int s = 0; s < 2; s++) env.ctrl[s].vif.rst_n = 1'b0;
      env.set_cfg(0, 16'h0100);
      env.set_cfg(1, 16'h0200);
      cycles(8, 0);
      env.ctrl[0].vif.rst_n = 1'b1;
      while (env.ctrl[0].vif.rst) cycles(1, 0);
      cycles(4, 0);
      env.start();
      started = 1'b1;
      env.check(env.ctrl[1].vif.rst, "side B internal reset asserted with its clock stopped");
      env.model.side[1].in_reset = 1'b1;
      env.configure(0);
      settle(0, 2000);
      stopped_phase(1, 1'b1);
      restart_side(1);
    end else begin
      setup();
    end

    // Stop each side in turn while the other one sends, at once or two edges after the reset
    for (int round = 0; round < 4; round++) begin
      int unsigned edges;
      x = round < 2 ? 1 : 0;
      y = 1 - x;
      edges = round % 2 == 0 ? 0 : 2;
      setup();
      say($sformatf("side %0d reset, then its clock stops after %0d edges", x, edges));
      env.ctrl[x].vif.rst_n = 1'b0;
      env.ctrl[x].abort_rx();
      cycles(edges, x);
      env.ctrl[x].vif.clk_run = 1'b0;
      restart_credits(x);
      env.model.side[x].reset();
      env.model.side[x].in_reset = 1'b1;
      stopped_phase(x, 1'b0);
      restart_side(x);
    end
  endtask

  // Whether side s's completer has completions waiting to be sent
  function bit owes_cpl(int s);
    foreach (env.ctrl[s].rx_queue[i]) if (env.ctrl[s].rx_queue[i].cls() == CLS_CPL) return 1'b1;
    return 1'b0;
  endfunction

  // Access presented in the first cycle after a reset: 0 forwarded write, 1 read, 2 BAR0 read
  function bn_tlp first_access(int s, int kind, int round);
    case (kind)
      0: return make_write(BAR2 + off(32'h9000 + 512 * round), 512, BAR_2, 900 + 2 * round + s);
      1: return make_read(s, BAR2 + off(32'hA000 + 512 * round), 512, BAR_2);
      default: begin
        bn_tlp tlp;
        tlp = new();
        tlp.make_request(1'b0, BAR0 + off(int'(REG_SPAD) + 8), 4, env_t::SHARED_RID,
                         env.take_tag(s), BAR_0);
        return tlp;
      end
    endcase
  endfunction

  // Reset side A, side B or both under traffic, with an access right after the release
  task reset_round(int which, int kind, int round);
    bit reset_side[2];
    bn_tlp first[2];
    bn_pred pred[2];
    bn_pred forwarded;
    bn_pred dropped;
    bit dual;
    int y;
    int unsigned waited;
    int unsigned cpls_before[2];
    int unsigned expected_cpls[2];
    bn_tlp kept[$];
    bn_tlp late[2][$];
    bit stale[2][int unsigned];
    int unsigned stale_seen[2];
    bit peer_busy;
    string names[3] = '{"forwarded write", "read", "BAR0 read"};
    reset_side[0] = which != 1;
    reset_side[1] = which != 0;
    y = reset_side[0] && reset_side[1] ? -1 : (reset_side[0] ? 1 : 0);
    say($sformatf("round %0d: reset %s under traffic, then a %s in the first cycle", round,
                  which == 0 ? "side A" : which == 1 ? "side B" : "both sides", names[kind]));

    // Known scratchpad values, so a reset side reads its reset value
    for (int s = 0; s < 2; s++) env.reg_write(s, REG_SPAD + 13'd8, 32'h600d_0000 + 32'(16 * round + s));
    env.drain();

    // Multi-beat writes, reads and their completions in flight both ways, with the completers
    // slow enough that completions are still owed when the reset hits
    for (int s = 0; s < 2; s++) begin
      env.ctrl[s].tx_ready_pct = '{60, 60, 60};
      env.completer_latency[s] = 1000.0;
    end
    // The reads go first, because the controller model lets writes pass a read whose ready is low
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < 10; k++) void'(env.read(s, BAR4 + off(512 * k), 512, BAR_4));
    end
    for (int k = 0; k < 40; k++) begin
      for (int s = 0; s < 2; s++)
        void'(env.write(s, BAR2 + off(512 * (k % 32)), 512, BAR_2, 1000 + 64 * round + 2 * k + s));
    end
    waited = 0;
    while (!(env.ctrl[0].tx_in_tlp && env.ctrl[1].tx_in_tlp && owes_cpl(0) && owes_cpl(1))
           && waited < 3000) begin
      cycles(1, 0);
      waited++;
    end
    env.check(env.ctrl[0].tx_in_tlp && env.ctrl[1].tx_in_tlp,
              "both transmit ports are inside a multi-beat TLP as the reset hits");
    env.check(owes_cpl(0) && owes_cpl(1), "both completers owe completions as the reset hits");

    // Reset, and give up what the controllers still hold
    env.sb.lossy = '{1, 1};
    for (int s = 0; s < 2; s++) begin
      if (reset_side[s]) begin
        env.ctrl[s].vif.rst_n = 1'b0;
        env.ctrl[s].abort_rx();
      end
    end
    peer_busy = y >= 0 && env.ctrl[y].tx_in_tlp;

    // Completions the completers still owe are sent after the release. Those at the other
    // side end orphaned reads of the reset side, and those at a reset side arrive late for
    // tags that its reset quarantined. None of them may reach a transmit port.
    for (int s = 0; s < 2; s++) begin
      foreach (env.ctrl[s].rx_queue[i]) begin
        if (env.ctrl[s].rx_queue[i].cls() == CLS_CPL) begin
          if (reset_side[s]) late[s].push_back(env.ctrl[s].rx_queue[i]);
          else kept.push_back(env.ctrl[s].rx_queue[i]);
        end
      end
      env.ctrl[s].rx_queue.delete();
      foreach (env.sb.exp_cpl[s][key]) stale[s][key] = 1'b1;
      if (reset_side[s]) begin
        env.model.side[s].reset();
        env.model.side[s].in_reset = 1'b1;
        restart_credits(s);
      end
    end
    if (peer_busy) begin
      waited = 0;
      while (env.ctrl[y].tx_in_tlp && waited < 100) begin
        cycles(1, y);
        waited++;
      end
      env.check(!env.ctrl[y].tx_in_tlp, $sformatf(
                "side %0d transmit port finished the TLP it had started (%0d cycles)", y, waited));
    end
    cycles(12 + $urandom_range(7), 0);

    // Predict the first accesses while the model still sees the reset
    dual = 1'b0;
    for (int s = 0; s < 2; s++) begin
      first[s] = first_access(s, kind, round);
      if (!reset_side[s] && kind == 0) begin
        expect_either(s, first[s], forwarded, dropped);
        dual = 1'b1;
      end else begin
        pred[s] = expect_only(s, first[s]);
      end
      cpls_before[s] = env.ctrl[s].tx_first[CLS_CPL];
      expected_cpls[s] = kind == 0 ? 0 : 1;
    end

    // Release, with the accesses in the first cycles
    watch_cpls();
    if (y < 0) begin
      fork
        release_side(0, first[0], null);
        release_side(1, first[1], null);
      join
    end else begin
      release_side(1 - y, first[1-y], first[y]);
    end
    if (y >= 0) foreach (kept[i]) env.ctrl[y].rx_queue.push_back(kept[i]);
    for (int s = 0; s < 2; s++) foreach (late[s][i]) env.ctrl[s].rx_queue.push_back(late[s][i]);
    cycles(600, 0);
    cpl_watch_on = 1'b0;
    say($sformatf("%0d completions for orphaned reads and %0d late completions sent after the release",
                  kept.size(), late[0].size() + late[1].size()));

    // Check each first access and what reached the reset sides
    for (int s = 0; s < 2; s++) begin
      say($sformatf("side %0d %s %s", s, names[kind], taken_after(s, first[s])));
      if (dual && !reset_side[s]) resolve_either(s, first[s], forwarded, dropped);
      else
        env.check(!waiting(pred[s]), $sformatf("side %0d %s in the first cycle ends as specified",
                                               s, names[kind]));
      stale_seen[s] = 0;
      foreach (cpl_seen[s][i]) begin
        if (stale[s].exists(bn_scoreboard::cpl_key(cpl_seen[s][i].hdr))) begin
          say($sformatf("side %0d stale completion %s", s, cpl_seen[s][i].describe()));
          stale_seen[s]++;
        end
      end
      env.check(stale_seen[s] == 0, $sformatf(
                "no completion for a read from before the reset reached side %0d after the release (%0d did)",
                s, stale_seen[s]));
      if (reset_side[s])
        env.check(env.ctrl[s].tx_first[CLS_CPL] - cpls_before[s] == expected_cpls[s], $sformatf(
                  "side %0d received %0d completions after its reset, expected %0d", s,
                  env.ctrl[s].tx_first[CLS_CPL] - cpls_before[s], expected_cpls[s]));
    end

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
    end
    env.wait_quarantine();
    for (int s = 0; s < 2; s++) if (reset_side[s]) env.configure(s);
    env.drain();
    say("clean traffic after the reset");
    for (int k = 0; k < 10; k++) begin
      for (int s = 0; s < 2; s++) begin
        void'(env.write(s, BAR2 + off(512 * k), 512, BAR_2, 2000 + 64 * round + 2 * k + s));
        void'(env.read(s, BAR4 + off(512 * k), 256, BAR_4));
      end
    end
    void'(env.reg_read(0, REG_PEER_SPAD + 13'd8));
    void'(env.reg_read(1, REG_PEER_SPAD + 13'd8));
    env.drain(20000);
    env.check(env.sb.pending() == 0, $sformatf("traffic after round %0d is exact", round));
  endtask

  task test_reset_first_cycle();
    setup();
    for (int which = 0; which < 3; which++) begin
      for (int kind = 0; kind < 3; kind++) reset_round(which, kind, 3 * which + kind);
    end
  endtask

  // One-dword writes taken every cycle at side y across the held reset of the crossing
  // toward side x, its release and the quiet period, so one is taken in the last held cycle.
  // An idle reset of each side follows, with the readies traced through the quiet period.
  task test_reset_held_edge();
    localparam int unsigned WRITES = 240;
    int x;
    int y;
    int unsigned delivered_before;
    int unsigned delivered;
    int unsigned started_at;
    bn_pred pred;
    setup();
    for (int round = 0; round < 2; round++) begin
      x = 1 - round;
      y = round;
      say($sformatf("side %0d reset, side %0d streams one-dword writes through its release", x, y));
      env.reg_write(y, REG_CNT_PEER_DROP, 0);
      env.drain();
      env.ctrl[x].vif.rst_n = 1'b0;
      env.ctrl[x].abort_rx();
      restart_credits(x);
      env.model.side[x].reset();
      cycles(40, y);

      // Predict every write as forwarded, and let the scoreboard skip the ones dropped while held
      env.sb.lossy = '{1, 1};
      delivered_before = env.ctrl[x].tx_p_taken;
      started_at = env.ctrl[y].rx_taken;
      for (int k = 0; k < WRITES; k++) begin
        pred = env.write(y, BAR2 + off(32'hC000 + 4 * k), 4, BAR_2, 3000 + 256 * round + k);
        env.check(pred.route == ROUTE_FWD, "model forwards the write");
      end
      cycles(30, y);
      env.check(env.ctrl[y].rx_taken > started_at, $sformatf(
                "side %0d took %0d writes while side %0d was in reset", y,
                env.ctrl[y].rx_taken - started_at, x));
      @(posedge env.ctrl[x].vif.clk);
      #0.3;
      env.ctrl[x].vif.rst_n = 1'b1;
      env.drain(6000);
      delivered = env.ctrl[x].tx_p_taken - delivered_before;
      env.check(env.sb.exp_p[x].size() == 0, $sformatf(
                "the last write reached side %0d (%0d still expected)", x, env.sb.exp_p[x].size()));
      void'(env.reg_read_expect(y, REG_CNT_PEER_DROP, WRITES - delivered));
      env.drain();
      env.check(env.last_reg_value(y) + delivered == WRITES, $sformatf(
                "%0d writes delivered and %0d counted dropped, of %0d", delivered,
                env.last_reg_value(y), WRITES));
      env.sb.flush(0);
      env.sb.flush(1);
      env.sb.lossy = '{0, 0};
      env.wait_quarantine();
      env.configure(x);
      env.drain();
      for (int k = 0; k < 8; k++) begin
        void'(env.write(0, BAR2 + off(512 * k), 256, BAR_2));
        void'(env.write(1, BAR2 + off(512 * k), 256, BAR_2));
      end
      env.drain();
      env.check(env.sb.pending() == 0, $sformatf("traffic after reset of side %0d is exact", x));
    end
    for (int x = 0; x < 2; x++) quiet_end(x);
  endtask

  // Receive readies of side s, one sample a cycle from the reset of the other side on
  bit ready_trace[2][2][$];

  task trace_readies(int s, int unsigned count);
    ready_trace[s][0].delete();
    ready_trace[s][1].delete();
    repeat (count) begin
      @(posedge env.ctrl[s].vif.clk);
      #0.5;
      ready_trace[s][0].push_back(env.ctrl[s].vif.rx_p_ready);
      ready_trace[s][1].push_back(env.ctrl[s].vif.rx_np_ready);
    end
  endtask

  // Sample of the last rise of a trace, and the low run just before it
  function void last_rise(bit trace[$], output int rise, output int low_run);
    rise = -1;
    low_run = 0;
    for (int k = trace.size() - 1; k > 0; k--) begin
      if (trace[k] && !trace[k-1]) begin
        rise = k;
        break;
      end
    end
    if (rise < 0) return;
    for (int k = rise - 1; k >= 0 && !trace[k]; k--) low_run++;
  endfunction

  // Reset side x alone with every queue empty. The P and NP room of a side both come from the
  // write half of one crossing, whose quiet period ends in a single cycle, so the two readies
  // must rise together after at least QUIET_CYCLES low cycles and then stay high.
  task quiet_end(int x);
    localparam int QUIET_CYCLES = 2 * 4096 / DATA_W + 16;
    localparam int unsigned SAMPLES = 400;
    localparam int unsigned SETTLED = 100;
    int y;
    int rise[2];
    int low_run[2];
    y = 1 - x;
    say($sformatf("side %0d reset with both sides idle, readies traced through the quiet period", x));
    env.drain();

    // Trace both sides from the reset on
    fork
      trace_readies(0, SAMPLES);
      trace_readies(1, SAMPLES);
      begin
        @(posedge env.ctrl[x].vif.clk);
        #0.3;
        env.ctrl[x].vif.rst_n = 1'b0;
        restart_credits(x);
        env.model.side[x].reset();
        cycles(40, y);
        @(posedge env.ctrl[x].vif.clk);
        #0.3;
        env.ctrl[x].vif.rst_n = 1'b1;
      end
    join

    // Compare the last rise of P and NP on each side
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < 2; c++) last_rise(ready_trace[s][c], rise[c], low_run[c]);
      say($sformatf("side %0d: P ready last rises at sample %0d after %0d low, NP at %0d after %0d low",
                    s, rise[0], low_run[0], rise[1], low_run[1]));
      env.check(rise[0] >= 0 && rise[1] >= 0, $sformatf(
                "side %0d P and NP readies rise after the reset of side %0d", s, x));
      env.check(rise[0] == rise[1], $sformatf(
                "side %0d P and NP readies rise in the same cycle at the end of the quiet period", s));
      env.check(low_run[0] >= QUIET_CYCLES && low_run[1] >= QUIET_CYCLES, $sformatf(
                "side %0d P and NP readies low for at least %0d cycles before they rise", s,
                QUIET_CYCLES));
      env.check(rise[0] >= 0 && rise[0] < int'(SAMPLES - SETTLED) && rise[1] < int'(SAMPLES - SETTLED)
                && ready_trace[s][0][SAMPLES-1] && ready_trace[s][1][SAMPLES-1], $sformatf(
                "side %0d P and NP readies up within %0d cycles and high to the end of the trace", s,
                SAMPLES - SETTLED));
    end

    // Bring side x back into service
    env.wait_quarantine();
    env.configure(x);
    env.drain();
    void'(env.write(x, BAR2 + off(32'h100), 64, BAR_2));
    void'(env.write(y, BAR2 + off(32'h100), 64, BAR_2));
    env.drain();
    env.check(env.sb.pending() == 0, $sformatf("writes after the idle reset of side %0d are exact", x));
  endtask

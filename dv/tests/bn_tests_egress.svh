// Top-level tests: Requests held on the way to the port

  // First beats at the ports, logged while the watch is on
  typedef struct {
    realtime when;
    bit transmit;
    bn_class_e cls;
    logic [HDR_W-1:0] hdr;
    logic [127:0] data;
  } port_beat_t;

  bit port_log_on = 1'b0;
  port_beat_t port_log[2][$];

  task log_ports();
    port_log_on = 1'b1;
    port_log[0].delete();
    port_log[1].delete();
    fork
      log_port_side(0);
      log_port_side(1);
    join_none
  endtask

  task log_port_side(int s);
    port_beat_t beat;
    while (port_log_on) begin
      @(posedge env.ctrl[s].vif.clk);
      if (env.ctrl[s].vif.rst) continue;

      // Log a first beat taken at the transmit port
      if (env.ctrl[s].vif.tx_sop && (({env.ctrl[s].vif.tx_cpl_valid, env.ctrl[s].vif.tx_np_valid,
          env.ctrl[s].vif.tx_p_valid} & {env.ctrl[s].vif.tx_cpl_ready, env.ctrl[s].vif.tx_np_ready,
          env.ctrl[s].vif.tx_p_ready}) != 0)) begin
        beat.when = $realtime;
        beat.transmit = 1'b1;
        beat.cls = env.ctrl[s].vif.tx_p_valid ? CLS_P
                 : env.ctrl[s].vif.tx_np_valid ? CLS_NP : CLS_CPL;
        beat.hdr = env.ctrl[s].vif.tx_hdr;
        beat.data = env.ctrl[s].vif.tx_data[127:0];
        port_log[s].push_back(beat);
      end

      // Log a completion taken at the receive port
      if (env.ctrl[s].vif.rx_sop && env.ctrl[s].vif.rx_cpl_valid && env.ctrl[s].vif.rx_cpl_ready)
      begin
        beat.when = $realtime;
        beat.transmit = 1'b0;
        beat.cls = CLS_CPL;
        beat.hdr = env.ctrl[s].vif.rx_hdr;
        beat.data = env.ctrl[s].vif.rx_data[127:0];
        port_log[s].push_back(beat);
      end
    end
  endtask

  // Hold one credit type of side s at a number of credits above its consumed count
  int unsigned held_adv;

  function void hold_credits(int s, int kind, int unsigned above);
    held_adv = env.ctrl[s].cred_adv[kind];
    env.ctrl[s].cred_delay = 32'h4000_0000;
    foreach (env.ctrl[s].cred_pending[i]) env.ctrl[s].cred_pending[i].due = 32'hffff_ffff;
    env.ctrl[s].cred_adv[kind] = env.ctrl[s].cred_out[kind] + above;
  endfunction

  function void return_credits(int s, int kind);
    env.ctrl[s].cred_adv[kind] = held_adv;
    foreach (env.ctrl[s].cred_pending[i]) env.ctrl[s].cred_pending[i].due = env.ctrl[s].cycle;
    env.ctrl[s].cred_delay = 20;
  endfunction

  // Report what a round left unmet and start the next one clean
  function void close_round();
    env.sb.report_pending();
    env.sb.flush(0);
    env.sb.flush(1);
  endfunction

  // A write still arriving at side x after a reset of side y, then a second write
  task test_hold_late_header();
    setup(1'b0);
    for (int x = 0; x < 2; x++) begin
      late_header_round(x, 1, 12, 26);
      late_header_round(x, 48 + $urandom_range(32), 150, 248);
      for (int length = 1; length <= 8; length++) late_header_round(x, length, 0, 0);
    end
  endtask

  // The first write is lost with the crossing or delivered whole, and the second leaves whole.
  // With gaps between beats, the first write ends after the handshake and the quiet period,
  // so the second must be forwarded. Without gaps it may meet the held crossing and be dropped.
  task late_header_round(int x, int unsigned reset_cycles, int unsigned gap_min,
                         int unsigned gap_max);
    localparam int unsigned QUIET_CYCLES = 2 * 4096 / DATA_W + 16;
    int y;
    bn_tlp first;
    bn_tlp second;
    bn_pred first_pred;
    bn_pred second_pred;
    bn_pred dropped;
    int unsigned p_before;
    int unsigned waited;
    realtime released;
    realtime last_beat;
    bit gaps;
    y = 1 - x;
    gaps = gap_max != 0;
    setup(1'b0);
    say($sformatf("side %0d reset for %0d cycles while a 128-dword write enters side %0d, %s",
                  y, reset_cycles, x, gaps ? $sformatf("%0d to %0d idle cycles between beats",
                  gap_min, gap_max) : "no gaps"));

    // Predict the first write as optional and the second as forwarded
    first = make_write(BAR2 + off(32'h1_0000 + 512 * reset_cycles), 512, BAR_2,
                       7000 + 64 * x + reset_cycles);
    second = make_write(BAR2 + off(32'h2_0000 + 64 * reset_cycles), 64, BAR_2,
                        7500 + 64 * x + reset_cycles);
    first_pred = env.predict(x, first);
    first_pred.optional = 1'b1;
    env.sb.add(first_pred);
    dropped = null;
    if (gaps) begin
      second_pred = env.predict(x, second);
      env.sb.add(second_pred);
    end else begin
      expect_either(x, second, second_pred, dropped);
    end
    p_before = env.ctrl[y].tx_first[CLS_P];
    env.ctrl[x].rx_beat_gap_min = gap_min;
    env.ctrl[x].rx_beat_gap_max = gap_max;
    env.ctrl[x].send(first);
    env.ctrl[x].send(second);

    // Wait for the first beat, then reset side y from its next edge
    waited = 0;
    while (first.t_enter == 0 && waited < 2000) begin
      @(posedge env.ctrl[x].vif.clk);
      #0.1;
      waited++;
    end
    env.check(first.t_enter != 0, "first beat of the 128-dword write taken");
    @(posedge env.ctrl[y].vif.clk);
    #0.3;
    env.ctrl[y].vif.rst_n = 1'b0;
    restart_credits(y);
    env.model.side[y].reset();
    repeat (reset_cycles) @(posedge env.ctrl[y].vif.clk);
    #0.3;
    env.ctrl[y].vif.rst_n = 1'b1;
    while (env.ctrl[y].vif.rst) cycles(1, y);
    released = $realtime;

    // Find the cycle of the last beat of the first write
    waited = 0;
    while (env.ctrl[x].rx_presenting && env.ctrl[x].rx_cur == first && waited < 20000) begin
      @(posedge env.ctrl[x].vif.clk);
      #0.1;
      waited++;
    end
    last_beat = $realtime;
    env.ctrl[x].rx_beat_gap_min = 0;
    env.ctrl[x].rx_beat_gap_max = 0;
    say($sformatf("last beat of the first write taken %0d cycles of side %0d after its reset ended",
                  int'((last_beat - released) / env.ctrl[y].period_ns), y));
    if (gaps)
      env.check(last_beat - released >= real'(16 + QUIET_CYCLES + 8) * env.ctrl[y].period_ns,
                $sformatf("last beat taken after the handshake and %0d quiet cycles",
                          QUIET_CYCLES));

    // Wait for the second write to leave or be dropped. The first write can only come before it.
    waited = 0;
    while (!second_pred.met && !(dropped != null && !waiting(dropped)) && waited < 6000) begin
      cycles(1, y);
      waited++;
    end
    cycles(300, y);

    // Check what left side y
    if (!gaps) resolve_either(x, second, second_pred, dropped);
    if (gaps || second_pred.met)
      env.check(second_pred.met, $sformatf("second write left side %0d whole with its own header",
                                            y));
    else
      say("second write met the held crossing and was dropped with ERR_PEER_DROP");
    env.check(env.ctrl[y].tx_first[CLS_P] - p_before
              == int'(first_pred.met) + int'(second_pred.met),
              $sformatf("side %0d sent %0d posted TLPs, only whole writes of the two", y,
                        env.ctrl[y].tx_first[CLS_P] - p_before));
    say($sformatf("first write %s",
                  first_pred.met ? string'("delivered whole") : "lost with the crossing"));
    if (!first_pred.met) env.sb.skip_p(x, first_pred.p_snapshot + 1);
    env.sb.forget_optional();
    close_round();
  endtask

  // Reads whose tags time out while they wait at side B's transmit port
  bit timeout_answering;
  bn_tlp timeout_answers[$];

  // Answer every read that leaves side B 300 to 400 cycles after it was taken. The answers
  // are handed to the controller without a prediction, because each one comes after its
  // read timed out and must be dropped as unexpected.
  task timeout_completer();
    bn_tlp request;
    bn_tlp parts[$];
    while (timeout_answering) begin
      cycles(1, 1);
      while (env.held_reads[1].size() > 0) begin
        request = env.held_reads[1].pop_front();
        parts.delete();
        env.completion_parts(1, request, parts);
        foreach (parts[i]) begin
          parts[i].t_release = request.t_leave
              + real'($urandom_range(400, 300)) * env.ctrl[1].period_ns;
          env.ctrl[1].send(parts[i]);
          timeout_answers.push_back(parts[i]);
        end
      end
    end
  endtask

  function bn_pred timeout_read(int unsigned index, bit waiting);
    bn_tlp tlp;
    bn_pred pred;
    tlp  = make_read(0, BAR2 + off(32'h3000 + 64 * index), 16, BAR_2);
    pred = env.predict(0, tlp);
    env.check(pred.route == ROUTE_FWD, "read toward side B is forwarded");

    // A read that timed out while it waited may still leave, and then its tag is orphaned
    pred.optional = waiting;
    pred.orphan = waiting;
    env.sb.add(pred);
    env.expect_owed(0, tlp, CPL_CA);
    env.ctrl[0].send(tlp);
    return pred;
  endfunction

  localparam int unsigned TIMEOUT_TICK = 32;

  // Reads wait for side B's NP ready in the first round and for its credits in the second
  task test_timeout_at_port();
    setup();
    env.reg_write(1, REG_CPL_TIMEOUT, TIMEOUT_TICK);
    env.drain();
    env.sb.optional_err[1][ERR_CPL_TIMEOUT] = 1'b1;
    env.sb.optional_err[1][ERR_UNEXP_CPL] = 1'b1;
    env.completer_on[1] = 1'b0;
    timeout_round(1'b0);
    timeout_round(1'b1);
    for (int n = 0; n < 7; n++) late_leave_round(n, 196 + 8 * n);

    // Restore the completer and the timeout
    env.sb.optional_err[1].delete();
    env.completer_on[1] = 1'b1;
    env.reg_write(1, REG_CPL_TIMEOUT, 32'(CPL_TIMEOUT_RESET_DEFAULT));
    env.drain();
  endtask

  task timeout_round(bit credits);
    bn_pred reads[$];
    int unsigned early_ca;
    int unsigned base;
    int unsigned waited;
    base = credits ? 256 : 0;
    env.reg_write(1, REG_CNT_TIMEOUT, 0);
    env.reg_write(1, REG_CNT_UNEXP_CPL, 0);
    env.drain();
    timeout_answers.delete();
    timeout_answering = 1'b1;
    fork
      timeout_completer();
    join_none
    log_ports();

    say($sformatf("three reads wait at side B's transmit port with its %s",
                  credits ? string'("non-posted header credits used up") : "NP ready low"));
    if (credits) hold_credits(1, 2, 0);
    else env.ctrl[1].tx_ready_pct[1] = 0;
    for (int k = 0; k < 3; k++) reads.push_back(timeout_read(base + k, 1'b1));
    cycles(40 * TIMEOUT_TICK, 1);
    early_ca = 0;
    foreach (port_log[0][i])
      if (port_log[0][i].transmit && port_log[0][i].cls == CLS_CPL
          && cpl_status(port_log[0][i].hdr) == CPL_CA)
        early_ca++;
    say($sformatf("side A got %0d Completer Aborts while the reads waited", early_ca));

    // Reads held back by credits may wait untagged, so only the ready round counts on timeouts
    if (!credits) env.check(early_ca == 3, "every read waiting for the NP ready timed out");

    // Send 8 more reads than tags, so that every tag is issued again
    say($sformatf("%s, %0d more reads", credits ? string'("credits of side B returned") :
                  "NP ready of side B high again", env.model.num_tags + 8));
    if (credits) return_credits(1, 2);
    else env.ctrl[1].tx_ready_pct[1] = 100;
    for (int k = 0; k < env.model.num_tags + 8; k++)
      reads.push_back(timeout_read(base + 3 + k, 1'b0));
    // Wait for every required completion, since the reads that never left stay optional
    waited = 0;
    while ((refusal_open() > 0 || !env.ctrl[0].rx_idle()) && waited < 60000) begin
      cycles(1, 1);
      waited++;
    end
    cycles(600, 1);
    timeout_answering = 1'b0;
    port_log_on = 1'b0;
    cycles(2, 1);
    check_timeout_log(reads, 3);
  endtask

  // Check the logged ports of a timeout round, whose first reads waited at side B's port
  task check_timeout_log(bn_pred reads[$], int unsigned held);
    int unsigned host_key[int unsigned];
    int unsigned cpl_count[int unsigned];
    realtime last_left[int unsigned];
    int unsigned ca_seen;
    int unsigned data_seen;
    int unsigned wrong_data;
    int unsigned reused;
    int unsigned late_sent;
    int unsigned answered;
    int unsigned tag;
    int unsigned key;
    bit ok;

    // Check that no read left side B with a tag whose read is still on the link
    reused = 0;
    late_sent = 0;
    foreach (port_log[1][i]) begin
      if (!port_log[1][i].transmit || port_log[1][i].cls != CLS_NP) continue;
      tag = int'(hdr_req_tag(port_log[1][i].hdr));
      for (int k = 0; k < held; k++)
        if (hdr_addr(port_log[1][i].hdr) == reads[k].out.addr()) late_sent++;
      if (last_left.exists(tag)) begin
        ok = 1'b0;
        foreach (timeout_answers[j])
          if (int'(cpl_tag(timeout_answers[j].hdr)) == tag && timeout_answers[j].t_enter != 0
              && timeout_answers[j].t_enter > last_left[tag]
              && timeout_answers[j].t_enter < port_log[1][i].when)
            ok = 1'b1;
        if (!ok) begin
          reused++;
          say($sformatf("tag %0d left again %0d cycles after its read, before its answer: %032x",
                        tag, int'((port_log[1][i].when - last_left[tag]) / env.ctrl[1].period_ns),
                        port_log[1][i].hdr));
        end
      end
      last_left[tag] = port_log[1][i].when;
      env.check(tag < env.model.num_tags, $sformatf("bridge tag %0d below NUM_TAGS", tag));
    end
    say($sformatf("%0d of the %0d reads that waited left side B afterwards", late_sent, held));
    env.check(reused == 0, $sformatf(
              "no read left side B with a tag outstanding on the link (%0d did)", reused));

    // Check one completion per read at side A, and no data but the read's own
    foreach (reads[k]) begin
      key = {hdr_req_id(reads[k].request.hdr), 6'd0, hdr_req_tag(reads[k].request.hdr)};
      host_key[key] = k;
      cpl_count[key] = 0;
    end
    ca_seen = 0;
    data_seen = 0;
    wrong_data = 0;
    foreach (port_log[0][i]) begin
      if (!port_log[0][i].transmit || port_log[0][i].cls != CLS_CPL) continue;
      key = bn_scoreboard::cpl_key(port_log[0][i].hdr);
      if (!host_key.exists(key)) continue;
      cpl_count[key]++;
      if (cpl_status(port_log[0][i].hdr) == CPL_CA) ca_seen++;
      if (hdr_has_data(port_log[0][i].hdr)) begin
        data_seen++;
        for (int b = 0; b < 16; b++)
          if (port_log[0][i].data[8*b+:8]
              != env_t::memory_byte(reads[host_key[key]].out.addr() + 64'(b))) begin
            wrong_data++;
            break;
          end
      end
    end
    foreach (cpl_count[key])
      env.check(cpl_count[key] == 1, $sformatf("read %0d got %0d completions at side A",
                                               host_key[key], cpl_count[key]));
    say($sformatf("side A got %0d Completer Aborts and %0d completions with data", ca_seen,
                  data_seen));
    env.check(wrong_data == 0, $sformatf(
              "no completion at side A carried the data of another read (%0d did)", wrong_data));

    // Check the counters against what the ports saw
    answered = 0;
    foreach (timeout_answers[j]) answered += timeout_answers[j].t_enter != 0;
    void'(env.reg_read_expect(1, REG_CNT_TIMEOUT, ca_seen));
    env.drain();
    env.check(env.last_reg_value(1) == ca_seen, $sformatf(
              "CNT_TIMEOUT of side B counts %0d timeouts, one per Completer Abort (%0d)",
              env.last_reg_value(1), ca_seen));
    void'(env.reg_read_expect(1, REG_CNT_UNEXP_CPL, answered));
    env.drain();
    env.check(env.last_reg_value(1) == answered, $sformatf(
              "CNT_UNEXP_CPL of side B counts %0d late completions, all %0d answers",
              env.last_reg_value(1), answered));

    // Forget the reads that never left, and let the last tags leave their quarantine
    env.sb.forget_optional();
    env.model.orphaned[1].delete();
    env.model.read_by_tag[1].delete();
    cycles(20 * TIMEOUT_TICK, 1);
    close_round();
  endtask

  // A read leaves side B just before its tag's age reaches the timeout, while the reads
  // behind it keep every tag in use. Its answer comes 300 to 400 cycles after it left, inside
  // two timeout intervals, so it must meet the read's own tag and never the next read's.
  task late_leave_round(int unsigned index, int unsigned delay);
    bn_pred reads[$];
    int unsigned base;
    int unsigned taken_before;
    int unsigned waited;
    int unsigned key;
    realtime left_at;
    realtime abort_at;
    base = 512 + 96 * index;
    env.reg_write(1, REG_CNT_TIMEOUT, 0);
    env.reg_write(1, REG_CNT_UNEXP_CPL, 0);
    env.drain();
    timeout_answers.delete();
    timeout_answering = 1'b1;
    fork
      timeout_completer();
    join_none
    log_ports();

    // Send one read with side B's NP ready low
    say($sformatf("side B NP ready rises %0d cycles after side A takes a read, then %0d more reads",
                  delay, env.model.num_tags + 7));
    env.ctrl[1].tx_ready_pct[1] = 0;
    taken_before = env.ctrl[0].rx_first[CLS_NP];
    reads.push_back(timeout_read(base, 1'b1));
    waited = 0;
    while (env.ctrl[0].rx_first[CLS_NP] == taken_before && waited < 2000) begin
      cycles(1, 0);
      waited++;
    end
    env.check(env.ctrl[0].rx_first[CLS_NP] != taken_before, "side A took the first read");

    // Raise the ready, then fill every other tag and queue reads behind them
    cycles(delay, 1);
    env.ctrl[1].tx_ready_pct[1] = 100;
    for (int k = 1; k < env.model.num_tags + 8; k++) reads.push_back(timeout_read(base + k, 1'b0));

    // Wait for every required completion and the late answers
    waited = 0;
    while ((refusal_open() > 0 || !env.ctrl[0].rx_idle()) && waited < 60000) begin
      cycles(1, 1);
      waited++;
    end
    cycles(600, 1);
    timeout_answering = 1'b0;
    port_log_on = 1'b0;
    cycles(2, 1);

    // Find when the first read left side B and when its Completer Abort reached side A
    left_at = 0;
    abort_at = 0;
    key = {hdr_req_id(reads[0].request.hdr), 6'd0, hdr_req_tag(reads[0].request.hdr)};
    foreach (port_log[1][i])
      if (port_log[1][i].transmit && port_log[1][i].cls == CLS_NP
          && hdr_addr(port_log[1][i].hdr) == reads[0].out.addr())
        left_at = port_log[1][i].when;
    foreach (port_log[0][i])
      if (port_log[0][i].transmit && port_log[0][i].cls == CLS_CPL && abort_at == 0
          && bn_scoreboard::cpl_key(port_log[0][i].hdr) == key)
        abort_at = port_log[0][i].when;

    // A read that left gets a whole timeout window from its first beat
    if (left_at == 0) begin
      say("first read timed out before it left side B");
    end else begin
      say($sformatf("first read left side B, its completion reached side A %0d cycles of B later",
                    int'((abort_at - left_at) / env.ctrl[1].period_ns)));
      env.check(abort_at == 0
                || abort_at - left_at >= real'(7 * TIMEOUT_TICK) * env.ctrl[1].period_ns,
                $sformatf("read that left side B timed out at least 7 ticks later (%0d cycles)",
                          int'((abort_at - left_at) / env.ctrl[1].period_ns)));
    end
    check_timeout_log(reads, 1);
  endtask

  // Writes or reads waiting inside a side's transmit unit when its bus master enable falls.
  // The depth of the enable's synchronizer is not visible at the ports, so 8 cycles are allowed.
  localparam int unsigned BME_SYNC_CYCLES = 8;
  bit bme_watch_on;
  int unsigned bme_escaped;

  // Log any forwarded request taken at side y once the enable has been clear for longer than
  // its synchronizer
  task watch_bme(int y);
    int unsigned clear_for;
    bme_escaped = 0;
    clear_for = 0;
    while (bme_watch_on) begin
      @(posedge env.ctrl[y].vif.clk);
      clear_for = env.ctrl[y].vif.bus_master_en ? 0 : clear_for + 1;
      if (clear_for > BME_SYNC_CYCLES && env.ctrl[y].vif.tx_sop
          && ((env.ctrl[y].vif.tx_p_valid && env.ctrl[y].vif.tx_p_ready)
              || (env.ctrl[y].vif.tx_np_valid && env.ctrl[y].vif.tx_np_ready))) begin
        say($sformatf("request taken at %s %0d cycles after its enable fell: %032x",
                      env.ctrl[y].name, clear_for, env.ctrl[y].vif.tx_hdr));
        bme_escaped++;
      end
    end
  endtask

  task test_egress_bme_held();
    int unsigned delays[4] = '{50, 450, 850, 2000};
    setup();
    env.sb.optional_err[0][ERR_UR] = 1'b1;
    for (int reads = 0; reads < 2; reads++) begin
      for (int above = 0; above < 3; above++) begin
        foreach (delays[d]) bme_round(reads, 1'b0, above, delays[d]);
      end
      bme_round(reads, 1'b1, 0, delays[0]);
      bme_round(reads, 1'b1, 0, delays[3]);
    end
    env.sb.optional_err[0].delete();
  endtask

  // One round each of writes and reads, with one request of four leaving before the enable falls
  task test_egress_bme_short();
    setup();
    env.sb.optional_err[0][ERR_UR] = 1'b1;
    bme_round(1'b0, 1'b0, 1, 50);
    bme_round(1'b1, 1'b0, 1, 50);
    env.sb.optional_err[0].delete();
  endtask

  // Writes of several beats held toward each side in turn when its enable falls, one write
  // having left before. Writes sent after the enable returns must leave whole.
  task test_egress_bme_long();
    bme_long(1'b0);
  endtask

  // The same with the writes held by the P ready, the first one presented at the port
  task test_egress_bme_long_ready();
    bme_long(1'b1);
  endtask

  task bme_long(bit by_ready);
    int unsigned lengths[3] = '{128, 256, 512};
    int unsigned above;
    above = by_ready ? 0 : 1;
    setup();

    // Hold writes of each length toward side B, then toward side A
    for (int y = 1; y >= 0; y--) begin
      foreach (lengths[i]) begin
        bme_round(1'b0, by_ready, above, 50, lengths[i], y);
        bme_return_round(y, 4 - above);
      end
    end
  endtask

  // Writes toward side y once its enable is set again. Each must leave once, whole and in
  // order, and the drops of the round before must stay counted once each.
  task bme_return_round(int y, int unsigned dropped);
    int unsigned lengths[4] = '{512, 128, 256, 16};
    int x;
    int unsigned left_before;
    int unsigned left;
    x = 1 - y;
    say($sformatf("writes of 512, 128, 256 and 16 bytes toward %s with its enable set again",
                  env.ctrl[y].name));
    left_before = env.ctrl[y].tx_first[CLS_P];
    foreach (lengths[k])
      void'(env.send(x, make_write(BAR2 + off(32'h6000 + 512 * k), lengths[k], BAR_2,
                                   9200 + 8 * y + k)));
    env.drain(4000);
    left = env.ctrl[y].tx_first[CLS_P] - left_before;
    env.check(left == 4 && env.sb.pending() == 0, $sformatf(
              "%s sent %0d posted TLPs for the 4 writes, %0d expectations left", env.ctrl[y].name,
              left, env.sb.pending()));

    // Read the drop count again
    void'(env.reg_read_expect(y, REG_CNT_PEER_DROP, dropped));
    settle(y, 2000);
    env.check(env.last_reg_value(y) == dropped, $sformatf(
              "CNT_PEER_DROP of %s counts %0d after the enable returned, %0d expected",
              env.ctrl[y].name, env.last_reg_value(y), dropped));
    close_round();
  endtask

  // Requests from side x wait for side y's header credits, or for its transmit ready when
  // by_ready is set. The writes carry write_bytes each, and the reads always ask for 16 bytes.
  task bme_round(bit reads, bit by_ready, int unsigned above, int unsigned delay,
                 int unsigned write_bytes = 16, int y = 1);
    bn_tlp tlp;
    bn_pred pred;
    int x;
    int kind;
    int unsigned stride;
    int unsigned left_before;
    int unsigned left;
    bn_class_e cls;
    x = 1 - y;
    kind = reads ? 2 : 0;
    cls  = reads ? CLS_NP : CLS_P;
    stride = write_bytes > 64 ? write_bytes : 64;
    say($sformatf("%s with %s's %s, %s back %0d cycles after the enable falls",
                  reads ? string'("reads") : write_bytes == 16 ? string'("writes") :
                  $sformatf("%0d-byte writes", write_bytes), env.ctrl[y].name,
                  by_ready ? string'("transmit ready low") :
                  $sformatf("header credits %0d above consumed", above),
                  by_ready ? string'("ready") : "credits", delay));
    env.reg_write(y, REG_CNT_PEER_DROP, 0);
    env.drain(4000);

    // Send four requests, of which those beyond the credits must never leave
    if (by_ready) env.ctrl[y].tx_ready_pct[int'(cls)] = 0;
    else hold_credits(y, kind, above);
    left_before = env.ctrl[y].tx_first[cls];
    for (int k = 0; k < 4; k++) begin
      tlp = reads ? make_read(x, BAR2 + off(32'h5000 + 64 * k), 16, BAR_2)
                  : make_write(BAR2 + off(32'h5000 + stride * k), write_bytes, BAR_2,
                               8000 + 16 * delay + k);
      if (k < above) begin
        void'(env.send(x, tlp));
      end else if (!reads) begin
        env.send_egress_drop(x, tlp);
      end else begin
        pred = env.send_egress_refused(x, tlp);
        env.check(pred.route == ROUTE_FWD, $sformatf("read toward %s is forwarded at ingress",
                                                     env.ctrl[y].name));
      end
    end
    cycles(100, y);
    left = env.ctrl[y].tx_first[cls] - left_before;
    env.check(left == above, $sformatf("%0d of 4 requests left before the enable fell, %0d expected",
                                       left, above));

    // Clear the enable, then return the credits
    bme_watch_on = 1'b1;
    fork
      watch_bme(y);
    join_none
    env.model.side[y].cfg.bus_master_en = 1'b0;
    env.drive_cfg(y);
    cycles(delay, y);
    if (by_ready) env.ctrl[y].tx_ready_pct[int'(cls)] = 100;
    else return_credits(y, kind);
    settle(y, 4000);
    bme_watch_on = 1'b0;
    cycles(1, y);
    left = env.ctrl[y].tx_first[cls] - left_before;
    env.check(bme_escaped == 0 && left == above, $sformatf(
              "no request left %s once its enable was clear (%0d did, %0d left in all)",
              env.ctrl[y].name, bme_escaped, left));
    if (!reads) begin
      void'(env.reg_read_expect(y, REG_CNT_PEER_DROP, 4 - above));
      settle(y, 2000);
      env.check(env.last_reg_value(y) == 4 - above, $sformatf(
                "CNT_PEER_DROP of %s counts %0d of %0d held writes", env.ctrl[y].name,
                env.last_reg_value(y), 4 - above));
    end
    env.model.side[y].cfg.bus_master_en = 1'b1;
    env.drive_cfg(y);
    cycles(20, y);
    env.drain(4000);
    close_round();
  endtask

  // Reads and a peer register read of side A waiting toward side B when A's link goes down,
  // then when A is reset
  task test_egress_requester_down();
    setup();
    requester_down_round(1'b0);
    requester_down_round(1'b1);
  endtask

  task requester_down_round(bit reset);
    bn_tlp second;
    bn_tlp peer;
    bn_pred pred;
    int unsigned np_before;
    int unsigned cpl_before;
    int unsigned np_down;
    int unsigned cpl_down;
    say("side B holds its non-posted header credits one above the consumed count");
    hold_credits(1, 2, 1);
    np_before = env.ctrl[1].tx_first[CLS_NP];
    cpl_before = env.ctrl[0].tx_first[CLS_CPL];

    // The first read is answered, the second and the peer read wait and are never expected
    void'(env.read(0, BAR2 + off(32'h1000), 16, BAR_2));
    second = make_read(0, BAR2 + off(32'h2000), 16, BAR_2);
    pred = env.predict(0, second);
    env.check(pred.route == ROUTE_FWD, "second read is forwarded at ingress");
    env.ctrl[0].send(second);
    peer = new();
    peer.make_request(1'b0, BAR0 + off(int'(REG_PEER_SPAD)), 4, env_t::SHARED_RID, env.take_tag(0),
                      BAR_0);
    pred = env.predict(0, peer);
    env.check(pred.route == ROUTE_INT, "PEER_SPAD read goes to side B's registers");
    env.ctrl[0].send(peer);
    settle(0, 2000);
    env.check(env.ctrl[1].tx_first[CLS_NP] - np_before == 1 && env.ctrl[0].tx_first[CLS_CPL]
              - cpl_before == 1, "first read left side B and its completion reached side A");

    // Take side A away for 1000 cycles, then return side B's credits
    np_down = env.ctrl[1].tx_first[CLS_NP];
    if (reset) begin
      say("side A reset for 1000 cycles, then side B's credits return");
      env.ctrl[0].vif.rst_n = 1'b0;
      env.ctrl[0].abort_rx();
      restart_credits(0);
      env.model.side[0].reset();
      env.model.side[0].in_reset = 1'b1;
      cycles(1000, 0);
      @(posedge env.ctrl[0].vif.clk);
      #0.3;
      env.ctrl[0].vif.rst_n = 1'b1;
      while (env.ctrl[0].vif.rst) cycles(1, 0);
      env.model.side[0].in_reset = 1'b0;
    end else begin
      say("side A link down for 1000 cycles, then side B's credits return");
      env.model.side[0].link = LINK_DOWN;
      env.ctrl[0].set_link(LINK_DOWN);
      cycles(1000, 0);
      env.model.side[0].link = LINK_L0;
      env.ctrl[0].set_link(LINK_L0);
    end
    cpl_down = env.ctrl[0].tx_first[CLS_CPL];
    cycles(100, 0);
    return_credits(1, 2);
    cycles(3000, 0);
    env.check(env.ctrl[1].tx_first[CLS_NP] == np_down, $sformatf(
              "no read of side A left side B after A went away (%0d did)",
              env.ctrl[1].tx_first[CLS_NP] - np_down));
    env.check(env.ctrl[0].tx_first[CLS_CPL] == cpl_down, $sformatf(
              "no completion reached side A after it came back (%0d did)",
              env.ctrl[0].tx_first[CLS_CPL] - cpl_down));
    close_round();

    say("reads from side A after it comes back");
    if (reset) begin
      env.wait_quarantine();
      env.configure(0);
      env.drain();
    end
    void'(env.read(0, BAR2 + off(32'h3000), 64, BAR_2));
    void'(env.reg_read(0, REG_PEER_SPAD + 13'd4));
    void'(env.read(0, BAR2 + off(32'h3100), 16, BAR_2));
    env.drain(6000);
    env.check(env.sb.pending() == 0, "reads after side A came back completed");
    close_round();
  endtask

  // Reads of side A wait for side B's NP ready when A's link goes down, and the ready returns
  // while A is still down
  task test_requester_down_ready();
    bn_tlp tlp;
    bn_pred pred;
    int unsigned np_before;
    setup();

    // Hold two reads at side B's port
    say("side B NP ready held low, two reads from side A");
    env.ctrl[1].tx_ready_pct[1] = 0;
    np_before = env.ctrl[1].tx_first[CLS_NP];
    for (int k = 0; k < 2; k++) begin
      tlp = make_read(0, BAR2 + off(32'h4000 + 64 * k), 16, BAR_2);
      pred = env.predict(0, tlp);
      env.check(pred.route == ROUTE_FWD, "read toward side B is forwarded at ingress");
      env.ctrl[0].send(tlp);
    end
    cycles(300, 1);
    env.check(env.ctrl[1].tx_first[CLS_NP] == np_before, "both reads wait at side B's port");

    // Take side A down, then give side B its ready back
    say("side A link down, side B NP ready high 100 cycles later, side A back after 1000 more");
    env.model.side[0].link = LINK_DOWN;
    env.ctrl[0].set_link(LINK_DOWN);
    cycles(100, 1);
    env.ctrl[1].tx_ready_pct[1] = 100;
    cycles(1000, 1);
    env.check(env.ctrl[1].tx_first[CLS_NP] == np_before, $sformatf(
              "no read of side A left side B while A was down (%0d did)",
              env.ctrl[1].tx_first[CLS_NP] - np_before));
    env.model.side[0].link = LINK_L0;
    env.ctrl[0].set_link(LINK_L0);
    cycles(100, 0);
    close_round();

    // Check that reads work again
    say("reads from side A after it comes back");
    void'(env.read(0, BAR2 + off(32'h4100), 16, BAR_2));
    void'(env.read(0, BAR2 + off(32'h4200), 64, BAR_2));
    env.drain(6000);
    env.check(env.sb.pending() == 0, "reads after side A came back completed");
    close_round();
  endtask

  // Both outcomes of a read from side x that may meet side y unavailable. Both are optional,
  // so that a data completion can pass the UR one that did not come.
  function void expect_either_read(int x, bn_tlp tlp, output bn_pred forwarded,
                                   output bn_pred refused);
    bit in_reset;
    in_reset = env.model.side[1 - x].in_reset;
    env.model.side[1 - x].in_reset = 1'b1;
    refused = env.model.predict(x, tlp);
    env.model.side[1 - x].in_reset = in_reset;
    forwarded = env.model.predict(x, tlp);
    refused.optional = 1'b1;
    forwarded.optional = 1'b1;
    env.sb.add(refused);
    env.sb.add(forwarded);
  endfunction

  // Two writes of side A wait whole in side B's transmit unit while A is reset. A new write
  // and an IDO read of the same requester follow before B can send, and the read must still
  // leave after the new write.
  task test_reset_held_writes();
    setup();
    held_writes_round(1'b0);
    held_writes_round(1'b1);
  endtask

  // Hold the writes by side B's posted header credits, or by its P ready when by_ready is set
  task held_writes_round(bit by_ready);
    string hold;
    logic [15:0] requester;
    bn_pred held[2];
    bn_tlp fresh_tlp;
    bn_tlp read_tlp;
    bn_pred fresh;
    bn_pred fresh_dropped;
    bn_pred read;
    bn_pred read_refused;
    bit fresh_sent;
    bit read_sent;
    realtime fresh_at;
    realtime read_at;
    int unsigned held_left[2];
    int unsigned fresh_left;
    int unsigned read_left;
    int unsigned p_before;
    int unsigned np_before;
    hold = by_ready ? "P ready" : "posted header credits";
    requester = env.host_rid(0, 3);
    log_ports();

    // Hold side B's posted TLPs and send two writes
    say($sformatf("side B %s held, two writes from side A", hold));
    if (by_ready) env.ctrl[1].tx_ready_pct[0] = 0;
    else hold_credits(1, 0, 0);
    p_before = env.ctrl[1].tx_first[CLS_P];
    np_before = env.ctrl[1].tx_first[CLS_NP];
    for (int k = 0; k < 2; k++) begin
      held[k] = env.write(0, BAR2 + off(32'h6000 + 128 * k + 64 * by_ready), 64, BAR_2,
                          9500 + 2 * k + by_ready, requester);
      held[k].optional = 1'b1;
    end
    cycles(300, 1);
    env.check(env.ctrl[1].tx_first[CLS_P] == p_before, "both writes wait at side B");

    // Pulse side A's reset and bring A back
    say("side A reset for 20 cycles");
    env.ctrl[0].vif.rst_n = 1'b0;
    env.ctrl[0].abort_rx();
    restart_credits(0);
    env.model.side[0].reset();
    env.model.side[0].in_reset = 1'b1;
    cycles(20, 0);
    @(posedge env.ctrl[0].vif.clk);
    #0.3;
    env.ctrl[0].vif.rst_n = 1'b1;
    while (env.ctrl[0].vif.rst) cycles(1, 0);
    env.model.side[0].in_reset = 1'b0;
    env.wait_quarantine();
    env.configure(0);
    cycles(400, 0);

    // Send a new write and an IDO read of the same requester. Both may still meet side B
    // unavailable, because the handshake can wait for the held writes.
    say("side A sends a new write and an IDO read of the same requester");
    fresh_tlp = new();
    fresh_tlp.make_request(1'b1, BAR2 + off(32'h6400 + 64 * by_ready), 64, requester,
                           env.take_tag(0), BAR_2);
    fresh_tlp.fill(9510 + by_ready);
    expect_either(0, fresh_tlp, fresh, fresh_dropped);
    read_tlp = new();
    read_tlp.make_request(1'b0, BAR2 + off(32'h6800 + 64 * by_ready), 16, requester,
                          env.take_tag(0), BAR_2);
    read_tlp.set_attr(1'b1, 1'b0);
    expect_either_read(0, read_tlp, read, read_refused);
    env.ctrl[0].send(fresh_tlp);
    env.ctrl[0].send(read_tlp);
    cycles(400, 1);
    env.check(env.ctrl[1].tx_first[CLS_NP] == np_before, $sformatf(
              "IDO read waits while the new write of its requester is held (%0d left)",
              env.ctrl[1].tx_first[CLS_NP] - np_before));

    // Release side B's posted TLPs and let everything leave
    say($sformatf("side B %s returned", hold));
    if (by_ready) env.ctrl[1].tx_ready_pct[0] = 100;
    else return_credits(1, 0);
    cycles(2000, 1);
    port_log_on = 1'b0;
    cycles(2, 1);

    // Count what left side B
    held_left = '{0, 0};
    fresh_left = 0;
    read_left = 0;
    fresh_at = 0;
    read_at = 0;
    foreach (port_log[1][i]) begin
      if (!port_log[1][i].transmit) continue;
      for (int k = 0; k < 2; k++)
        if (port_log[1][i].cls == CLS_P && hdr_addr(port_log[1][i].hdr) == held[k].out.addr())
          held_left[k]++;
      if (port_log[1][i].cls == CLS_P && hdr_addr(port_log[1][i].hdr) == fresh.out.addr()) begin
        fresh_left++;
        fresh_at = port_log[1][i].when;
      end
      if (port_log[1][i].cls == CLS_NP && hdr_addr(port_log[1][i].hdr) == read.out.addr()) begin
        read_left++;
        read_at = port_log[1][i].when;
      end
    end
    say($sformatf("held writes left side B %0d and %0d times", held_left[0], held_left[1]));
    env.check(held_left[0] <= 1 && held_left[1] <= 1 && (held_left[1] == 0 || held_left[0] == 1),
              "each held write left whole at most once, in order");

    // Keep the outcome of each new request that happened
    fresh_sent = !waiting(fresh);
    read_sent = !waiting(read);
    resolve_either(0, fresh_tlp, fresh, fresh_dropped);
    env.check(read_sent != !waiting(read_refused), $sformatf(
              "IDO read was forwarded or refused with UR, exactly once (%s)",
              read_sent ? string'("forwarded") : "refused"));
    if (read_sent) env.sb.withdraw(read_refused);
    else env.sb.withdraw(read);
    say($sformatf("new write %s, IDO read %s", fresh_sent ? string'("forwarded") :
                  "dropped with ERR_PEER_DROP", read_sent ? string'("forwarded") :
                  "refused with UR"));

    // Check each left side B only when forwarded, and the read after the write
    env.check(fresh_left == int'(fresh_sent) && read_left == int'(read_sent), $sformatf(
              "new write and IDO read left side B %0d and %0d times", fresh_left, read_left));
    if (fresh_sent && read_sent)
      env.check(read_at > fresh_at, $sformatf(
                "IDO read left side B after the new write of its requester (%0d cycles apart)",
                int'((read_at - fresh_at) / env.ctrl[1].period_ns)));
    env.sb.forget_optional();
    close_round();
  endtask

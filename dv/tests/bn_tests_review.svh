// Top-level tests: design review cases at the transmit port and on the completion path
// Included in the body of class bn_tests.

  // Transmit port beats of one channel, in cycles of that side counted from the start of a watch
  int unsigned take_sop_cycle[$];
  int unsigned take_eop_cycle[$];

  // Log the first and last beats taken on channel c of side s until count TLPs have ended
  task watch_takes(int s, int c, int unsigned count, int unsigned max_cycles);
    logic [2:0] valids;
    logic [2:0] readies;
    int unsigned cycle;
    take_sop_cycle.delete();
    take_eop_cycle.delete();
    cycle = 0;
    while (take_eop_cycle.size() < count && cycle < max_cycles) begin
      @(posedge env.ctrl[s].vif.clk);
      cycle++;
      valids = {env.ctrl[s].vif.tx_cpl_valid, env.ctrl[s].vif.tx_np_valid, env.ctrl[s].vif.tx_p_valid};
      readies = {env.ctrl[s].vif.tx_cpl_ready, env.ctrl[s].vif.tx_np_ready, env.ctrl[s].vif.tx_p_ready};
      if (env.ctrl[s].vif.rst || !(valids[c] && readies[c])) continue;
      if (env.ctrl[s].vif.tx_sop) take_sop_cycle.push_back(cycle);
      if (env.ctrl[s].vif.tx_eop) take_eop_cycle.push_back(cycle);
    end
  endtask

  // Queue posted writes from side A at side B's transmit port with its posted ready low
  task queue_writes_at_b(int unsigned count, int unsigned size, logic [31:0] base);
    int unsigned taken_before;
    int unsigned waited;
    env.ctrl[1].tx_ready_pct[0] = 0;
    taken_before = env.ctrl[0].rx_first[CLS_P];
    for (int unsigned k = 0; k < count; k++) begin
      void'(env.write(0, BAR2 + off(base + 64 * k * ((size + 63) / 64)), size, BAR_2));
    end

    // Wait until side A has taken them all, then let them reach side B's port
    waited = 0;
    while (env.ctrl[0].rx_first[CLS_P] - taken_before < count && waited < 2000) begin
      cycles(1, 0);
      waited++;
    end
    env.check(env.ctrl[0].rx_first[CLS_P] - taken_before == count, $sformatf(
              "side A took the %0d writes of %0d bytes", count, size));
    cycles(300, 1);
  endtask

  // One-dword writes queued at side B leave on consecutive cycles once its posted ready stays
  // high, because a single-beat TLP can follow the one before it in the next cycle
  task test_review_tx_back_to_back();
    int unsigned worst;
    setup(1'b0);
    say("six one-dword writes from side A wait at side B's transmit port, posted ready low");
    queue_writes_at_b(6, 4, 32'h2000);

    // Open the port and log when each write leaves
    say("side B's posted ready goes high and stays high");
    env.ctrl[1].tx_ready_pct[0] = 100;
    watch_takes(1, 0, 6, 400);
    env.check(take_sop_cycle.size() == 6, $sformatf(
              "all six writes left side B (%0d)", take_sop_cycle.size()));

    // Compare each start with the end of the write before it
    worst = 0;
    for (int k = 1; k < take_sop_cycle.size(); k++) begin
      say($sformatf("write %0d starts %0d cycles after write %0d ended", k,
                    take_sop_cycle[k] - take_eop_cycle[k-1], k - 1));
      if (take_sop_cycle[k] - take_eop_cycle[k-1] > worst)
        worst = take_sop_cycle[k] - take_eop_cycle[k-1];
    end
    env.check(worst == 1, $sformatf(
              "each one-dword write starts in the cycle after the one before it ends (worst %0d)",
              worst));
    env.drain();
    env.check(env.sb.pending() == 0, "the writes matched the model");
  endtask

  // Two 128-byte writes at side B with posted data credits for exactly both. The second may
  // start as soon as the first ends, as it does with ample credits.
  task credit_window_round(bit tight, output int unsigned gap);
    string what;
    what = tight ? "16 posted data credits, exactly the two writes" : "ample posted data credits";
    say($sformatf("two 128-byte writes from side A at side B's transmit port, %s", what));
    if (tight) hold_credits(1, 1, 16);
    queue_writes_at_b(2, 128, tight ? 32'h6000 : 32'h5000);

    // Open the port and measure the start of the second write against the end of the first
    env.ctrl[1].tx_ready_pct[0] = 100;
    watch_takes(1, 0, 2, 400);
    env.check(take_eop_cycle.size() == 2, $sformatf(
              "both writes left side B with %s (%0d)", what, take_eop_cycle.size()));
    gap = take_sop_cycle.size() == 2 ? take_sop_cycle[1] - take_eop_cycle[0] : 0;
    say($sformatf("second write starts %0d cycles after the first ended, %s", gap, what));
    if (tight) return_credits(1, 1);
    env.drain();
  endtask

  task test_review_credit_window();
    int unsigned ample_gap;
    int unsigned tight_gap;
    setup(1'b0);
    credit_window_round(1'b0, ample_gap);
    env.check(ample_gap == 1, $sformatf(
              "with ample credits the second write starts in the cycle after the first ends (%0d)",
              ample_gap));
    credit_window_round(1'b1, tight_gap);
    env.check(tight_gap == 1, $sformatf(
              "with credits for exactly both writes the second starts in the cycle after the first ends (%0d)",
              tight_gap));
    env.check(env.sb.pending() == 0, "the writes matched the model");
  endtask

  // Completions at side A's transmit port whose payload differs from their Length
  int unsigned bad_length_cpls;
  bit length_watch_on;

  task watch_cpl_lengths(int s);
    int unsigned dwords;
    bit open;
    logic [HDR_W-1:0] hdr;
    bad_length_cpls = 0;
    open = 1'b0;
    dwords = 0;
    hdr = '0;
    while (length_watch_on) begin
      @(posedge env.ctrl[s].vif.clk);
      if (env.ctrl[s].vif.rst || !(env.ctrl[s].vif.tx_cpl_valid && env.ctrl[s].vif.tx_cpl_ready))
        continue;
      if (env.ctrl[s].vif.tx_sop) begin
        open = 1'b1;
        dwords = 0;
        hdr = env.ctrl[s].vif.tx_hdr;
      end
      dwords += int'(env.ctrl[s].vif.tx_dw_count);
      if (open && env.ctrl[s].vif.tx_eop) begin
        open = 1'b0;
        if (hdr_has_data(hdr) && dwords != int'(hdr_len_dw(hdr))) begin
          bad_length_cpls++;
          say($sformatf("completion with Length %0d and %0d payload dwords left side %s",
                        hdr_len_dw(hdr), dwords, s == 0 ? "A" : "B"));
        end
      end
    end
  endtask

  // A completion whose payload is shorter than its Length is malformed and dropped at side B.
  // The read stays outstanding, so the proper completion that follows must reach side A as
  // usual.
  task test_review_cpl_malformed();
    bn_tlp request;
    bn_tlp parts[$];
    bn_tlp truncated;
    bn_pred pred;
    int unsigned waited;
    setup();

    // Hold the read at side B's completer, answered as one completion
    say("side A reads 128 bytes through BAR2, side B's completer holds the read");
    env.completer_on[1] = 1'b0;
    env.completer_split[1] = 4096;
    void'(env.read(0, BAR2 + off(32'h7000), 128, BAR_2));
    waited = 0;
    while (env.held_reads[1].size() == 0 && waited < 4000) begin
      cycles(1, 1);
      waited++;
    end
    env.check(env.held_reads[1].size() == 1, "the read left side B and is held by its completer");
    if (env.held_reads[1].size() == 0) return;
    request = env.held_reads[1].pop_front();
    env.completion_parts(1, request, parts);
    env.check(parts.size() == 1 && hdr_len_dw(parts[0].hdr) == 32,
              "the read is answered by one completion of 32 dwords");

    // Send the completion with half its payload, then the proper one
    length_watch_on = 1'b1;
    fork
      watch_cpl_lengths(0);
    join_none
    truncated = parts[0].copy();
    truncated.payload = truncated.payload[0:63];
    say($sformatf("side B receives %s with 16 payload dwords", truncated.describe()));
    pred = new();
    pred.ingress = 1;
    pred.route = ROUTE_DROP;
    pred.err_valid = 1'b1;
    pred.err_kind = ERR_MALFORMED;
    pred.request = truncated;
    env.sb.add(pred);
    env.ctrl[1].send(truncated);
    cycles(200, 1);
    say("side B receives the proper completion");
    void'(env.send(1, parts[0]));
    env.drain(4000);
    length_watch_on = 1'b0;
    cycles(2, 0);

    env.check(bad_length_cpls == 0, $sformatf(
              "no completion whose payload differs from its Length left side A (%0d did)",
              bad_length_cpls));
    env.check(env.sb.pending() == 0, "the proper completion reached side A and the malformed one was reported");
    env.completer_split[1] = 64;
    env.completer_on[1] = 1'b1;
  endtask

  // Clear side B's error counters, hold its completer and watch side A's completion lengths
  task malformed_start();
    env.reg_write(1, REG_CNT_MALFORMED, 0);
    env.reg_write(1, REG_CNT_UNEXP_CPL, 0);
    env.drain();
    env.completer_on[1] = 1'b0;
    length_watch_on = 1'b1;
    fork
      watch_cpl_lengths(0);
    join_none
  endtask

  // Hold one read of side A at side B's completer and cut its answer into completions of
  // split bytes
  task hold_read_at_b(logic [31:0] offset, int unsigned size, int unsigned split,
                      ref bn_tlp parts[$]);
    bn_tlp request;
    int unsigned waited;
    say($sformatf("side A reads %0d bytes through BAR2, side B's completer holds the read", size));
    void'(env.read(0, BAR2 + off(offset), size, BAR_2));
    waited = 0;
    while (env.held_reads[1].size() == 0 && waited < 4000) begin
      cycles(1, 1);
      waited++;
    end
    env.check(env.held_reads[1].size() == 1, "the read left side B and is held by its completer");
    parts.delete();
    if (env.held_reads[1].size() == 0) return;
    request = env.held_reads[1].pop_front();
    env.completer_split[1] = split;
    env.completion_parts(1, request, parts);
    env.check(parts.size() == size / split, $sformatf(
              "the read is answered by %0d completions (%0d made)", size / split, parts.size()));
    foreach (parts[i])
      env.check(hdr_len_dw(parts[i].hdr) == 10'(split / 4), $sformatf(
                "completion %0d has %0d dwords", i, split / 4));
  endtask

  // Send side B a completion whose payload differs from its Length. Side B must drop it whole
  // and report it as malformed, and nothing else.
  function void send_malformed_at_b(bn_tlp cpl);
    bn_pred pred;
    say($sformatf("side B receives %s with %0d payload dwords", cpl.describe(), cpl.payload_dw()));
    pred = new();
    pred.ingress = 1;
    pred.route = ROUTE_DROP;
    pred.err_valid = 1'b1;
    pred.err_kind = ERR_MALFORMED;
    pred.request = cpl;
    env.sb.add(pred);
    env.ctrl[1].send(cpl);
  endfunction

  // Check that the read ended as if the malformed completion had never come
  task malformed_outcome();
    env.drain(4000);
    length_watch_on = 1'b0;
    cycles(2, 0);
    env.check(bad_length_cpls == 0, $sformatf(
              "no completion whose payload differs from its Length left side A (%0d did)",
              bad_length_cpls));
    env.check(env.sb.pending() == 0,
              "the proper completions reached side A and the malformed one was reported");
    void'(env.reg_read_expect(1, REG_CNT_MALFORMED, 1));
    env.drain();
    env.check(env.last_reg_value(1) == 1, $sformatf(
              "CNT_MALFORMED of side B reads %0d, 1 expected", env.last_reg_value(1)));
    void'(env.reg_read_expect(1, REG_CNT_UNEXP_CPL, 0));
    env.drain();
    env.check(env.last_reg_value(1) == 0, $sformatf(
              "CNT_UNEXP_CPL of side B reads %0d, 0 expected", env.last_reg_value(1)));
    env.completer_split[1] = 64;
    env.completer_on[1] = 1'b1;
  endtask

  // A completion with 16 payload dwords more than its Length of 32 is malformed and dropped at
  // side B. The proper completion that follows completes the read.
  task test_review_cpl_overlong();
    bn_tlp parts[$];
    bn_tlp padded;
    setup();
    malformed_start();
    hold_read_at_b(32'h7400, 128, 128, parts);
    if (parts.size() != 1) return;
    padded = parts[0].copy();
    for (int k = 0; k < 64; k++) padded.payload.push_back(8'(k));
    send_malformed_at_b(padded);
    cycles(200, 1);
    say("side B receives the proper completion");
    void'(env.send(1, parts[0]));
    malformed_outcome();
  endtask

  // A read answered in two completions, whose second one first comes with half its payload.
  // The first completion is forwarded, the short one is dropped at side B, and the proper
  // second one ends the read.
  task test_review_cpl_split_malformed();
    bn_tlp parts[$];
    bn_tlp short_part;
    setup();
    malformed_start();
    hold_read_at_b(32'h7800, 256, 128, parts);
    if (parts.size() != 2) return;
    say("side B receives the first completion");
    void'(env.send(1, parts[0]));
    cycles(200, 1);
    short_part = parts[1].copy();
    short_part.payload = short_part.payload[0:63];
    send_malformed_at_b(short_part);
    cycles(200, 1);
    say("side B receives the proper second completion");
    void'(env.send(1, parts[1]));
    malformed_outcome();
  endtask

  // Events of one round of the flush offset test, in side B's cycles and at side A's port
  int unsigned flush_cycle;
  int unsigned flush_take;
  int unsigned flush_down;
  int unsigned flush_unexpected;
  int unsigned flush_sc;
  int unsigned flush_ur;
  int unsigned flush_other;
  bit flush_watch_on;

  task watch_flush_b();
    flush_cycle = 0;
    flush_take = 0;
    flush_down = 0;
    flush_unexpected = 0;
    while (flush_watch_on) begin
      @(posedge env.ctrl[1].vif.clk);
      flush_cycle++;
      if (flush_take == 0 && env.ctrl[1].vif.rx_cpl_valid && env.ctrl[1].vif.rx_cpl_ready &&
          env.ctrl[1].vif.rx_sop)
        flush_take = flush_cycle;
      if (flush_down == 0 && env.ctrl[1].vif.link_state == 2'(LINK_DOWN)) flush_down = flush_cycle;
      if (env.ctrl[1].vif.err_valid && env.ctrl[1].vif.err_ready &&
          env.ctrl[1].vif.err_type == 3'(ERR_UNEXP_CPL))
        flush_unexpected++;
    end
  endtask

  task watch_flush_a(logic [15:0] req_id, logic [9:0] tag);
    flush_sc = 0;
    flush_ur = 0;
    flush_other = 0;
    while (flush_watch_on) begin
      @(posedge env.ctrl[0].vif.clk);
      if (!(env.ctrl[0].vif.tx_cpl_valid && env.ctrl[0].vif.tx_cpl_ready && env.ctrl[0].vif.tx_sop))
        continue;
      if (cpl_req_id(env.ctrl[0].vif.tx_hdr) != req_id || cpl_tag(env.ctrl[0].vif.tx_hdr) != tag)
        continue;
      case (cpl_status(env.ctrl[0].vif.tx_hdr))
        CPL_SC: flush_sc++;
        CPL_UR: flush_ur++;
        default: flush_other++;
      endcase
    end
  endtask

  // Name a cycle by its offset from t
  static function string cycle_name(int offset);
    return offset < 0 ? $sformatf("t%0d", offset) : $sformatf("t+%0d", offset);
  endfunction

  // One 64-byte read from side A held at side B's completer. Its completion is sent to side B,
  // and side B's link goes down lead cycles later, a few cycles before or after the completion
  // is taken. The outcome follows the cycle of the take against the first cycle t in which the
  // link shows down: up to t-2 the completion is handled, from t-1 on the flush answers the read.
  task flush_offset_round(int round, int unsigned lead, ref bit covered[int]);
    bn_pred pred;
    bn_tlp request;
    bn_tlp parts[$];
    int unsigned waited;
    int offset;
    bit handled;

    // Issue the read and take it from the completer
    pred = env.read(0, BAR2 + off(32'h9000 + 64 * round), 64, BAR_2);
    waited = 0;
    while (env.held_reads[1].size() == 0 && waited < 4000) begin
      cycles(1, 1);
      waited++;
    end
    if (env.held_reads[1].size() == 0) begin
      env.check(1'b0, $sformatf("round %0d: the read reached side B's completer", round));
      return;
    end
    request = env.held_reads[1].pop_front();
    env.model.read_by_tag[1].delete(int'(hdr_req_tag(request.hdr)));
    env.completion_parts(1, request, parts);

    // Send the completion and take the link down around its first beat
    env.sb.lossy = '{1, 1};
    flush_watch_on = 1'b1;
    fork
      watch_flush_b();
      watch_flush_a(hdr_req_id(pred.request.hdr), hdr_req_tag(pred.request.hdr));
    join_none
    cycles(2, 1);
    env.ctrl[1].send(parts[0]);
    cycles(lead, 1);
    env.model.side[1].link = LINK_DOWN;
    env.ctrl[1].set_link(LINK_DOWN);
    cycles(200, 1);
    env.model.side[1].link = LINK_L0;
    env.ctrl[1].set_link(LINK_L0);
    cycles(600, 1);
    flush_watch_on = 1'b0;
    cycles(2, 1);
    cycles(2, 0);
    env.sb.flush(0);
    env.sb.flush(1);
    env.sb.lossy = '{0, 0};

    // Compare the outcome with the rule for the offset reached
    if (flush_take == 0 || flush_down == 0) begin
      env.check(1'b0, $sformatf("round %0d: the completion was taken and the link went down", round));
      return;
    end
    offset = int'(flush_take) - int'(flush_down);
    covered[offset] = 1'b1;
    handled = offset <= -2;
    say($sformatf(
        "round %0d: completion taken in cycle %s, side A got %0d SC and %0d UR completions, side B reported %0d unexpected",
        round, cycle_name(offset), flush_sc, flush_ur, flush_unexpected));
    if (handled)
      env.check(flush_sc == 1 && flush_ur == 0 && flush_other == 0 && flush_unexpected == 0,
                $sformatf("completion taken in cycle %s is handled before the flush", cycle_name(offset)));
    else
      env.check(flush_sc == 0 && flush_ur == 1 && flush_other == 0 && flush_unexpected == 1,
                $sformatf("completion taken in cycle %s is dropped as unexpected and the flush answers the read",
                          cycle_name(offset)));
  endtask

  task test_review_flush_offsets();
    bit covered[int];
    int unsigned leads[10] = '{0, 1, 2, 3, 3, 4, 4, 5, 6, 8};
    setup();
    say("side B's completer holds every read, its completions are sent by hand");
    env.completer_on[1] = 1'b0;
    env.completer_split[1] = 4096;
    foreach (leads[i]) flush_offset_round(i, leads[i], covered);
    env.check(covered.exists(-1) && covered.exists(-2) && covered.exists(-3), $sformatf(
              "the rounds reached the offsets t-1, t-2 and t-3 (%0d offsets reached)",
              covered.size()));
    env.completer_split[1] = 64;
    env.completer_on[1] = 1'b1;

    // Check that reads after the rounds are exact
    say("reads and writes after the rounds");
    for (int k = 0; k < 8; k++) begin
      void'(env.read(0, BAR2 + off(32'hc000 + 128 * k), 128, BAR_2));
      void'(env.write(0, BAR2 + off(32'hd000 + 128 * k), 128, BAR_2));
    end
    env.drain();
    env.check(env.sb.pending() == 0, "traffic after the rounds is exact");
  endtask

  // Error reports taken at side s, counted by type while the watch is on
  int unsigned err_seen[8];
  bit err_watch_on;

  task watch_errors(int s);
    foreach (err_seen[i]) err_seen[i] = 0;
    while (err_watch_on) begin
      @(posedge env.ctrl[s].vif.clk);
      if (!env.ctrl[s].vif.rst && env.ctrl[s].vif.err_valid && env.ctrl[s].vif.err_ready)
        err_seen[int'(env.ctrl[s].vif.err_type)]++;
    end
  endtask

  // A read of side A's hosts is outstanding on side B's link when side A's link goes down, so
  // its tag is orphaned. The tag times out as usual, and the completer's answer comes after
  // that, while the tag is quarantined. That completion is dropped as unexpected, as for any
  // read, and nothing reaches side A.
  task test_review_orphan_late();
    bn_tlp request;
    bn_tlp parts[$];
    int unsigned bridge_tag;
    int unsigned waited;
    setup();

    // Shorten side B's completion timeout to 64 cycles a tick
    env.reg_write(1, REG_CPL_TIMEOUT, 64);
    env.drain();
    env.completer_on[1] = 1'b0;
    env.completer_split[1] = 4096;
    env.sb.optional_err[1][ERR_CPL_TIMEOUT] = 1'b1;
    err_watch_on = 1'b1;
    fork
      watch_errors(1);
    join_none

    // Hold a read at side B's completer
    say("side A reads 64 bytes through BAR2, side B's completer holds the read");
    void'(env.read(0, BAR2 + off(32'h3000), 64, BAR_2));
    waited = 0;
    while (env.held_reads[1].size() == 0 && waited < 4000) begin
      cycles(1, 1);
      waited++;
    end
    env.check(env.held_reads[1].size() == 1, "the read left side B and is held by its completer");
    if (env.held_reads[1].size() == 0) return;
    request = env.held_reads[1].pop_front();
    bridge_tag = int'(hdr_req_tag(request.hdr));
    env.model.read_by_tag[1].delete(bridge_tag);
    env.completion_parts(1, request, parts);

    // Take side A's link down, which orphans the tag, and wait for its timeout
    say($sformatf("side A link down, bridge tag %0d orphaned, waiting for its timeout", bridge_tag));
    env.model.side[0].link = LINK_DOWN;
    env.ctrl[0].set_link(LINK_DOWN);
    env.model.orphaned[1][bridge_tag] = 1'b1;
    waited = 0;
    while (err_seen[ERR_CPL_TIMEOUT] == 0 && waited < 3000) begin
      cycles(1, 1);
      waited++;
    end
    env.check(err_seen[ERR_CPL_TIMEOUT] == 1, $sformatf(
              "side B reported the timeout of the orphaned tag (%0d cycles after the link went down)",
              waited));

    // Bring side A back and send the completer's late answer inside the quarantine
    say("side A link returns, side B's completer answers the read late");
    env.model.side[0].link = LINK_L0;
    env.ctrl[0].set_link(LINK_L0);
    cycles(40, 1);
    env.sb.optional_err[1][ERR_UNEXP_CPL] = 1'b1;
    void'(env.send(1, parts[0]));
    env.drain(3000);
    err_watch_on = 1'b0;
    cycles(2, 1);

    env.check(err_seen[ERR_UNEXP_CPL] == 1, $sformatf(
              "the late completion of the orphaned tag was dropped as unexpected (%0d ERR_UNEXP_CPL at side B)",
              err_seen[ERR_UNEXP_CPL]));
    env.check(env.sb.pending() == 0, "nothing reached side A for the orphaned read");
    env.model.orphaned[1].delete(bridge_tag);
    env.sb.optional_err[1].delete(ERR_CPL_TIMEOUT);
    env.sb.optional_err[1].delete(ERR_UNEXP_CPL);
    env.reg_write(1, REG_CPL_TIMEOUT, 32'(CPL_TIMEOUT_RESET_DEFAULT));
    env.drain();
    env.completer_split[1] = 64;
    env.completer_on[1] = 1'b1;
  endtask

  // A read from side A waits at side B's transmit port with the NP ready low until its tag
  // times out or it is refused, by a link down of side B or by side B's bus master enable
  // clearing, whichever comes first. Either way the read gets exactly one completion: the
  // Completer Abort with ERR_CPL_TIMEOUT at side B when the timeout came first, or a UR
  // completion without a report.
  task timeout_flush_round(int round, bit bus_master, int unsigned delay, ref int unsigned aborts,
                           ref int unsigned refusals);
    bn_pred pred;
    int unsigned taken_before;
    int unsigned waited;
    string cause;
    cause = bus_master ? "bus master enable clear" : "link down";
    env.ctrl[1].tx_ready_pct[1] = 0;
    env.sb.lossy = '{1, 1};
    taken_before = env.ctrl[0].rx_first[CLS_NP];
    pred = env.read(0, BAR2 + off(32'he000 + 64 * round), 64, BAR_2);
    flush_watch_on = 1'b1;
    err_watch_on = 1'b1;
    fork
      watch_flush_a(hdr_req_id(pred.request.hdr), hdr_req_tag(pred.request.hdr));
      watch_errors(1);
    join_none

    // Refuse the read a set time after side A took it
    waited = 0;
    while (env.ctrl[0].rx_first[CLS_NP] == taken_before && waited < 1000) begin
      cycles(1, 0);
      waited++;
    end
    cycles(delay, 1);
    if (bus_master) begin
      env.model.side[1].cfg.bus_master_en = 1'b0;
      env.drive_cfg(1);
      cycles(200, 1);
      env.model.side[1].cfg.bus_master_en = 1'b1;
      env.drive_cfg(1);
    end else begin
      env.model.side[1].link = LINK_DOWN;
      env.ctrl[1].set_link(LINK_DOWN);
      cycles(200, 1);
      env.model.side[1].link = LINK_L0;
      env.ctrl[1].set_link(LINK_L0);
    end
    env.ctrl[1].tx_ready_pct[1] = 100;
    cycles(300, 1);
    flush_watch_on = 1'b0;
    err_watch_on = 1'b0;
    cycles(2, 1);
    cycles(2, 0);
    env.sb.flush(0);
    env.sb.flush(1);
    env.sb.lossy = '{0, 0};

    // Check that the read got one completion and that the report agrees with it
    say($sformatf(
        "round %0d: %s %0d cycles after the read was taken, side A got %0d CA, %0d UR and %0d SC, side B reported %0d timeouts",
        round, cause, delay, flush_other, flush_ur, flush_sc, err_seen[ERR_CPL_TIMEOUT]));
    if (flush_other == 1) aborts++;
    if (flush_ur == 1) refusals++;
    env.check(flush_sc == 0 && flush_other + flush_ur == 1 &&
              err_seen[ERR_CPL_TIMEOUT] == flush_other && err_seen[ERR_UNEXP_CPL] == 0,
              $sformatf("round %0d: the held read got exactly one completion and a report only with the Completer Abort",
                        round));
  endtask

  task test_review_timeout_flush();
    int unsigned aborts;
    int unsigned refusals;
    string cause;
    setup();
    say("side B's completion timeout at 64 cycles a tick, its NP ready low in every round");
    env.reg_write(1, REG_CPL_TIMEOUT, 64);
    env.drain();
    for (int pass = 0; pass < 2; pass++) begin
      cause = pass == 1 ? "bus master enable" : "link down";
      aborts = 0;
      refusals = 0;
      for (int round = 0; round < 24; round++) begin
        timeout_flush_round(24 * pass + round, pass == 1, 400 + 7 * round, aborts, refusals);
      end
      env.check(aborts > 0 && refusals > 0, $sformatf(
                "the %s rounds reached both outcomes (%0d aborts, %0d refusals)", cause, aborts,
                refusals));
    end
    env.reg_write(1, REG_CPL_TIMEOUT, 32'(CPL_TIMEOUT_RESET_DEFAULT));
    env.drain();

    // Check that reads after the rounds are exact
    say("reads and writes after the rounds");
    for (int k = 0; k < 8; k++) begin
      void'(env.read(0, BAR2 + off(32'hc000 + 128 * k), 128, BAR_2));
      void'(env.write(0, BAR2 + off(32'hd000 + 128 * k), 128, BAR_2));
    end
    env.drain();
    env.check(env.sb.pending() == 0, "traffic after the rounds is exact");
  endtask

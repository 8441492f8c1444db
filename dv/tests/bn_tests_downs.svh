// Top-level tests: every down of a side reaches the other side

  // Link changes of side x in the round, in its cycles, and the first down against y's clock
  int downs_cycle;
  int downs_change_at[$];
  logic [1:0] downs_change_to[$];
  realtime downs_seen_at;
  real downs_phase;
  int unsigned downs_y_first;
  int unsigned downs_msix_base;

  // Edge times of both sides in the round, and the time of the first down edge of each down
  // of x with y's cycle count then
  realtime downs_x_time[$];
  realtime downs_y_time[$];
  realtime downs_down_time[$];
  int unsigned downs_down_y[$];

  // Rounds of a row with its first down delayed, and for each side as x the phase of y's next
  // edge after x's last down and the delays of the failed rounds
  localparam int unsigned DOWNS_DELAYS = 48;
  real downs_phases[2][$];
  int downs_failed_delays[2][$];

  // Count side x's edges beside the orphan watch and log every change of its link state
  task downs_watch_x(int x, int unsigned gen);
    logic [1:0] last;
    last = env.ctrl[x].vif.link_state;
    while (gen == orphan_gen) begin
      @(posedge env.ctrl[x].vif.clk);
      if (gen != orphan_gen) break;
      downs_cycle++;
      downs_x_time.push_back($realtime);
      if (env.ctrl[x].vif.link_state == last) continue;
      last = env.ctrl[x].vif.link_state;
      downs_change_at.push_back(downs_cycle);
      downs_change_to.push_back(last);
      if (last == LINK_DOWN) begin
        downs_down_time.push_back($realtime);
        downs_down_y.push_back(env.ctrl[1-x].cycle);
      end
      if (last == LINK_DOWN && downs_seen_at < 0) begin
        downs_seen_at = $realtime;
        downs_y_first = env.ctrl[1-x].cycle;
      end
    end
  endtask

  task downs_watch_y(int y, int unsigned gen);
    while (gen == orphan_gen) begin
      @(posedge env.ctrl[y].vif.clk);
      if (gen != orphan_gen) break;
      downs_y_time.push_back($realtime);
      if (downs_seen_at >= 0 && downs_phase < 0) downs_phase = $realtime - downs_seen_at;
    end
  endtask

  // Wait until side y has made no MSI-X request for 50 of its cycles
  task downs_quiet_msix(int y);
    int unsigned quiet;
    int unsigned waited;
    quiet = 0;
    waited = 0;
    while (quiet < 50 && waited < 4000) begin
      cycles(1, y);
      waited++;
      quiet = env.ctrl[y].vif.msix_valid ? 0 : quiet + 1;
    end
    env.check(quiet >= 50, $sformatf("side %s MSI-X requests settled before the round",
                                     orphan_name(y)));
  endtask

  task downs_setup();
    orphan_setup();
    for (int s = 0; s < 2; s++) env.reg_write(s, REG_COALESCE, 0);
    env.drain(4000);
  endtask

  // Clear the error counters, turn side y's completer off and start the watch
  task downs_begin(int x, string round);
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
    downs_quiet_msix(y);
    orphan_msix = env.ctrl[x].msix_log.size();
    downs_msix_base = env.ctrl[y].msix_log.size();
    env.completer_on[y] = 1'b0;
    env.held_reads[y].delete();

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
    downs_cycle = 0;
    downs_change_at.delete();
    downs_change_to.delete();
    downs_x_time.delete();
    downs_y_time.delete();
    downs_down_time.delete();
    downs_down_y.delete();
    downs_seen_at = -1;
    downs_phase = -1;
    downs_y_first = 32'hffff_ffff;
    fork
      orphan_watch_x(x, orphan_gen);
      orphan_watch_y(y, orphan_gen);
      downs_watch_x(x, orphan_gen);
      downs_watch_y(y, orphan_gen);
    join_none
    orphan_step();
    orphan_zero = orphan_cycle + ORPHAN_IDLE;
  endtask

  // A BAR2 read of side x with a chosen requester tag
  function bn_tlp downs_read(int unsigned offset, int unsigned size, logic [9:0] tag);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b0, BAR2 + off(offset), size, env_t::SHARED_RID, tag, BAR_2);
    return tlp;
  endfunction

  // Hand a request to side x's controller so that its first beat is taken in the given cycle.
  // An expected request is predicted in full, another only for its route.
  task downs_present(bn_tlp tlp, int cycle, bit expected, output int index, output bn_pred pred);
    orphan_take_t take;
    orphan_until(cycle - 2);
    index = orphan_takes.size();
    take.hdr = tlp.hdr;
    take.taken = -1;
    orphan_takes.push_back(take);
    pred = null;
    if (expected) begin
      pred = env.send(orphan_x, tlp);
      env.check(pred.route == ROUTE_FWD, "read is forwarded at ingress");
    end else begin
      orphan_unexpected(orphan_x, tlp, ROUTE_FWD, "read");
      env.ctrl[orphan_x].send(tlp);
    end
  endtask

  // Completions of a read as side y's completer would split it
  function int unsigned downs_parts(int y, bn_tlp request);
    bn_tlp parts[$];
    env.completion_parts(y, request, parts);
    return parts.size();
  endfunction

  // Return the completions of a read held at side y's completer, each predicted as it is sent
  function void downs_answer(int y, bn_tlp request);
    bn_tlp parts[$];
    env.completion_parts(y, request, parts);
    foreach (parts[i]) void'(env.send(y, parts[i]));
    if (!env.model.orphaned[y].exists(int'(hdr_req_tag(request.hdr))))
      env.model.read_by_tag[y].delete(int'(hdr_req_tag(request.hdr)));
  endfunction

  // Wait for side y's completer to hold the given number of reads
  task downs_await_held(int y, int unsigned count);
    int unsigned waited;
    waited = 0;
    while (env.held_reads[y].size() < count && waited < 2000) begin
      orphan_step();
      waited++;
    end
    env.check(env.held_reads[y].size() == count, $sformatf(
              "%0d reads of side %s left side %s and wait at its completer (%0d expected)",
              env.held_reads[y].size(), orphan_name(1 - y), orphan_name(y), count));
  endtask

  // Whether a read taken in the given cycle came before the last down of x crossed into y's
  // domain, at the second edge of y's clock after x's down edge. Orphaned reads discards the
  // requests that have not left y's port by then, so such a read may end without an answer.
  function bit downs_early(int cycle);
    realtime crossing;
    if (downs_down_time.size() == 0 || cycle < 1 || cycle > downs_x_time.size()) return 1'b0;
    crossing = downs_y_edge(2);
    return crossing < 0 || downs_x_time[cycle-1] < crossing;
  endfunction

  // Time of the given edge of side y's clock after the last down edge of x, -1 if none
  function realtime downs_y_edge(int unsigned count);
    int unsigned edges;
    if (downs_down_time.size() == 0) return -1;
    edges = 0;
    foreach (downs_y_time[i]) begin
      if (downs_y_time[i] <= downs_down_time[$]) continue;
      edges++;
      if (edges == count) return downs_y_time[i];
    end
    return -1;
  endfunction

  // Phase of side y's clock at the last down of x, and the take of a read against the crossing
  function string downs_last_text(int cycle);
    realtime next;
    realtime crossing;
    realtime taken;
    string side;
    next = downs_y_edge(1);
    crossing = downs_y_edge(2);
    if (crossing < 0 || cycle < 1 || cycle > downs_x_time.size())
      return "no two edges of the other side seen after the last down";
    taken = downs_x_time[cycle-1];
    side = "before";
    if (taken > crossing) side = "after";
    return $sformatf("next edge of side %s %.3f ns after the last down edge, the read taken %.3f ns %s the crossing",
                     orphan_name(1 - orphan_x), next - downs_down_time[$],
                     taken > crossing ? taken - crossing : crossing - taken, side);
  endfunction

  // Whether a read left side y's NP port in the round
  function bit downs_left(bn_tlp tlp);
    foreach (orphan_y_np[i]) if (hdr_addr(orphan_y_np[i].hdr) [19:0] == tlp.addr() [19:0]) return 1'b1;
    return 1'b0;
  endfunction

  // Link of side x as planned, in cycles from cycle 0, as pairs of down and return cycles
  function void downs_check_link(int downs[$], int ups[$]);
    string plan;
    string seen;
    bit same;
    plan = "";
    seen = "";
    foreach (downs[k]) plan = {plan, $sformatf(" %0d-%0d", downs[k] - orphan_zero, ups[k] - orphan_zero)};
    same = downs_change_at.size() == 2 * downs.size();
    foreach (downs_change_at[i]) begin
      seen = {seen, $sformatf(" %0d:%0d", downs_change_at[i] - orphan_zero, downs_change_to[i])};
      if (i / 2 >= downs.size()) continue;
      if (downs_change_at[i] != (i % 2 == 0 ? downs[i/2] : ups[i/2])) same = 1'b0;
      if (downs_change_to[i] != (i % 2 == 0 ? LINK_DOWN : LINK_L0)) same = 1'b0;
    end
    env.check(same, $sformatf("side %s link down and back in cycles%s (changes seen%s)",
                              orphan_name(orphan_x), plan, seen));
  endfunction

  // Only the given reads left side y's NP port from cycle from on
  function void downs_check_left(int from, bn_tlp allowed[$]);
    int unsigned count;
    bit match;
    count = 0;
    foreach (orphan_y_np[i]) begin
      if (orphan_y_np[i].cycle < from - orphan_zero) continue;
      count++;
      match = 1'b0;
      foreach (allowed[j]) match |= hdr_addr(orphan_y_np[i].hdr) [19:0] == allowed[j].addr() [19:0];
      env.check(match, $sformatf("read leaving side %s in cycle %0d is one taken after the last return",
                                 orphan_name(1 - orphan_x), orphan_y_np[i].cycle));
    end
    env.check(count == allowed.size(), $sformatf(
              "%0d reads left side %s's NP port after the first down, %0d expected%s", count,
              orphan_name(1 - orphan_x), allowed.size(), orphan_list(orphan_y_np, allowed.size())));
  endfunction

  // Side x's Cpl port carried exactly the completions of the reads taken after the last return
  function void downs_check_cpls(int unsigned expected, int unsigned keys[$]);
    bit match;
    env.check(orphan_x_cpl.size() == expected, $sformatf(
              "%0d completions reached side %s, %0d expected for the reads after the return%s",
              orphan_x_cpl.size(), orphan_name(orphan_x), expected, orphan_list(orphan_x_cpl, expected)));
    foreach (orphan_x_cpl[i]) begin
      match = 1'b0;
      foreach (keys[k]) match |= bn_scoreboard::cpl_key(orphan_x_cpl[i].hdr) == keys[k];
      env.check(match, $sformatf("completion at side %s in cycle %0d answers a read taken after the return",
                                 orphan_name(orphan_x), orphan_x_cpl[i].cycle));
    end
    env.check(orphan_x_err == 0, $sformatf("no error report at side %s (valid in %0d cycles)",
                                           orphan_name(orphan_x), orphan_x_err));
  endfunction

  // Link events of side y: none in the round before x's first down and one or more after it.
  // Every down of x that lasts the local containment bound must also raise one or more
  // before x's next down, counted in y's cycles from x's first down cycle.
  function void downs_check_event(int downs[$], int ups[$]);
    int y;
    int unsigned early;
    int unsigned late;
    int unsigned count;
    int unsigned first;
    int unsigned last;
    int unsigned cycle;
    int length;
    y = 1 - orphan_x;
    early = 0;
    late = 0;
    for (int i = downs_msix_base; i < env.ctrl[y].msix_log.size(); i++) begin
      if (env.ctrl[y].msix_log[i].vector != VEC_LINK) continue;
      if (env.ctrl[y].msix_log[i].cycle < downs_y_first) early++;
      else late++;
    end
    env.check(early == 0, $sformatf("no link event at side %s before the first down (%0d)",
                                    orphan_name(y), early));
    env.check(late >= 1, $sformatf("side %s raised %0d link events for the downs of side %s",
                                    orphan_name(y), late, orphan_name(orphan_x)));

    // Count the events of each long down up to the next
    foreach (downs[k]) begin
      length = ups[k] - downs[k];
      if (length < int'(orphan_bound())) continue;
      if (k >= downs_down_y.size()) begin
        env.check(1'b0, $sformatf("down %0d of side %s seen to count its link events", k,
                                  orphan_name(orphan_x)));
        continue;
      end
      first = downs_down_y[k];
      last = k + 1 < downs_down_y.size() ? downs_down_y[k+1] : 32'hffff_ffff;
      count = 0;
      for (int i = downs_msix_base; i < env.ctrl[y].msix_log.size(); i++) begin
        cycle = env.ctrl[y].msix_log[i].cycle;
        if (env.ctrl[y].msix_log[i].vector == VEC_LINK && cycle >= first && cycle < last) count++;
      end
      env.check(count >= 1, $sformatf(
                "side %s raised %0d link events for down %0d of side %s, %0d cycles long, before the next",
                orphan_name(y), count, k, orphan_name(orphan_x), length));
    end
  endfunction

  // Side y's STATUS reads side x as up, and the error checks of the orphan tests
  task downs_check_status();
    orphan_check_peer_up(1 - orphan_x);
    orphan_check_status();
  endtask

  function string downs_phase_text();
    if (downs_phase < 0) return "no edge of the other side seen after the down";
    return $sformatf("next edge of side %s %.3f ns after the first down edge",
                     orphan_name(1 - orphan_x), downs_phase);
  endfunction

  // A read of side x leaves side y, and x's link goes down for a few cycles before its
  // completion returns. The completion must not reach x, y must raise its link event, and
  // a new read with the same requester tag must get its own completion. The new read is
  // taken before or after the old completion returns, and one taken before the down has
  // crossed into y may be discarded instead. With held set, a second read taken before the
  // down waits behind y's held NP credits and must never leave y.
  task test_short_down_seen();
    short_down_rounds(2, 4);
  endtask

  // The one-cycle rounds of short_down_seen
  task test_short_down_one();
    short_down_rounds(1, 1);
  endtask

  // Run the rounds of the given lengths. Each round keeps its place in the sweep of lengths 1
  // to 4, which sets its read size and down cycle, whichever lengths run.
  task short_down_rounds(int unsigned shortest, int unsigned longest);
    downs_setup();
    for (int x = 1; x >= 0; x--) begin
      for (int unsigned length = shortest; length <= longest; length++) begin
        for (int unsigned k = 0; k < 4; k++)
          short_down_round(x, length, k[0], k[1], 16 * (1 - x) + 4 * (length - 1) + k);
      end
    end
    orphan_finish();
  endtask

  task short_down_round(int x, int unsigned length, bit later, bit held, int unsigned round);
    int y;
    int unsigned size;
    int unsigned again_size;
    int left_at;
    int down_at;
    int up_at;
    int again_at;
    int index_first;
    int index_queued;
    int index_again;
    int index_follow;
    bit dropped_early;
    bn_tlp first;
    bn_tlp queued;
    bn_tlp again;
    bn_tlp old_read;
    bn_tlp allowed[$];
    bn_pred pred;
    bn_pred again_pred;
    bn_pred follow_pred;
    bn_tlp served;
    int downs[$];
    int ups[$];
    int unsigned keys[$];
    int unsigned expected_cpls;
    int offset;
    string order;
    string second;
    y = 1 - x;
    size = 64 * (1 + round % 3);
    again_size = size + 32;
    order = "before";
    if (later) order = "after";
    second = "";
    if (held) second = " held";
    offset = later ? 300 : held ? 1 : 0;
    say($sformatf("round short x=%s %0d cycles%s: a %0d-byte read of side %s outstanding at side %s, the new read taken %s the old completion returns",
                  orphan_name(x), length, second, size, orphan_name(x), orphan_name(y), order));
    downs_begin(x, $sformatf("short x=%s L=%0d %s%s", orphan_name(x), length, order, second));

    // Send the first read and wait for it to leave side y
    first = downs_read(32'hc_0000 + 32'h400 * round, size, env.take_tag(x));
    downs_present(first, orphan_zero, 1'b1, index_first, pred);
    downs_await_held(y, 1);
    old_read = env.held_reads[y][0];
    left_at = orphan_cycle;

    // Queue a second read behind side y's held NP credits
    if (held) begin
      orphan_hold(y, 2);
      queued = downs_read(32'hc_0100 + 32'h400 * round, 64, env.take_tag(x));
      downs_present(queued, left_at + 6, 1'b0, index_queued, pred);
    end

    // Take the link down for the round's length
    down_at = left_at + 20 + int'((7 * round) % 23);
    up_at = down_at + int'(length);
    orphan_link(LINK_DOWN, down_at);
    env.model.peer_down(x);
    orphan_link(LINK_L0, up_at);

    // Take the new read with the old tag in the first or second cycle after the return, or
    // once the old completion has returned
    again = downs_read(32'hc_0200 + 32'h400 * round, again_size, hdr_req_tag(first.hdr));
    again_at = up_at + offset;
    if (!later) downs_present(again, again_at, 1'b1, index_again, again_pred);

    // Return the old completion, then answer whatever else left side y meanwhile
    orphan_until(up_at + 100);
    say($sformatf("side %s returns the completion of the read from before the down (%s)",
                  orphan_name(y), downs_phase_text()));
    downs_answer(y, old_read);
    for (int i = 1; i < env.held_reads[y].size(); i++) downs_answer(y, env.held_reads[y][i]);
    env.held_reads[y].delete();
    env.completer_on[y] = 1'b1;
    if (held) begin
      orphan_until(up_at + 150);
      orphan_release(y);
    end
    if (later) downs_present(again, again_at, 1'b1, index_again, again_pred);

    // Follow a new read that was discarded before the down had crossed with one more
    served = again;
    dropped_early = 1'b0;
    if (!later) begin
      orphan_until(up_at + 300);
      if (!downs_left(again) && downs_early(orphan_takes[index_again].taken)) begin
        say("the new read was taken before the down had crossed into the other side and was discarded, one more follows with the same tag");
        dropped_early = 1'b1;
        env.sb.withdraw(again_pred);
        served = downs_read(32'hc_0300 + 32'h400 * round, again_size, hdr_req_tag(first.hdr));
        downs_present(served, up_at + 302, 1'b1, index_follow, follow_pred);
        again_pred = follow_pred;
      end
    end
    orphan_until(up_at + 302 + (held ? int'(ORPHAN_QUIET) : 800));
    orphan_stop();

    // Check the round
    downs.push_back(down_at);
    ups.push_back(up_at);
    downs_check_link(downs, ups);
    orphan_taken_at(index_first, orphan_zero, "read before the down");
    if (held) orphan_taken_at(index_queued, left_at + 6, "held read before the down");
    orphan_taken_at(index_again, again_at, "new read with the old tag");
    if (dropped_early) orphan_taken_at(index_follow, up_at + 302, "second new read with the old tag");
    allowed.push_back(served);
    downs_check_left(down_at, allowed);
    keys.push_back(read_key(served));
    expected_cpls = downs_parts(y, again_pred.out);
    downs_check_cpls(expected_cpls, keys);
    env.check(env.sb.pending() == 0, $sformatf(
              "the new read got its own %0d completions as predicted (%0d expectations open)",
              expected_cpls, env.sb.pending()));
    downs_check_event(downs, ups);
    downs_check_status();
    orphan_close();
  endtask

  // Several downs of side x in a row, each followed by a few cycles of L0. Reads of x are
  // outstanding on y's link and others wait behind y's held NP credits, with a write of x
  // held ahead of them in some rounds. More reads are taken one cycle before the first down
  // and in the gaps. None of them may be answered, and reads taken after the last down has
  // crossed into y must be answered as usual.
  task test_downs_in_row();
    int rows[$] = '{0, 1, 3};
    downs_row_rounds(rows);
  endtask

  // The row of downs_in_row whose downs all last 1 to 3 cycles, once for each delay of its
  // first down by 0 to DOWNS_DELAYS - 1 cycles of x. The delays move y's clock phase at x's
  // downs across y's period when the two periods differ.
  task test_downs_in_row_short();
    int rows[$] = '{2};
    downs_row_rounds(rows, DOWNS_DELAYS);
  endtask

  // Run the given rows of the table both ways, each with its first down delayed by 0 to
  // delays - 1 cycles. Each round keeps the number of its row and side, which sets its
  // addresses, whichever rows run.
  task downs_row_rounds(int rows[$], int unsigned delays = 1);
    int bound;
    int r;
    int lengths[4][4];
    int gaps[4][3];
    bit posted[4] = '{1'b0, 1'b1, 1'b1, 1'b0};
    int first_offset[4] = '{0, 2, 0, 1};
    int round_lengths[$];
    int round_gaps[$];
    downs_setup();
    bound = int'(orphan_bound());
    lengths = '{'{bound, bound, bound, bound}, '{bound, bound + 3, bound, bound + 11},
                '{1, 3, 2, 1}, '{bound, 1, bound, 3}};
    gaps = '{'{5, 20, 12}, '{17, 5, 9}, '{5, 11, 20}, '{6, 5, 14}};
    for (int x = 1; x >= 0; x--) begin
      downs_phases[x].delete();
      downs_failed_delays[x].delete();
      foreach (rows[i]) begin
        r = rows[i];
        round_lengths.delete();
        round_gaps.delete();
        for (int k = 0; k < 4; k++) round_lengths.push_back(lengths[r][k]);
        for (int k = 0; k < 3; k++) round_gaps.push_back(gaps[r][k]);
        for (int delay = 0; delay < int'(delays); delay++) begin
          downs_row_round(x, round_lengths, round_gaps, posted[r], first_offset[r], 4 * (1 - x) + r,
                          delays > 1 ? delay : -1);
          if (orphan_failed() != orphan_failures) downs_failed_delays[x].push_back(delay);
        end
      end
      if (delays > 1) downs_sweep_report(x);
    end
    orphan_finish();
  endtask

  // Report the phases that the delays of side x's rounds met and the delays that failed
  function void downs_sweep_report(int x);
    real sorted[$];
    real widest;
    string failed;
    sorted = downs_phases[x];
    sorted.sort();
    widest = 0;
    foreach (sorted[i]) if (i > 0 && sorted[i] - sorted[i-1] > widest) widest = sorted[i] - sorted[i-1];
    failed = "";
    foreach (downs_failed_delays[x][i]) failed = {failed, $sformatf(" %0d", downs_failed_delays[x][i])};
    if (failed == "") failed = " none";
    if (sorted.size() == 0) begin
      say($sformatf("rows x=%s: no phase of side %s measured at the last down", orphan_name(x),
                    orphan_name(1 - x)));
    end else begin
      say($sformatf("rows x=%s: next edge of side %s %.3f to %.3f ns after the last down edge in %0d rounds, widest gap %.3f ns",
                    orphan_name(x), orphan_name(1 - x), sorted[0], sorted[$], sorted.size(), widest));
    end
    say($sformatf("rows x=%s: delays of the failed rounds:%s", orphan_name(x), failed));
  endfunction

  task downs_row_round(int x, int lengths[$], int gaps[$], bit posted, int first_offset,
                       int unsigned round, int delay);
    int y;
    int unsigned base;
    int downs[$];
    int ups[$];
    int start;
    int last_up;
    int index;
    int takes[$];
    int take_cycles[$];
    string take_names[$];
    int unsigned keys[$];
    int unsigned expected_cpls;
    int unsigned sizes[3] = '{64, 128, 256};
    bn_tlp outstanding[$];
    bn_tlp held[$];
    bn_tlp tlp;
    bn_tlp write;
    bn_tlp fresh[$];
    bn_pred pred;
    bn_pred write_pred;
    bn_pred fresh_preds[$];
    string plan;
    string queued;
    string gap_name;
    string delay_name;
    int first_taken;
    realtime next_edge;
    y = 1 - x;
    base = 32'hd_0000 + 32'h800 * round;
    plan = "";
    foreach (lengths[k]) begin
      plan = {plan, $sformatf(" %0d", lengths[k])};
      if (k < gaps.size()) plan = {plan, $sformatf(" (L0 %0d)", gaps[k])};
    end
    queued = "reads queued alone";
    if (posted) queued = "a write held ahead of the queued reads";
    delay_name = "";
    if (delay >= 0) delay_name = $sformatf(" delay %0d", delay);
    say($sformatf("round row x=%s%s: downs of%s cycles, %s, the first read after the return in cycle %0d after it",
                  orphan_name(x), delay_name, plan, queued, first_offset));
    downs_begin(x, $sformatf("row x=%s%s%s", orphan_name(x), plan, delay_name));

    // Send three reads that leave side y and wait at its completer
    for (int k = 0; k < 3; k++) begin
      tlp = downs_read(base + 32'h100 * k, sizes[k], env.take_tag(x));
      downs_present(tlp, orphan_zero + 2 * k, 1'b1, index, pred);
      outstanding.push_back(tlp);
      takes.push_back(index);
      take_cycles.push_back(orphan_zero + 2 * k);
      take_names.push_back($sformatf("outstanding read %0d", k));
    end
    downs_await_held(y, 3);
    foreach (env.held_reads[y][i]) held.push_back(env.held_reads[y][i]);
    start = orphan_cycle + 4;

    // Hold side y's credits, with a write of x ahead of the queued reads in some rounds
    if (posted) begin
      orphan_hold(y, 0);
      write = make_write(BAR2 + off(base + 32'h600), 256, BAR_2, 9500 + round);
      orphan_until(start);
      write_pred = env.send(x, write);
      env.check(write_pred.route == ROUTE_FWD, "write is forwarded at ingress");
    end
    orphan_hold(y, 2);
    for (int k = 0; k < 2; k++) begin
      tlp = downs_read(base + 32'h400 + 32'h40 * k, 64, env.take_tag(x));
      downs_present(tlp, start + 10 + 4 * k, 1'b0, index, pred);
      takes.push_back(index);
      take_cycles.push_back(start + 10 + 4 * k);
      take_names.push_back($sformatf("queued read %0d", k));
    end

    // Plan the downs, and take one more read in the cycle before the first
    downs.push_back(start + 40 + (delay > 0 ? delay : 0));
    foreach (lengths[k]) begin
      ups.push_back(downs[k] + lengths[k]);
      if (k + 1 < lengths.size()) downs.push_back(ups[k] + gaps[k]);
    end
    last_up = ups[lengths.size()-1];
    tlp = downs_read(base + 32'h480, 64, env.take_tag(x));
    downs_present(tlp, downs[0] - 1, 1'b0, index, pred);
    takes.push_back(index);
    take_cycles.push_back(downs[0] - 1);
    take_names.push_back("read in the cycle before the first down");

    foreach (lengths[k]) begin
      orphan_link(LINK_DOWN, downs[k]);
      if (k == 0) env.model.peer_down(x);

      // Read side y's STATUS inside a long first down, and wait for its answer there
      if (k == 0 && lengths[k] >= 40) begin
        orphan_until(downs[k] + 10);
        pred = env.reg_read(y, REG_STATUS);
        while (waiting(pred) && orphan_cycle < ups[k] - 3) orphan_step();
        env.check(!waiting(pred) && env.last_reg_value(y) [2] == 1'b1, $sformatf(
                  "STATUS.PEER_DOWN of side %s reads 1 inside the down (STATUS %08x, checked in cycle %0d)",
                  orphan_name(y), env.last_reg_value(y), orphan_cycle - orphan_zero));
      end
      if (k == 1 && lengths[k] >= 4) begin
        orphan_until(downs[k] + 1);
        downs_answer(y, held[0]);
      end
      orphan_link(LINK_L0, ups[k]);

      // Return completions and take reads in the gaps
      if (k == 1 && lengths[k] < 4) downs_answer(y, held[0]);
      if (k == 2) downs_answer(y, held[1]);
      if (k == 0 || k == 1) begin
        tlp = downs_read(base + 32'h500 + 32'h40 * k, 64, env.take_tag(x));
        take_cycles.push_back(k == 0 ? ups[k] : downs[k+1] - 1);
        downs_present(tlp, take_cycles[$], 1'b0, index, pred);
        takes.push_back(index);
        gap_name = "read in the last cycle of the second gap";
        if (k == 0) gap_name = "read in the first cycle of the first gap";
        take_names.push_back(gap_name);
      end
    end

    // Take reads after the last return with the tags of two reads from before the downs
    for (int k = 0; k < 2; k++) begin
      tlp = downs_read(base + 32'h700 + 32'h40 * k, 96 + 64 * k,
                       hdr_req_tag(k == 0 ? outstanding[0].hdr : orphan_takes[takes[3]].hdr));
      take_cycles.push_back(last_up + (k == 0 ? first_offset : 40));
      downs_present(tlp, take_cycles[$], 1'b1, index, pred);
      takes.push_back(index);
      take_names.push_back($sformatf("read %0d after the last return", k));
      fresh.push_back(tlp);
      fresh_preds.push_back(pred);
    end

    // Return the last old completion, then the credits
    orphan_until(last_up + 60);
    say($sformatf("side %s returns the last completion of the reads from before the downs (%s)",
                  orphan_name(y), downs_phase_text()));
    downs_answer(y, held[2]);
    env.check(env.held_reads[y].size() == 3, $sformatf(
              "no other read left side %s while its credits were held (%0d held)", orphan_name(y),
              env.held_reads[y].size()));
    env.held_reads[y].delete();
    env.completer_on[y] = 1'b1;
    orphan_until(last_up + 150);
    say($sformatf("side %s credits return in cycle %0d", orphan_name(y), last_up + 150 - orphan_zero));
    orphan_release(y);
    orphan_until(last_up + 150 + int'(ORPHAN_QUIET));
    orphan_stop();

    // Take back the first read after the return if it came before the last down had crossed
    // and was discarded
    first_taken = orphan_takes[takes[takes.size()-2]].taken;
    next_edge = downs_y_edge(1);
    say($sformatf("read 0 after the last return: %s", downs_last_text(first_taken)));
    if (next_edge >= 0) downs_phases[x].push_back(next_edge - downs_down_time[$]);
    if (!downs_left(fresh[0]) && downs_early(first_taken)) begin
      say("read 0 after the last return was taken before the down had crossed into the other side and was discarded");
      env.sb.withdraw(fresh_preds[0]);
      void'(fresh.pop_front());
      void'(fresh_preds.pop_front());
    end

    // Check the round
    downs_check_link(downs, ups);
    foreach (takes[i]) orphan_taken_at(takes[i], take_cycles[i], take_names[i]);
    downs_check_left(downs[0], fresh);
    if (posted)
      env.check(orphan_y_p.size() == 1 && orphan_y_p[0].hdr == write_pred.out.hdr, $sformatf(
                "the write left side %s once after its credits returned (%0d posted TLPs)%s",
                orphan_name(y), orphan_y_p.size(), orphan_list(orphan_y_p, 1)));
    expected_cpls = 0;
    foreach (fresh_preds[k]) begin
      expected_cpls += downs_parts(y, fresh_preds[k].out);
      keys.push_back(read_key(fresh[k]));
    end
    downs_check_cpls(expected_cpls, keys);
    env.check(env.sb.pending() == 0, $sformatf(
              "the reads after the last return were answered as predicted (%0d expectations open)",
              env.sb.pending()));

    // Report and drop the open expectations now. The register checks below wait for the
    // scoreboard to empty and would each wait 2000 cycles for a read that never returns.
    if (env.sb.pending() != 0) close_round();
    downs_check_event(downs, ups);
    downs_check_status();
    orphan_close();
  endtask

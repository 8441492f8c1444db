// Top-level tests: downs of a side while the other side's clock is stopped

  // Cycles after a round's last event before its ports are judged. They cover 8 age ticks, so
  // the tag of a discarded read is out of its quarantine before the tags are counted.
  localparam int unsigned STOPDOWN_QUIET = 9 * ORPHAN_TICK;

  // Downs of side x seen at its edges, and side y's clock and link events at its stop
  int unsigned stopdown_starts;
  int unsigned stopdown_down_cycles;
  int stopdown_first_down;
  int unsigned stopdown_edges;
  int unsigned stopdown_events;
  int unsigned stopdown_failures;
  int unsigned stopdown_mismatches;

  function int unsigned stopdown_length();
    return orphan_bound() + 100;
  endfunction

  function int unsigned stopdown_failed();
    return orphan_failed() + env.forgot.errors;
  endfunction

  task stopdown_watch(int x, int unsigned gen);
    bit down;
    down = 1'b0;
    while (gen == orphan_gen) begin
      @(posedge env.ctrl[x].vif.clk);
      if (gen != orphan_gen) break;
      if (env.ctrl[x].vif.link_state == LINK_DOWN) begin
        if (!down) stopdown_starts++;
        stopdown_down_cycles++;
      end
      down = env.ctrl[x].vif.link_state == LINK_DOWN;
    end
  endtask

  // Start a round, with side y's NP header credits held or flowing
  task stopdown_begin(int x, string round, bit hold);
    orphan_begin(x, round, 1'b0);
    if (!hold) orphan_release(1 - x);
    stopdown_failures = stopdown_failed();
    stopdown_mismatches = env.sb.mismatches;
    stopdown_starts = 0;
    stopdown_down_cycles = 0;
    stopdown_first_down = -1;
    fork
      stopdown_watch(x, orphan_gen);
    join_none
  endtask

  // Stop side y's clock low just after the given number of its edges from now
  task stopdown_stop(int y, int unsigned edges = 1);
    repeat (edges) @(posedge env.ctrl[y].vif.clk);
    #0.1;
    env.ctrl[y].vif.clk_run = 1'b0;
    stopdown_edges = env.ctrl[y].cycle;
    say($sformatf("side %s clock stopped in cycle %0d of side %s", orphan_name(y),
                  orphan_cycle - orphan_zero, orphan_name(orphan_x)));
  endtask

  task stopdown_restart(int y);
    env.check(env.ctrl[y].cycle == stopdown_edges, $sformatf(
              "side %s clock made no edge while stopped (%0d)", orphan_name(y),
              env.ctrl[y].cycle - stopdown_edges));
    stopdown_events = env.vector_count(y, VEC_LINK);
    say($sformatf("side %s clock runs again in cycle %0d of side %s", orphan_name(y),
                  orphan_cycle - orphan_zero, orphan_name(orphan_x)));
    env.ctrl[y].vif.clk_run = 1'b1;
  endtask

  // Take side x's link down from the given cycle for the down length, count times with 100
  // cycles of L0 between, and give the first cycle in L0 after the last down
  task stopdown_downs(int first, int unsigned count, output int up);
    int at;
    at = first;
    stopdown_first_down = first;
    for (int unsigned i = 0; i < count; i++) begin
      orphan_link(LINK_DOWN, at);
      env.model.peer_down(orphan_x);
      up = at + int'(stopdown_length());
      orphan_link(LINK_L0, up);
      at = up + 100;
    end
    say($sformatf("side %s link down %0d times for %0d cycles from cycle %0d, L0 again from cycle %0d",
                  orphan_name(orphan_x), count, stopdown_length(), first - orphan_zero,
                  up - orphan_zero));
  endtask

  function void stopdown_check_link(int unsigned count);
    env.check(orphan_down_at == stopdown_first_down && stopdown_starts == count
              && stopdown_down_cycles == count * stopdown_length(), $sformatf(
              "side %s link down %0d times for %0d cycles in all from cycle %0d (%0d, %0d and %0d expected)",
              orphan_name(orphan_x), stopdown_starts, stopdown_down_cycles,
              orphan_down_at - orphan_zero, count, count * stopdown_length(),
              stopdown_first_down - orphan_zero));
  endfunction

  // First beats at y's NP port and x's Cpl port, and no error report at x
  function void stopdown_check_ports(int unsigned reads_out, int unsigned cpls_in, string what);
    int x;
    int y;
    x = orphan_x;
    y = 1 - x;
    env.check(orphan_y_np.size() == reads_out, $sformatf(
              "%0d reads left side %s's NP transmit port, %0d expected%s", orphan_y_np.size(),
              orphan_name(y), reads_out, orphan_list(orphan_y_np, reads_out)));
    env.check(orphan_x_cpl.size() == cpls_in, $sformatf(
              "%0d completions reached side %s's Cpl transmit port, %0d expected, none for the %s%s",
              orphan_x_cpl.size(), orphan_name(x), cpls_in, what,
              orphan_list(orphan_x_cpl, cpls_in)));
    env.check(orphan_x_err == 0, $sformatf("no error report at side %s (valid in %0d cycles)",
                                           orphan_name(x), orphan_x_err));
  endfunction

  // Side y made a link event request after its clock ran again, for x's downs in the stop
  function void stopdown_check_event();
    int y;
    int unsigned made;
    y = 1 - orphan_x;
    made = env.vector_count(y, VEC_LINK) - stopdown_events;
    env.check(made > 0, $sformatf(
              "side %s requested vector %0d of its link event for side %s's down after its clock ran again (%0d requests)",
              orphan_name(y), VEC_LINK, orphan_name(orphan_x), made));
  endfunction

  // No error count at x, no timeout or unexpected completion at y, and y's STATUS as modeled
  task stopdown_check_status();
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
    orphan_check_peer_up(y);
  endtask

  // Answer side y's held reads in full, as its completer would have
  function void stopdown_answer_held(int y);
    bn_tlp parts[$];
    foreach (env.held_reads[y][i]) begin
      parts.delete();
      env.completion_parts(y, env.held_reads[y][i], parts);
      foreach (parts[j]) void'(env.send(y, parts[j]));
      env.model.read_by_tag[y].delete(int'(hdr_req_tag(env.held_reads[y][i].hdr)));
    end
    env.held_reads[y].delete();
  endfunction

  // Count the tags of direction xy. With y's completer holding every read, exactly NUM_TAGS
  // of NUM_TAGS + 2 reads of x leave y, each with its own tag. All are answered afterwards.
  task stopdown_tags(int x);
    int y;
    int unsigned count;
    int unsigned np_before;
    int unsigned waited;
    bit tags[int unsigned];
    y = 1 - x;
    count = env.model.num_tags;
    env.completer_on[y] = 1'b0;
    env.held_reads[y].delete();
    np_before = env.ctrl[y].tx_first[CLS_NP];
    for (int unsigned k = 0; k < count + 2; k++)
      void'(env.read(x, BAR2 + off(32'hd_0000 + 64 * k), 8, BAR_2));

    // Wait for every tag to be in use, then for any read beyond them
    waited = 0;
    while (env.held_reads[y].size() < count && waited < 3000) begin
      cycles(1, y);
      waited++;
    end
    cycles(200, y);
    foreach (env.held_reads[y][i]) tags[int'(hdr_req_tag(env.held_reads[y][i].hdr))] = 1'b1;
    env.check(env.ctrl[y].tx_first[CLS_NP] - np_before == count && tags.num() == count, $sformatf(
              "%0d of %0d reads of side %s left side %s with %0d tags, all %0d tags free and distinct",
              env.ctrl[y].tx_first[CLS_NP] - np_before, count + 2, orphan_name(x), orphan_name(y),
              tags.num(), count));

    // Answer them and let the last two through
    env.completer_on[y] = 1'b1;
    stopdown_answer_held(y);
    env.drain(6000);
    env.check(env.sb.pending() == 0 && env.ctrl[y].tx_first[CLS_NP] - np_before == count + 2,
              $sformatf("every one of the %0d reads answered as predicted (%0d left side %s, %0d pending)",
                        count + 2, env.ctrl[y].tx_first[CLS_NP] - np_before, orphan_name(y),
                        env.sb.pending()));
  endtask

  // Give the verdict of the round and clear what it left
  task stopdown_close(int x);
    int unsigned failures;
    close_round();
    env.model.orphaned[1-x].delete();
    env.held_reads[1-x].delete();
    env.completer_on[1-x] = 1'b1;
    failures = stopdown_failed() - stopdown_failures;
    say($sformatf("round %s %s", orphan_round, failures == 0 ? "passed" :
                  $sformatf("FAILED with %0d errors", failures)));
  endtask

  // Case 1: a read outstanding on y's link, its completion returned after x's down
  task test_stopdown_cpl();
    orphan_setup();
    for (int x = 0; x < 2; x++) begin
      stopdown_cpl_round(x, 1'b1);
      stopdown_cpl_round(x, 1'b0);
    end
    orphan_finish();
  endtask

  task stopdown_cpl_round(int x, bit reuse_first);
    int y;
    int up;
    int unsigned np_before;
    logic [9:0] tag;
    bn_tlp read;
    bn_tlp again;
    bn_tlp request;
    bn_tlp parts[$];
    bn_pred again_pred;
    string name;
    string order;
    y = 1 - x;
    order = reuse_first ? "before" : "after";
    name = $sformatf("cpl x=%s, tag reused %s the stale completion", orphan_name(x), order);
    say($sformatf("round %s: side %s read outstanding on side %s's link while side %s is stopped through side %s's down",
                  name, orphan_name(x), orphan_name(y), orphan_name(y), orphan_name(x)));
    stopdown_begin(x, name, 1'b0);

    // Hold the read at y's completer and stop y 20 cycles after it left
    env.completer_on[y] = 1'b0;
    tag = env.take_tag(x);
    read = orphan_read_tlp(x, 32'hb_0000 + 256 * x + 64 * reuse_first, 8, tag);
    again = orphan_read_tlp(x, 32'hb_1000 + 256 * x + 64 * reuse_first, 8, tag);
    np_before = env.ctrl[y].tx_first[CLS_NP];
    orphan_present(read, orphan_zero, 1'b1);
    wait_tx(y, CLS_NP, np_before + 1);
    cycles(19, y);
    stopdown_stop(y);
    env.check(env.held_reads[y].size() == 1, $sformatf(
              "the read left side %s before its clock stopped", orphan_name(y)));
    request = env.held_reads[y].size() > 0 ? env.held_reads[y].pop_front() : null;
    env.completer_on[y] = 1'b1;

    // Take x down and back, then run y again
    stopdown_downs(orphan_cycle + 20, 1, up);
    orphan_until(up + 100);
    stopdown_restart(y);
    cycles(20, y);
    if (request != null) env.completion_parts(y, request, parts);

    // Return the stale completion and reuse the tag in either order
    if (reuse_first) begin
      say($sformatf("side %s reuses tag %0d, then side %s's partner returns the stale completion",
                    orphan_name(x), tag, orphan_name(y)));
      again_pred = env.send(x, again);
      wait_tx(y, CLS_NP, np_before + 2);
      foreach (parts[i]) void'(env.send(y, parts[i]));
    end else begin
      say($sformatf("side %s's partner returns the stale completion, then side %s reuses tag %0d",
                    orphan_name(y), orphan_name(x), tag));
      foreach (parts[i]) void'(env.send(y, parts[i]));
      cycles(300, y);
      again_pred = env.send(x, again);
    end
    orphan_until(orphan_cycle + STOPDOWN_QUIET);
    orphan_stop();

    // Check the ports, the new read's data and the events
    orphan_taken_at(0, orphan_zero, "read before the down");
    stopdown_check_link(1);
    stopdown_check_ports(2, 1, "read before the down");
    if (orphan_y_np.size() == 2)
      env.check(hdr_addr(orphan_y_np[1].hdr) [19:0] == again.addr() [19:0], $sformatf(
                "second read leaving side %s is the one taken after the return", orphan_name(y)));
    env.check(!waiting(again_pred) && env.sb.mismatches == stopdown_mismatches, $sformatf(
              "new read with tag %0d got its own data (%0d scoreboard errors in the round)", tag,
              env.sb.mismatches - stopdown_mismatches));
    stopdown_check_event();
    stopdown_check_status();
    stopdown_tags(x);
    stopdown_close(x);
  endtask

  // Case 2: the UR owed by y's own flush, with y stopped before delivering it
  task test_stopdown_owed();
    orphan_setup();
    for (int x = 0; x < 2; x++) for (int k = 2; k <= 6; k++) stopdown_owed_round(x, k);
    orphan_finish();
  endtask

  task stopdown_owed_round(int x, int k);
    int y;
    int up;
    int unsigned np_before;
    bn_tlp read;
    string name;
    y = 1 - x;
    name = $sformatf("owed x=%s K=%0d", orphan_name(x), k);
    say($sformatf("round %s: side %s's link down with a read of side %s outstanding, its clock stopped %0d cycles into the down",
                  name, orphan_name(y), orphan_name(x), k));
    stopdown_begin(x, name, 1'b0);

    // Hold the read at y's completer, whose answer is lost with y's link
    env.completer_on[y] = 1'b0;
    read = orphan_read_tlp(x, 32'hc_0000 + 256 * x + 64 * k);
    np_before = env.ctrl[y].tx_first[CLS_NP];
    orphan_present(read, orphan_zero, 1'b1);
    wait_tx(y, CLS_NP, np_before + 1);
    cycles(20, y);

    // Take y down. The controller drives the state at y's next edge, and the bridge first
    // samples it one edge later, so y is stopped after k edges that see the down.
    #0.1;
    env.model.side[y].link = LINK_DOWN;
    env.ctrl[y].set_link(LINK_DOWN);
    cycles(k, y);
    stopdown_stop(y);
    env.check(env.held_reads[y].size() == 1, $sformatf(
              "the read left side %s before its link went down", orphan_name(y)));
    env.held_reads[y].delete();
    env.completer_on[y] = 1'b1;

    // Take x down and back, run y again and return y's link after the containment bound
    stopdown_downs(orphan_cycle + 20, 1, up);
    orphan_until(up + 100);
    stopdown_restart(y);
    cycles(stopdown_length(), y);
    #0.1;
    say($sformatf("side %s link returns to L0", orphan_name(y)));
    env.model.side[y].link = LINK_L0;
    env.ctrl[y].set_link(LINK_L0);
    orphan_until(orphan_cycle + STOPDOWN_QUIET);
    orphan_stop();

    orphan_taken_at(0, orphan_zero, "read");
    stopdown_check_link(1);
    stopdown_check_ports(1, 0, "read owed by the flush");
    stopdown_check_event();
    stopdown_check_status();
    stopdown_tags(x);
    stopdown_close(x);
  endtask

  // Cases 3 and 4: a read held at y for credits through one or four downs of x
  task test_stopdown_event();
    orphan_setup();
    for (int x = 0; x < 2; x++) stopdown_held_round(x, 1);
    orphan_finish();
  endtask

  task test_stopdown_four();
    orphan_setup();
    for (int x = 0; x < 2; x++) stopdown_held_round(x, 4);
    orphan_finish();
  endtask

  task stopdown_held_round(int x, int unsigned downs);
    int y;
    int up;
    int release_at;
    bn_tlp read;
    string name;
    y = 1 - x;
    name = $sformatf("held x=%s downs=%0d", orphan_name(x), downs);
    say($sformatf("round %s: side %s read waits for side %s's credits, side %s stopped through %0d downs of side %s",
                  name, orphan_name(x), orphan_name(y), orphan_name(y), downs, orphan_name(x)));
    stopdown_begin(x, name, 1'b1);
    read = orphan_read_tlp(x, 32'he_0000 + 256 * x + 64 * downs);
    orphan_unexpected(x, read, ROUTE_FWD, "read");
    orphan_present(read, orphan_zero, 1'b0);

    // Stop y 100 cycles after the take, take x down and back, then run y again
    orphan_until(orphan_zero + 100);
    stopdown_stop(y);
    stopdown_downs(orphan_cycle + 20, downs, up);
    orphan_until(up + 100);
    stopdown_restart(y);

    // Return y's credits 50 cycles later
    release_at = up + 150;
    orphan_until(release_at);
    say($sformatf("side %s NP credits return in cycle %0d", orphan_name(y), release_at - orphan_zero));
    orphan_release(y);
    orphan_until(release_at + STOPDOWN_QUIET);
    orphan_stop();

    orphan_taken_at(0, orphan_zero, "read");
    stopdown_check_link(downs);
    stopdown_check_ports(0, 0, "discarded read");
    stopdown_check_event();
    stopdown_check_status();
    stopdown_tags(x);
    stopdown_close(x);
  endtask

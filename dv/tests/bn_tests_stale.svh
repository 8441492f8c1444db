// Top-level tests: answers toward x handed on as y's clock stops

  // Cycles of x after y's clock runs again before a peer round's ports are judged
  localparam int unsigned STALE_QUIET = 1000;

  // Most stop points swept per direction, should a measured path run long
  localparam int unsigned STALE_MOST = 64;

  // Cycles of y from the take of the read (case 1) or of its completion at y (case 2) to the
  // answer at x's Cpl port
  int unsigned stale_latency[2];

  // Stop points of the rounds at which an answer left x before its down
  string stale_early_at;

  // Completions at x's Cpl port in the round. Only the given read may be answered, once at
  // most, and only by a completion whose first beat was taken before x's first down cycle.
  function void stale_check_answers(bn_tlp request, string what, int unsigned stop);
    int unsigned key;
    int down;
    int unsigned early;
    int unsigned late;
    int unsigned other;
    key = {hdr_req_id(request.hdr), 6'd0, hdr_req_tag(request.hdr)};
    down = orphan_down_at - orphan_zero;
    early = 0;
    late = 0;
    other = 0;
    foreach (orphan_x_cpl[i]) begin
      if (bn_scoreboard::cpl_key(orphan_x_cpl[i].hdr) != key) other++;
      else if (orphan_x_cpl[i].cycle < down) early++;
      else late++;
    end
    env.check(late == 0 && other == 0 && early <= 1, $sformatf(
              "%0d answers to the %s left side %s's Cpl transmit port before its down in cycle %0d, %0d from then on, %0d other completions (at most 1, 0 and 0 expected)%s",
              early, what, orphan_name(orphan_x), down, late, other,
              orphan_list(orphan_x_cpl, early)));
    env.check(orphan_x_err == 0, $sformatf("no error report at side %s (valid in %0d cycles)",
                                           orphan_name(orphan_x), orphan_x_err));
    if (early > 0) stale_early_at = {stale_early_at, $sformatf(" %0d", stop)};
  endfunction

  // Values of y's scratchpads 1 to 3 in a peer round
  function logic [31:0] stale_value(int x, int unsigned stop, int unsigned index);
    return 32'h5e00_0000 | 32'(x << 16) | 32'(stop << 8) | 32'(index);
  endfunction

  task stale_set_spads(int x, int unsigned stop);
    for (int unsigned i = 1; i <= 3; i++)
      env.reg_write(1 - x, REG_SPAD + 13'(4 * i), stale_value(x, stop, i));
  endtask

  // Case 1: a peer register read of x, with y's clock stopped at each point of its path
  task test_stale_peer_read();
    int unsigned last;
    orphan_setup();
    for (int x = 0; x < 2; x++) begin
      stale_early_at = "";
      stale_peer_latency(x);
      last = stale_latency[x] < STALE_MOST ? stale_latency[x] : STALE_MOST;
      for (int unsigned stop = 0; stop <= last; stop++) stale_peer_round(x, stop);
      say($sformatf("side %s: the answer left before the down in the rounds stopped at edges%s of side %s",
                    orphan_name(x), stale_early_at == "" ? " (none)" : stale_early_at,
                    orphan_name(1 - x)));
    end
    orphan_finish();
  endtask

  // Measure the path of a peer register read with both clocks running
  task stale_peer_latency(int x);
    int y;
    int unsigned edges;
    bn_tlp read;
    string name;
    y = 1 - x;
    name = $sformatf("peer x=%s, clocks running", orphan_name(x));
    say($sformatf("round %s: side %s reads PEER_SPAD[1] with side %s's clock running",
                  name, orphan_name(x), orphan_name(y)));
    stale_set_spads(x, 99);
    stopdown_begin(x, name, 1'b0);
    read = orphan_peer_tlp(x, 1);
    orphan_present(read, orphan_zero, 1'b1);

    // Count side y's edges from the take to the answer at x's port
    orphan_until(orphan_zero);
    edges = 0;
    while (orphan_x_cpl.size() == 0 && edges < 1000) begin
      cycles(1, y);
      edges++;
    end
    stale_latency[x] = edges;
    orphan_until(orphan_cycle + 100);
    orphan_stop();

    orphan_taken_at(0, orphan_zero, "PEER_SPAD[1] read");
    env.check(orphan_x_cpl.size() == 1 && edges < 1000 && env.sb.pending() == 0, $sformatf(
              "PEER_SPAD[1] read answered once at side %s's Cpl transmit port, %0d edges of side %s after the take (%0d completions, %0d pending)",
              orphan_name(x), edges, orphan_name(y), orphan_x_cpl.size(), env.sb.pending()));
    env.check(env.last_reg_value(x) == stale_value(x, 99, 1), $sformatf(
              "PEER_SPAD[1] read returns %08x (%08x expected)", env.last_reg_value(x),
              stale_value(x, 99, 1)));
    stopdown_close(x);
  endtask

  task stale_peer_round(int x, int unsigned stop);
    int y;
    int up;
    int unsigned taken_edge;
    logic [9:0] tag;
    bn_tlp read;
    bn_tlp again;
    bn_pred pred;
    string name;
    y = 1 - x;
    name = $sformatf("peer x=%s S=%0d", orphan_name(x), stop);
    say($sformatf("round %s: side %s reads PEER_SPAD[1], side %s stopped %0d of its edges after the take, side %s down and back",
                  name, orphan_name(x), orphan_name(y), stop, orphan_name(x)));
    stale_set_spads(x, stop);
    stopdown_begin(x, name, 1'b0);

    // Predict the answer as optional, because it may leave x before the down
    tag = env.take_tag(x);
    read = orphan_peer_tlp(x, 1, 4, tag);
    again = orphan_peer_tlp(x, 2, 8, tag);
    pred = env.predict(x, read);
    env.check(pred.route == ROUTE_INT, "PEER_SPAD[1] read is an internal read at ingress");
    pred.optional = 1'b1;
    env.sb.add(pred);
    orphan_present(read, orphan_zero, 1'b0);

    // Stop y, take x down and back, then run y again
    orphan_until(orphan_zero);
    taken_edge = env.ctrl[y].cycle;
    stopdown_stop(y, stop);
    env.check(stopdown_edges == taken_edge + stop, $sformatf(
              "side %s stopped %0d of its edges after the take (%0d expected)", orphan_name(y),
              stopdown_edges - taken_edge, stop));
    stopdown_downs(orphan_cycle + 20, 1, up);
    orphan_until(up + 100);
    stopdown_restart(y);
    orphan_until(orphan_cycle + STALE_QUIET);
    orphan_stop();
    env.sb.forget_optional();

    // Check the ports and the event, then reuse the tag
    orphan_taken_at(0, orphan_zero, "PEER_SPAD[1] read");
    stopdown_check_link(1);
    env.check(orphan_y_np.size() == 0 && orphan_y_p.size() == 0, $sformatf(
              "no TLP left side %s's transmit port (%0d reads, %0d posted)", orphan_name(y),
              orphan_y_np.size(), orphan_y_p.size()));
    stale_check_answers(read, "PEER_SPAD[1] read", stop);
    stopdown_check_event();
    orphan_served(x, again, $sformatf("PEER_SPAD[2] and [3] read with tag %0d", tag));
    env.check(env.last_reg_value(x) == stale_value(x, stop, 2), $sformatf(
              "new read returns %08x first (%08x expected)", env.last_reg_value(x),
              stale_value(x, stop, 2)));
    stopdown_check_status();
    stopdown_close(x);
  endtask

  // Case 2: the completion of a read of x's hosts, taken at y just before y's clock stops
  task test_stale_cpl_data();
    int unsigned last;
    orphan_setup();
    for (int x = 0; x < 2; x++) begin
      stale_early_at = "";
      stale_cpl_latency(x);
      last = stale_latency[x] > 12 ? stale_latency[x] : 12;
      if (last > STALE_MOST) last = STALE_MOST;
      for (int unsigned stop = 0; stop <= last; stop++) stale_cpl_round(x, stop);
      say($sformatf("side %s: the completion left before the down in the rounds stopped at edges%s of side %s",
                    orphan_name(x), stale_early_at == "" ? " (none)" : stale_early_at,
                    orphan_name(1 - x)));
    end
    orphan_finish();
  endtask

  // Hold a read of x at y's completer, then return its completion from y's partner and wait
  // for the edge of y that takes the completion's first beat
  task stale_cpl_return(int x, bn_tlp read, bit optional, output int unsigned taken_edge);
    int y;
    int unsigned np_before;
    int unsigned cpl_before;
    int unsigned waited;
    bn_tlp request;
    bn_tlp parts[$];
    bn_pred pred;
    y = 1 - x;
    env.completer_on[y] = 1'b0;
    np_before = env.ctrl[y].tx_first[CLS_NP];
    orphan_present(read, orphan_zero, 1'b1);
    wait_tx(y, CLS_NP, np_before + 1);
    cycles(20, y);
    env.check(env.held_reads[y].size() == 1, $sformatf("the read left side %s",
                                                        orphan_name(y)));
    request = env.held_reads[y].size() > 0 ? env.held_reads[y].pop_front() : null;
    env.completer_on[y] = 1'b1;
    taken_edge = 0;
    if (request == null) return;

    // Predict the completion as optional when it may leave x before the down
    env.completion_parts(y, request, parts);
    cpl_before = env.ctrl[y].rx_first[CLS_CPL];
    foreach (parts[i]) begin
      pred = env.send(y, parts[i]);
      pred.optional = optional;
    end
    env.model.read_by_tag[y].delete(int'(hdr_req_tag(request.hdr)));

    waited = 0;
    while (env.ctrl[y].rx_first[CLS_CPL] == cpl_before && waited < 200) begin
      @(posedge env.ctrl[y].vif.clk);
      #0.1;
      waited++;
    end
    taken_edge = env.ctrl[y].cycle;
    env.check(parts.size() == 1 && env.ctrl[y].rx_first[CLS_CPL] == cpl_before + 1, $sformatf(
              "the completion (%0d parts) taken at side %s's Cpl receive port %0d cycles after it was handed over",
              parts.size(), orphan_name(y), waited));
  endtask

  // Measure the path of the completion with both clocks running
  task stale_cpl_latency(int x);
    int y;
    int unsigned taken_edge;
    int unsigned edges;
    bn_tlp read;
    string name;
    y = 1 - x;
    name = $sformatf("cpl x=%s, clocks running", orphan_name(x));
    say($sformatf("round %s: side %s read answered by side %s's partner with side %s's clock running",
                  name, orphan_name(x), orphan_name(y), orphan_name(y)));
    stopdown_begin(x, name, 1'b0);
    read = orphan_read_tlp(x, 32'hf_2000 + 2048 * x, 64);
    stale_cpl_return(x, read, 1'b0, taken_edge);

    // Count side y's edges from the take at y to the completion at x's port
    edges = 0;
    while (orphan_x_cpl.size() == 0 && edges < 1000) begin
      cycles(1, y);
      edges++;
    end
    stale_latency[x] = edges;
    orphan_until(orphan_cycle + 100);
    orphan_stop();

    orphan_taken_at(0, orphan_zero, "read");
    env.check(orphan_x_cpl.size() == 1 && edges < 1000 && env.sb.pending() == 0, $sformatf(
              "read answered once at side %s's Cpl transmit port, %0d edges of side %s after the completion's take there (%0d completions, %0d pending)",
              orphan_name(x), edges, orphan_name(y), orphan_x_cpl.size(), env.sb.pending()));
    stopdown_close(x);
  endtask

  task stale_cpl_round(int x, int unsigned stop);
    int y;
    int up;
    int unsigned taken_edge;
    logic [9:0] tag;
    bn_tlp read;
    bn_tlp again;
    string name;
    y = 1 - x;
    name = $sformatf("cpl x=%s S=%0d", orphan_name(x), stop);
    say($sformatf("round %s: side %s read answered by side %s's partner, side %s stopped %0d edges after the completion's take, side %s down and back",
                  name, orphan_name(x), orphan_name(y), orphan_name(y), stop, orphan_name(x)));
    stopdown_begin(x, name, 1'b0);
    tag = env.take_tag(x);
    read = orphan_read_tlp(x, 32'hf_0000 + 2048 * x + 64 * stop, 64, tag);
    again = orphan_read_tlp(x, 32'hf_1000 + 2048 * x + 64 * stop, 64, tag);
    stale_cpl_return(x, read, 1'b1, taken_edge);

    // Stop y, take x down and back, then run y again
    stopdown_stop(y, stop);
    env.check(stopdown_edges == taken_edge + stop, $sformatf(
              "side %s stopped %0d edges after the completion's take (%0d expected)",
              orphan_name(y), stopdown_edges - taken_edge, stop));
    stopdown_downs(orphan_cycle + 20, 1, up);
    orphan_until(up + 100);
    stopdown_restart(y);
    orphan_until(orphan_cycle + STOPDOWN_QUIET);
    orphan_stop();
    env.sb.forget_optional();

    // Check the ports and the event, then reuse the tag and count the tags
    orphan_taken_at(0, orphan_zero, "read");
    stopdown_check_link(1);
    env.check(orphan_y_np.size() == 1, $sformatf(
              "%0d reads left side %s's NP transmit port, 1 expected%s", orphan_y_np.size(),
              orphan_name(y), orphan_list(orphan_y_np, 1)));
    stale_check_answers(read, "read", stop);
    stopdown_check_event();
    orphan_served(x, again, $sformatf("BAR2 read with tag %0d", tag));
    stopdown_check_status();
    stopdown_tags(x);
    stopdown_close(x);
  endtask

  // Case 3: the UR owed by y's flush, with y stopped 0 to 16 edges into its own down
  task test_stale_owed_sweep();
    orphan_setup();
    for (int x = 0; x < 2; x++) begin
      stale_early_at = "";
      for (int unsigned k = 0; k <= 16; k++) stale_owed_round(x, k);
      say($sformatf("side %s: the owed UR left before the down in the rounds stopped at edges%s of side %s",
                    orphan_name(x), stale_early_at == "" ? " (none)" : stale_early_at,
                    orphan_name(1 - x)));
    end
    orphan_finish();
  endtask

  task stale_owed_round(int x, int unsigned k);
    int y;
    int up;
    int unsigned np_before;
    bn_tlp read;
    bn_pred pred;
    logic [31:0] no_data[$];
    string name;
    y = 1 - x;
    name = $sformatf("owed x=%s K=%0d", orphan_name(x), k);
    say($sformatf("round %s: side %s's link down with a read of side %s outstanding, its clock stopped %0d cycles into the down",
                  name, orphan_name(y), orphan_name(x), k));
    stopdown_begin(x, name, 1'b0);

    // Hold the read at y's completer, whose answer is lost with y's link
    env.completer_on[y] = 1'b0;
    read = orphan_read_tlp(x, 32'hc_8000 + 2048 * x + 64 * k);
    np_before = env.ctrl[y].tx_first[CLS_NP];
    orphan_present(read, orphan_zero, 1'b1);
    wait_tx(y, CLS_NP, np_before + 1);
    cycles(20, y);

    // Expect the owed UR as optional. Y delivers it before x's down once its flush has run
    // far enough before the stop, and x's read is then answered as usual.
    pred = new();
    pred.ingress = x;
    pred.route = ROUTE_GEN_UR;
    pred.request = read;
    pred.out = env.model.completion_for(x, read, CPL_UR, no_data);
    pred.hdr_mask = env_t::owed_mask();
    pred.optional = 1'b1;
    env.sb.add(pred);

    // Take y down and stop it after k edges that see the down, as in stopdown_owed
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
    env.sb.forget_optional();

    orphan_taken_at(0, orphan_zero, "read");
    stopdown_check_link(1);
    env.check(orphan_y_np.size() == 1, $sformatf(
              "%0d reads left side %s's NP transmit port, 1 expected%s", orphan_y_np.size(),
              orphan_name(y), orphan_list(orphan_y_np, 1)));
    stale_check_answers(read, "read owed by the flush", k);
    if (orphan_x_cpl.size() == 1)
      env.check(cpl_status(orphan_x_cpl[0].hdr) == CPL_UR, $sformatf(
                "the answer that left side %s before its down is the owed UR (status %0d)",
                orphan_name(x), cpl_status(orphan_x_cpl[0].hdr)));
    stopdown_check_event();
    stopdown_check_status();
    stopdown_tags(x);
    stopdown_close(x);
  endtask

// Top-level tests: requests that meet

  // Cycles of the side under test, counted by its own watch, and what its ports showed
  int meet_side;
  int unsigned meet_gen = 0;
  int unsigned meet_cycle;
  int meet_down_at;
  int meet_peer_down_at;
  int meet_bme_at;
  bit meet_cpl_armed;
  logic [HDR_W-1:0] meet_cpl_hdr;
  int meet_cpl_at;
  bit meet_read_armed;
  logic [63:0] meet_read_addr;
  logic [HDR_W-1:0] meet_read_hdr;
  int meet_read_first;
  int meet_read_last;
  int meet_read_taken;
  int unsigned meet_read_takes;

  // Cycles per age tick, the phase of the timeouts and the cycles from handing a read to
  // side x's controller to its first presentation at side y
  localparam int unsigned MEET_TICK = 64;
  localparam int unsigned MEET_DOWN_CYCLES = 120;
  int unsigned meet_tick;
  int unsigned meet_phase;
  int unsigned meet_latency;
  int unsigned meet_round;

  function string meet_name(int s);
    return s == 0 ? "A" : "B";
  endfunction

  function string meet_status(logic [2:0] status);
    case (status)
      CPL_SC:  return "SC";
      CPL_UR:  return "UR";
      CPL_CA:  return "CA";
      default: return $sformatf("status %0d", status);
    endcase
  endfunction

  function void meet_clear();
    meet_down_at = -1;
    meet_peer_down_at = -1;
    meet_bme_at = -1;
    meet_cpl_armed = 1'b0;
    meet_cpl_at = -1;
    meet_read_armed = 1'b0;
    meet_read_hdr = '0;
    meet_read_first = -1;
    meet_read_last = -1;
    meet_read_taken = -1;
    meet_read_takes = 0;
  endfunction

  // Sample side y's ports at each of its edges, as the bridge samples them
  task meet_watch_side(int y, int unsigned gen);
    while (gen == meet_gen) begin
      @(posedge env.ctrl[y].vif.clk);
      if (gen != meet_gen) break;
      meet_cycle++;
      if (meet_down_at < 0 && env.ctrl[y].vif.link_state == LINK_DOWN) meet_down_at = meet_cycle;
      if (meet_peer_down_at < 0 && env.ctrl[1-y].vif.link_state == LINK_DOWN)
        meet_peer_down_at = meet_cycle;
      if (meet_bme_at < 0 && !env.ctrl[y].vif.bus_master_en) meet_bme_at = meet_cycle;
      if (meet_cpl_armed && meet_cpl_at < 0 && env.ctrl[y].vif.rx_sop
          && env.ctrl[y].vif.rx_cpl_valid && env.ctrl[y].vif.rx_cpl_ready
          && env.ctrl[y].vif.rx_hdr == meet_cpl_hdr)
        meet_cpl_at = meet_cycle;
      if (meet_read_armed && env.ctrl[y].vif.tx_np_valid && env.ctrl[y].vif.tx_sop
          && hdr_addr(env.ctrl[y].vif.tx_hdr) == meet_read_addr) begin
        if (meet_read_first < 0) begin
          meet_read_first = meet_cycle;
          meet_read_hdr = env.ctrl[y].vif.tx_hdr;
        end
        meet_read_last = meet_cycle;
        if (env.ctrl[y].vif.tx_np_ready) begin
          meet_read_taken = meet_cycle;
          meet_read_takes++;
        end
      end
    end
  endtask

  // Step to 0.1 ns after side y's next edge. A change handed to a controller model there is
  // driven at the following edge and sampled at the one after.
  task meet_step();
    @(posedge env.ctrl[meet_side].vif.clk);
    #0.1;
  endtask

  task meet_until(int unsigned cycle, string what = "");
    if (what != "")
      env.check(meet_cycle <= cycle, $sformatf("%s in time (cycle %0d, now %0d)", what, cycle,
                                               meet_cycle));
    while (meet_cycle < cycle) meet_step();
  endtask

  function void meet_link(int s, bn_link_e state);
    env.model.side[s].link = state;
    env.ctrl[s].set_link(state);
  endfunction

  // First cycle after c in which a tag can time out
  function int unsigned meet_next_timeout(int unsigned c);
    return c + 1 + (meet_phase + meet_tick - (c + 1) % meet_tick) % meet_tick;
  endfunction

  function int unsigned meet_offset(int unsigned c);
    return (c + meet_tick - meet_phase) % meet_tick;
  endfunction

  // Completion that the bridge makes toward side x for a read, with the bytes still expected
  function bn_pred meet_expect_owed(int x, bn_tlp request, logic [2:0] status,
                                    int unsigned bytes, logic [6:0] lower, bit optional);
    bn_pred pred;
    logic [31:0] no_data[$];
    pred = new();
    pred.ingress = x;
    pred.route = ROUTE_GEN_UR;
    pred.request = request;
    pred.out = env.model.completion_for(x, request, status, no_data);
    pred.out.hdr[43:32] = 12'(bytes);
    pred.out.hdr[70:64] = lower;
    pred.optional = optional;
    env.sb.add(pred);
    return pred;
  endfunction

  // Timeout report at side y, which carries the Completer Abort with the bridge tag
  function bn_pred meet_expect_report(int y, bn_tlp request, logic [HDR_W-1:0] issued,
                                      int unsigned bytes, logic [6:0] lower, bit optional);
    bn_pred pred;
    pred = new();
    pred.ingress = y;
    pred.err_valid = 1'b1;
    pred.err_kind = ERR_CPL_TIMEOUT;
    pred.request = new();
    pred.request.hdr = cpl_make(1'b0, CPL_CA, 16'h0, 12'(bytes), env.model.side[y].cfg.func_id,
                                hdr_req_tag(issued), lower, 10'h0, hdr_tc(request.hdr),
                                {hdr_ido(request.hdr), request.hdr[13:12]});
    pred.optional = optional;
    env.sb.add(pred);
    return pred;
  endfunction

  function bn_pred meet_expect_unexp(int y, bn_tlp cpl);
    bn_pred pred;
    pred = new();
    pred.ingress = y;
    pred.err_valid = 1'b1;
    pred.err_kind = ERR_UNEXP_CPL;
    pred.request = cpl;
    env.sb.add(pred);
    return pred;
  endfunction

  // Completions that reached side x for one read, in the order they left
  function void meet_cpls_of(int x, bn_tlp request, ref logic [HDR_W-1:0] got[$]);
    int unsigned key;
    key = {hdr_req_id(request.hdr), 6'd0, hdr_req_tag(request.hdr)};
    got.delete();
    foreach (port_log[x][i])
      if (port_log[x][i].transmit && port_log[x][i].cls == CLS_CPL
          && bn_scoreboard::cpl_key(port_log[x][i].hdr) == key)
        got.push_back(port_log[x][i].hdr);
  endfunction

  function string meet_list(logic [HDR_W-1:0] got[$]);
    string text;
    text = "";
    foreach (got[i])
      text = {text, i == 0 ? "" : " ", $sformatf("%s/%0d", meet_status(cpl_status(got[i])),
                                                 cpl_byte_count(got[i]))};
    return got.size() == 0 ? "none" : text;
  endfunction

  task meet_await_cpls(int x, bn_tlp request, int unsigned count, int unsigned max_cycles);
    logic [HDR_W-1:0] got[$];
    int unsigned waited;
    waited = 0;
    meet_cpls_of(x, request, got);
    while (got.size() < count && waited < max_cycles) begin
      cycles(1, x);
      waited++;
      meet_cpls_of(x, request, got);
    end
    cycles(40, x);
  endtask

  task meet_counter(int y, logic [12:0] offset, string name, int unsigned expected);
    void'(env.reg_read_expect(y, offset, expected));
    settle(y, 2000);
    env.check(env.last_reg_value(y) == expected, $sformatf(
              "%s of side %s reads %0d, %0d expected", name, meet_name(y), env.last_reg_value(y),
              expected));
  endtask

  // Shorten side y's tick, hold the reads that leave y at its completer, and start the watch
  task meet_begin(int x, int unsigned tick, bit calibrate);
    int y;
    y = 1 - x;
    meet_tick = tick;
    env.reg_write(y, REG_CPL_TIMEOUT, tick);
    env.completer_on[y] = 1'b0;
    env.ctrl[0].rx_gap_max = 0;
    env.ctrl[1].rx_gap_max = 0;
    env.drain(4000);
    meet_gen++;
    meet_side = y;
    meet_cycle = 0;
    meet_clear();
    fork
      meet_watch_side(y, meet_gen);
    join_none
    meet_step();
    if (calibrate) meet_calibrate(x);
  endtask

  task meet_end(int x);
    int y;
    y = 1 - x;
    meet_gen++;
    env.completer_on[y] = 1'b1;
    env.ctrl[y].tx_ready_pct[1] = 100;
    env.held_reads[y].delete();
    cycles(2, y);
  endtask

  task meet_round_start(int x);
    int y;
    y = 1 - x;
    env.reg_write(y, REG_CNT_UNEXP_CPL, 0);
    env.reg_write(y, REG_CNT_TIMEOUT, 0);
    env.drain(4000);
    log_ports();
    meet_clear();
    meet_step();
    meet_round++;
  endtask

  task meet_round_end(int x);
    int y;
    y = 1 - x;
    env.sb.forget_optional();
    close_round();
    env.held_reads[y].delete();
    port_log_on = 1'b0;
    cycles(2, x);
    cycles(2, y);
  endtask

  // Wait for the watched read's first presentation at side y
  task meet_await_read(int unsigned max_cycles, output bit presented);
    int unsigned waited;
    waited = 0;
    while (meet_read_first < 0 && waited < max_cycles) begin
      meet_step();
      waited++;
    end
    presented = meet_read_first >= 0;
    env.check(presented, $sformatf("read presented at side %s's NP channel", meet_name(meet_side)));
  endtask

  function bn_pred meet_held_read(int x, output bn_tlp tlp);
    bn_pred pred;
    tlp  = make_read(x, BAR2 + off(32'h3_0000 + 256 * meet_round), 64, BAR_2);
    pred = env.predict(x, tlp);
    env.check(pred.route == ROUTE_FWD, "read is forwarded at ingress");
    meet_read_addr = pred.out.addr();
    meet_read_armed = 1'b1;
    return pred;
  endfunction

  // Hand a read over so that it reaches side y's port half a tick away from a timeout cycle
  task meet_send_aimed(int x, bn_tlp tlp);
    while ((meet_cycle + meet_latency + meet_tick - meet_phase) % meet_tick != meet_tick / 2)
      meet_step();
    env.ctrl[x].send(tlp);
  endtask

  // Hold a read at side y's port until its tag times out, which gives the timeout phase
  task meet_calibrate(int x);
    int y;
    bit presented;
    bn_tlp tlp;
    int unsigned sent;
    int unsigned waited;
    int unsigned held_for;
    y = 1 - x;
    meet_round_start(x);
    say($sformatf("read from side %s held at side %s's NP channel until its tag times out, tick %0d",
                  meet_name(x), meet_name(y), meet_tick));
    env.ctrl[y].tx_ready_pct[1] = 0;
    void'(meet_held_read(x, tlp));
    sent = meet_cycle;
    env.ctrl[x].send(tlp);
    meet_await_read(3000, presented);
    if (!presented) begin
      meet_round_end(x);
      return;
    end
    meet_latency = meet_read_first - sent;
    void'(meet_expect_owed(x, tlp, CPL_CA, 64, tlp.addr() [6:0], 1'b0));
    void'(meet_expect_report(y, tlp, meet_read_hdr, 64, tlp.addr() [6:0], 1'b0));

    // Wait for the read to leave the bus
    waited = 0;
    while (meet_read_last == meet_cycle && waited < 9 * meet_tick + 64) begin
      meet_step();
      waited++;
    end
    held_for = meet_read_last - meet_read_first;
    meet_phase = meet_read_last % meet_tick;
    say($sformatf("read presented %0d cycles after it was handed over, left the bus %0d cycles later, timeout phase %0d",
                  meet_latency, held_for, meet_phase));
    env.check(held_for > 7 * meet_tick - 16 && held_for <= 8 * meet_tick, $sformatf(
              "held read timed out 7 to 8 ticks after it was presented (%0d cycles)", held_for));

    env.ctrl[y].tx_ready_pct[1] = 100;
    meet_await_cpls(x, tlp, 1, 2000);
    meet_until(meet_cycle + 60);
    env.check(meet_read_takes == 0, "timed-out read never left");
    meet_counter(y, REG_CNT_TIMEOUT, "CNT_TIMEOUT", 1);
    meet_round_end(x);
  endtask

  // A completion taken at side y's receive port at each offset from t - 4 to t + 1, where t
  // is the first cycle in which y's link shows down: the second half of a read, its first
  // half, and the whole read in one completion whose second beat comes 7 cycles after its first.
  // A completion reaches the tag table with its last beat, so the offset is that of the last beat.
  localparam int MEET_SECOND_HALF = 0;
  localparam int MEET_FIRST_HALF = 1;
  localparam int MEET_WHOLE = 2;
  localparam int MEET_WHOLE_LAST = 7;

  task test_meet_cpl_down();
    setup();
    meet_round = 0;
    for (int x = 0; x < 2; x++) begin
      meet_begin(x, 256, 1'b0);
      for (int d = -4; d <= 1; d++)
        for (int kind = MEET_SECOND_HALF; kind <= MEET_WHOLE; kind++) cpl_down_round(x, d, kind);
      meet_end(x);
    end
  endtask

  task cpl_down_round(int x, int d, int kind);
    string what[3] = '{"second half", "first half", "last beat of a two-beat whole completion"};
    int y;
    bn_tlp request;
    bn_tlp original;
    bn_tlp parts[$];
    bn_tlp cpl;
    int unsigned tag;
    int unsigned waited;
    int unsigned owed_bytes;
    logic [6:0] first_byte;
    int link_slot;
    int cpl_slot;
    bit handled;
    logic [HDR_W-1:0] got[$];
    string expected;
    y = 1 - x;
    handled = d <= -2;
    meet_round_start(x);
    say($sformatf("round %0d: the %s of a read from side %s taken at side %s's receive port in cycle t %s %0d",
                  meet_round, what[kind], meet_name(x), meet_name(y), d < 0 ? "-" : "+",
                  d < 0 ? -d : d));

    // Send a 128-byte read and hold it at side y's completer
    void'(env.read(x, BAR2 + off(32'h2_0000 + 256 * meet_round), 128, BAR_2));
    waited = 0;
    while (env.held_reads[y].size() == 0 && waited < 3000) begin
      meet_step();
      waited++;
    end
    env.check(env.held_reads[y].size() == 1, $sformatf("read left side %s", meet_name(y)));
    if (env.held_reads[y].size() == 0) begin
      meet_round_end(x);
      return;
    end
    request = env.held_reads[y].pop_front();
    tag = int'(hdr_req_tag(request.hdr));
    original = env.model.read_by_tag[y][tag];
    if (kind == MEET_WHOLE) env.completer_split[y] = 128;
    env.completion_parts(y, request, parts);
    env.completer_split[y] = 64;
    env.check(parts.size() == (kind == MEET_WHOLE ? 1 : 2), $sformatf(
              "read is answered in %0d completions", parts.size()));

    // Answer the first half at once when the second one meets the flush
    if (kind == MEET_SECOND_HALF) begin
      void'(env.send(y, parts[0]));
      settle(x, 2000);
      cpl = parts[1];
    end else begin
      cpl = parts[0];
    end
    owed_bytes = kind == MEET_SECOND_HALF ? 64 : 128;
    first_byte = original.addr() [6:0] + (kind == MEET_SECOND_HALF ? 7'h40 : 7'h00);

    // Predict the outcome that the table gives for the offset
    if (handled) begin
      env.sb.add(env.model.predict_cpl(y, cpl));
      if (kind == MEET_FIRST_HALF)
        void'(meet_expect_owed(x, original, CPL_UR, 64, first_byte + 7'h40, 1'b0));
      expected = kind == MEET_SECOND_HALF ? "SC/128 SC/64" :
                 kind == MEET_FIRST_HALF ? "SC/128 UR/64" : "SC/128";
    end else begin
      void'(meet_expect_unexp(y, cpl));
      void'(meet_expect_owed(x, original, CPL_UR, owed_bytes, first_byte, 1'b0));
      expected = kind == MEET_SECOND_HALF ? "SC/128 UR/64" : "UR/128";
    end
    env.model.read_by_tag[y].delete(tag);

    // Present the completion and take the link down, each two edges before it is sampled
    meet_cpl_hdr = cpl.hdr;
    meet_cpl_armed = 1'b1;
    if (kind == MEET_WHOLE) begin
      env.ctrl[y].rx_beat_gap_min = 6;
      env.ctrl[y].rx_beat_gap_max = 6;
    end
    link_slot = meet_cycle + 6 + (kind == MEET_WHOLE ? MEET_WHOLE_LAST : 0);
    cpl_slot = link_slot + d - (kind == MEET_WHOLE ? MEET_WHOLE_LAST : 0);
    while (meet_cycle <= link_slot || meet_cycle <= cpl_slot) begin
      if (meet_cycle == cpl_slot) env.ctrl[y].send(cpl);
      if (meet_cycle == link_slot) meet_link(y, LINK_DOWN);
      meet_step();
    end
    meet_until(link_slot + 8);
    env.check(meet_down_at == link_slot + 2 && meet_cpl_at == cpl_slot + 2, $sformatf(
              "completion taken in cycle t %s %0d (link down first seen in cycle %0d, completion taken in cycle %0d)",
              d < 0 ? "-" : "+", d < 0 ? -d : d, meet_down_at, meet_cpl_at));

    // Bring the link back and check what reached side x
    meet_until(link_slot + MEET_DOWN_CYCLES);
    env.ctrl[y].rx_beat_gap_min = 0;
    env.ctrl[y].rx_beat_gap_max = 0;
    meet_link(y, LINK_L0);
    settle(x, 3000);
    meet_cpls_of(x, original, got);
    say($sformatf("round %0d: side %s got %s", meet_round, meet_name(x), meet_list(got)));
    env.check(meet_list(got) == expected, $sformatf(
              "completions at side %s %s, %s expected (status/Byte Count)", meet_name(x),
              meet_list(got), expected));
    meet_counter(y, REG_CNT_UNEXP_CPL, "CNT_UNEXP_CPL", !handled);
    meet_counter(y, REG_CNT_TIMEOUT, "CNT_TIMEOUT", 0);
    meet_round_end(x);
  endtask

  // A timeout and a link-down flush of side y on one tag, with the read on the link or held at
  // y's port by its NP ready, and the link down from 2 cycles before the timeout to 1 cycle
  // after it
  task test_meet_timeout_down();
    setup();
    meet_round = 0;
    for (int x = 0; x < 2; x++) begin
      meet_begin(x, MEET_TICK, 1'b1);
      for (int held = 0; held < 2; held++)
        for (int d = -2; d <= 1; d++) timeout_down_round(x, held, d);
      meet_end(x);
    end
  endtask

  task timeout_down_round(int x, bit held, int d);
    int y;
    bit presented;
    bn_tlp tlp;
    bn_pred pred;
    int unsigned timeout_at;
    int unsigned take_at;
    int unsigned down_at;
    logic [6:0] lower;
    logic [HDR_W-1:0] got[$];
    y = 1 - x;
    meet_round_start(x);
    say($sformatf("round %0d: read from side %s %s, side %s's link down in cycle T %s %0d of its timeout T",
                  meet_round, meet_name(x), held ? string'("held at the port") : "on the link",
                  meet_name(y), d < 0 ? "-" : "+", d < 0 ? -d : d));

    // Hold the read at side y's port, and take it half a tick after a timeout cycle when it
    // goes on the link
    env.ctrl[y].tx_ready_pct[1] = 0;
    pred = meet_held_read(x, tlp);
    if (held) begin
      meet_send_aimed(x, tlp);
    end else begin
      env.sb.add(pred);
      env.ctrl[x].send(tlp);
    end
    meet_await_read(3000, presented);
    if (!presented) begin
      meet_round_end(x);
      return;
    end
    if (held) begin
      env.check(meet_offset(meet_read_first) >= meet_tick / 4
                && meet_offset(meet_read_first) <= 3 * meet_tick / 4, $sformatf(
                "read presented %0d cycles after a timeout cycle, away from the tick",
                meet_offset(meet_read_first)));
      timeout_at = meet_next_timeout(meet_read_first) + 7 * meet_tick;
    end else begin
      take_at = meet_next_timeout(meet_read_first) + meet_tick / 2;
      meet_until(take_at - 2, "ready raise");
      env.ctrl[y].tx_ready_pct[1] = 100;
      meet_step();
      env.ctrl[y].tx_ready_pct[1] = 0;
      meet_until(take_at + 4);
      env.check(meet_read_taken == take_at && meet_read_takes == 1, $sformatf(
                "read taken in cycle %0d, half a tick after a timeout cycle (taken %0d times, last in cycle %0d)",
                take_at, meet_read_takes, meet_read_taken));
      env.model.read_by_tag[y].delete(int'(hdr_req_tag(meet_read_hdr)));
      timeout_at = meet_next_timeout(take_at) + 7 * meet_tick;
    end

    // Predict the Completer Abort and report when the timeout comes no later than t
    lower = tlp.addr() [6:0];
    if (d >= 0) begin
      void'(meet_expect_owed(x, tlp, CPL_CA, 64, lower, 1'b0));
      void'(meet_expect_report(y, tlp, meet_read_hdr, 64, lower, 1'b0));
    end else begin
      void'(meet_expect_owed(x, tlp, CPL_UR, 64, lower, 1'b0));
    end

    // Take the link down, two edges before it is sampled
    down_at = timeout_at + d;
    meet_until(down_at - 2, "link down");
    meet_link(y, LINK_DOWN);
    meet_until(down_at + 4);
    env.check(meet_down_at == down_at, $sformatf(
              "link down first seen in cycle %0d, timeout due in cycle %0d (seen in %0d)", down_at,
              timeout_at, meet_down_at));
    if (held && d >= 1)
      env.check(meet_read_last == timeout_at, $sformatf(
                "held read left the bus after its timeout cycle %0d (last presented in %0d)",
                timeout_at, meet_read_last));
    if (held && d < 0)
      env.check(meet_read_last <= down_at, $sformatf(
                "held read left the bus by the link down (last presented in %0d)", meet_read_last));

    // Bring the link back with the NP ready high, and check what reached side x
    meet_until(down_at + MEET_DOWN_CYCLES);
    meet_link(y, LINK_L0);
    env.ctrl[y].tx_ready_pct[1] = 100;
    meet_await_cpls(x, tlp, 1, 3000);
    meet_until(meet_cycle + 60);
    env.check(meet_read_takes == int'(!held), $sformatf(
              "read taken %0d times at side %s, %0d expected", meet_read_takes, meet_name(y),
              !held));
    meet_cpls_of(x, tlp, got);
    say($sformatf("round %0d: side %s got %s", meet_round, meet_name(x), meet_list(got)));
    env.check(got.size() == 1 && cpl_status(got[0]) == (d >= 0 ? CPL_CA : CPL_UR), $sformatf(
              "completions at side %s %s, one %s expected", meet_name(x), meet_list(got),
              d >= 0 ? string'("CA") : "UR"));
    meet_counter(y, REG_CNT_TIMEOUT, "CNT_TIMEOUT", d >= 0);
    meet_counter(y, REG_CNT_UNEXP_CPL, "CNT_UNEXP_CPL", 0);
    meet_round_end(x);
  endtask

  // A timeout and the refusal of a held read after side y's bus master enable falls, from 40
  // cycles before the timeout to 1 cycle after it
  task test_meet_timeout_bme();
    int lead[10] = '{40, 12, 8, 6, 4, 3, 2, 1, 0, -1};
    bit refused[10];
    int last_refused;
    bit ordered;
    setup();
    meet_round = 0;
    for (int x = 0; x < 2; x++) begin
      meet_begin(x, MEET_TICK, 1'b1);
      foreach (lead[i]) bme_meet_round(x, lead[i], refused[i]);

      // Check that the outcome changes once, from refusal to timeout, as the fall nears the timeout
      ordered = 1'b1;
      last_refused = 1000;
      foreach (lead[i]) begin
        if (refused[i] && i > 0 && !refused[i-1]) ordered = 1'b0;
        if (refused[i]) last_refused = lead[i];
      end
      say($sformatf("reads from side %s: refused down to %0d cycles before the timeout",
                    meet_name(x), last_refused));
      env.check(ordered, "refusal wins for every enable fall earlier than one that it wins for");
      meet_end(x);
    end
  endtask

  task bme_meet_round(int x, int lead, output bit refused);
    int y;
    bit presented;
    bn_tlp tlp;
    int unsigned timeout_at;
    int unsigned bme_at;
    logic [6:0] lower;
    bn_pred report;
    bit either;
    bit reported;
    logic [HDR_W-1:0] got[$];
    y = 1 - x;
    either = lead > 0 && lead < 32;
    meet_round_start(x);
    say($sformatf("round %0d: read from side %s held at the port, side %s's bus master enable clear %0d cycles before the timeout",
                  meet_round, meet_name(x), meet_name(y), lead));

    // Hold the read at side y's port
    env.ctrl[y].tx_ready_pct[1] = 0;
    void'(meet_held_read(x, tlp));
    meet_send_aimed(x, tlp);
    meet_await_read(3000, presented);
    if (!presented) begin
      meet_round_end(x);
      return;
    end
    env.check(meet_offset(meet_read_first) >= meet_tick / 4
              && meet_offset(meet_read_first) <= 3 * meet_tick / 4, $sformatf(
              "read presented %0d cycles after a timeout cycle, away from the tick",
              meet_offset(meet_read_first)));
    timeout_at = meet_next_timeout(meet_read_first) + 7 * meet_tick;

    // Expect the refusal far before the timeout, the timeout from its own cycle on, and
    // exactly one of them in between
    lower = tlp.addr() [6:0];
    report = null;
    if (lead >= 32) begin
      void'(meet_expect_owed(x, tlp, CPL_UR, 64, lower, 1'b0));
    end else begin
      void'(meet_expect_owed(x, tlp, CPL_CA, 64, lower, either));
      report = meet_expect_report(y, tlp, meet_read_hdr, 64, lower, either);
      if (either) void'(meet_expect_owed(x, tlp, CPL_UR, 64, lower, 1'b1));
    end

    // Clear the enable, which the bridge samples at the next edge
    bme_at = timeout_at - lead;
    meet_until(bme_at - 1, "enable fall");
    env.model.side[y].cfg.bus_master_en = 1'b0;
    env.drive_cfg(y);
    meet_until(timeout_at + 40);
    env.check(meet_bme_at == bme_at, $sformatf(
              "enable first seen clear in cycle %0d, timeout due in cycle %0d (seen in %0d)",
              bme_at, timeout_at, meet_bme_at));
    env.model.side[y].cfg.bus_master_en = 1'b1;
    env.drive_cfg(y);
    meet_until(meet_cycle + 8);
    env.ctrl[y].tx_ready_pct[1] = 100;
    meet_await_cpls(x, tlp, 1, 3000);
    meet_until(meet_cycle + 60);

    // Exactly one completion, and the report only with the Completer Abort
    meet_cpls_of(x, tlp, got);
    refused = got.size() == 1 && cpl_status(got[0]) == CPL_UR;
    reported = report != null && !waiting(report);
    say($sformatf("round %0d: side %s got %s, %s at side %s", meet_round, meet_name(x),
                  meet_list(got), reported ? string'("ERR_CPL_TIMEOUT") : "no report",
                  meet_name(y)));
    env.check(got.size() == 1 && cpl_status(got[0]) inside {CPL_UR, CPL_CA}, $sformatf(
              "completions at side %s %s, one UR or CA expected", meet_name(x), meet_list(got)));
    env.check(reported == (got.size() == 1 && cpl_status(got[0]) == CPL_CA), $sformatf(
              "ERR_CPL_TIMEOUT at side %s %s, with the Completer Abort only", meet_name(y),
              reported ? string'("raised") : "not raised"));
    env.check(meet_read_takes == 0, "refused or timed-out read never left");
    env.sb.forget_optional();
    meet_counter(y, REG_CNT_TIMEOUT, "CNT_TIMEOUT", reported);
    meet_counter(y, REG_CNT_UNEXP_CPL, "CNT_UNEXP_CPL", 0);
    meet_round_end(x);
  endtask

  // A timeout and the discard of a held read when its requester's link goes down, from 40
  // cycles before the timeout to its cycle
  task test_meet_timeout_discard();
    int lead[6] = '{40, 8, 4, 2, 1, 0};
    setup();
    meet_round = 0;
    for (int x = 0; x < 2; x++) begin
      meet_begin(x, MEET_TICK, 1'b1);
      foreach (lead[i]) discard_meet_round(x, lead[i]);
      meet_end(x);
    end
  endtask

  task discard_meet_round(int x, int lead);
    int y;
    bit presented;
    bn_tlp tlp;
    int unsigned timeout_at;
    int unsigned down_at;
    logic [6:0] lower;
    bn_pred report;
    bit reported;
    logic [HDR_W-1:0] got[$];
    y = 1 - x;
    meet_round_start(x);
    say($sformatf("round %0d: read from side %s held at side %s's port, side %s's link down %0d cycles of %s before the timeout",
                  meet_round, meet_name(x), meet_name(y), meet_name(x), lead, meet_name(y)));

    // Hold the read at side y's port
    env.ctrl[y].tx_ready_pct[1] = 0;
    void'(meet_held_read(x, tlp));
    meet_send_aimed(x, tlp);
    meet_await_read(3000, presented);
    if (!presented) begin
      meet_round_end(x);
      return;
    end
    env.check(meet_offset(meet_read_first) >= meet_tick / 4
              && meet_offset(meet_read_first) <= 3 * meet_tick / 4, $sformatf(
              "read presented %0d cycles after a timeout cycle, away from the tick",
              meet_offset(meet_read_first)));
    timeout_at = meet_next_timeout(meet_read_first) + 7 * meet_tick;

    // No completion may reach side x, and the timeout is reported only if it wins
    lower = tlp.addr() [6:0];
    report = null;
    if (lead < 32) report = meet_expect_report(y, tlp, meet_read_hdr, 64, lower, 1'b1);

    // Take side x's link down near side y's timeout cycle, then bring it back
    down_at = timeout_at - lead;
    meet_until(down_at - 2, "link down");
    meet_link(x, LINK_DOWN);
    meet_until(down_at + MEET_DOWN_CYCLES + 80);
    meet_link(x, LINK_L0);
    env.ctrl[y].tx_ready_pct[1] = 100;
    meet_until(meet_cycle + 300);

    meet_cpls_of(x, tlp, got);
    reported = report != null && !waiting(report);
    say($sformatf("round %0d: side %s's link seen down at side %s in cycle %0d, timeout in cycle %0d, side %s got %s, %s at side %s",
                  meet_round, meet_name(x), meet_name(y), meet_peer_down_at, timeout_at,
                  meet_name(x), meet_list(got), reported ? string'("ERR_CPL_TIMEOUT") :
                  "no report", meet_name(y)));
    env.check(got.size() == 0, $sformatf("no completion reached side %s (%s)", meet_name(x),
                                         meet_list(got)));
    env.check(meet_read_takes == 0, "discarded or timed-out read never left");
    env.sb.forget_optional();
    meet_counter(y, REG_CNT_TIMEOUT, "CNT_TIMEOUT", reported);
    meet_counter(y, REG_CNT_UNEXP_CPL, "CNT_UNEXP_CPL", 0);
    meet_round_end(x);
  endtask

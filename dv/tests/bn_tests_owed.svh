// Top-level tests: L1 permit while a read is owed

  // Kinds of read in the random rounds
  localparam int OWED_BAR2 = 0;
  localparam int OWED_BAR4 = 1;
  localparam int OWED_FLUSH = 2;
  localparam int OWED_PEER = 3;
  localparam int OWED_BME = 4;
  localparam int OWED_BME_HELD = 5;
  localparam int OWED_TIMEOUT = 6;
  localparam int OWED_LOCAL = 7;
  localparam int OWED_INGRESS_UR = 8;
  localparam int OWED_KINDS = 9;

  // The permit must be high again this many cycles after the answer has left
  localparam int unsigned OWED_PERMIT_BOUND = 64;

  // Watch of one read per side, in cycles of that side counted from the start of the test
  int unsigned owed_generation = 0;
  int unsigned owed_cycle[2];
  bit owed_armed[2];
  logic [HDR_W-1:0] owed_read_hdr[2];
  bit owed_write_on[2];
  logic [HDR_W-1:0] owed_write_hdr[2];
  int owed_write_take[2];
  int owed_take[2];
  int owed_last[2];
  int owed_first_high[2];
  int owed_wake_at[2];
  int unsigned owed_checked[2];
  int unsigned owed_high[2];
  int unsigned owed_answers[2];
  logic [HDR_W-1:0] owed_answer_hdr[2];

  // Totals of the random rounds by kind
  int unsigned owed_kind_rounds[OWED_KINDS];
  int unsigned owed_kind_cycles[OWED_KINDS];
  int unsigned owed_kind_longest[OWED_KINDS];
  int unsigned owed_permit_latest;
  bit owed_credits_held;

  function string owed_side(int s);
    return s == 0 ? "A" : "B";
  endfunction

  function string owed_kind_name(int kind);
    case (kind)
      OWED_BAR2: return "BAR2 read";
      OWED_BAR4: return "BAR4 read";
      OWED_FLUSH: return "zero-length BAR2 read";
      OWED_PEER: return "peer register read";
      OWED_BME: return "read refused by a clear bus master enable";
      OWED_BME_HELD: return "read held at the far port, then refused";
      OWED_TIMEOUT: return "read that times out";
      OWED_LOCAL: return "local register read";
      default: return "unsupported read";
    endcase
  endfunction

  // Sample side x's ports at each of its edges, as the bridge samples them
  task owed_watch(int x, int unsigned generation);
    bit in_answer;
    bit ends;
    logic [HDR_W-1:0] hdr;
    in_answer = 1'b0;
    ends = 1'b0;
    while (generation == owed_generation) begin
      @(posedge env.ctrl[x].vif.clk);
      if (generation != owed_generation) break;
      owed_cycle[x]++;
      if (!owed_armed[x]) continue;

      // Permit from the second cycle after the take through the last beat of the answer
      if (owed_take[x] >= 0 && owed_last[x] < 0 && owed_cycle[x] >= owed_take[x] + 2) begin
        owed_checked[x]++;
        if (env.ctrl[x].vif.l1_permit) begin
          if (owed_high[x] == 0) owed_first_high[x] = owed_cycle[x] - owed_take[x];
          owed_high[x]++;
        end
      end
      if (owed_wake_at[x] < 0 && env.ctrl[x].vif.wake) owed_wake_at[x] = owed_cycle[x];

      // Takes at the receive port
      hdr = env.ctrl[x].vif.rx_hdr;
      if (owed_write_on[x] && owed_write_take[x] < 0 && env.ctrl[x].vif.rx_sop
          && env.ctrl[x].vif.rx_p_valid && env.ctrl[x].vif.rx_p_ready && hdr == owed_write_hdr[x])
        owed_write_take[x] = owed_cycle[x];
      if (owed_take[x] < 0 && env.ctrl[x].vif.rx_sop && env.ctrl[x].vif.rx_np_valid
          && env.ctrl[x].vif.rx_np_ready && hdr == owed_read_hdr[x])
        owed_take[x] = owed_cycle[x];

      // Beats of the answer at the transmit port
      if (owed_take[x] >= 0 && owed_last[x] < 0 && env.ctrl[x].vif.tx_cpl_valid
          && env.ctrl[x].vif.tx_cpl_ready) begin
        hdr = env.ctrl[x].vif.tx_hdr;
        if (env.ctrl[x].vif.tx_sop) begin
          in_answer = bn_scoreboard::cpl_key(hdr)
              == {hdr_req_id(owed_read_hdr[x]), 6'd0, hdr_req_tag(owed_read_hdr[x])};
          ends = bn_scoreboard::cpl_ends_read(hdr);
          if (in_answer) begin
            owed_answers[x]++;
            owed_answer_hdr[x] = hdr;
          end
        end
        if (in_answer && env.ctrl[x].vif.tx_eop) begin
          if (ends) owed_last[x] = owed_cycle[x];
          in_answer = 1'b0;
        end
      end
    end
  endtask

  task owed_start();
    owed_generation++;
    owed_armed = '{0, 0};
    owed_cycle = '{0, 0};
    fork
      owed_watch(0, owed_generation);
      owed_watch(1, owed_generation);
    join_none
  endtask

  function void owed_stop();
    owed_generation++;
    owed_armed = '{0, 0};
  endfunction

  // Follow a read of side x's hosts, and a write sent just before it when there is one
  function void owed_arm(int x, bn_tlp read, bn_tlp write);
    owed_armed[x] = 1'b1;
    owed_read_hdr[x] = read.hdr;
    owed_write_on[x] = write != null;
    owed_write_hdr[x] = write != null ? write.hdr : '0;
    owed_write_take[x] = -1;
    owed_take[x] = -1;
    owed_last[x] = -1;
    owed_first_high[x] = -1;
    owed_wake_at[x] = -1;
    owed_checked[x] = 0;
    owed_high[x] = 0;
    owed_answers[x] = 0;
    owed_answer_hdr[x] = '0;
  endfunction

  task owed_await(int x, int unsigned max_cycles);
    int unsigned waited;
    waited = 0;
    while (owed_last[x] < 0 && waited < max_cycles) begin
      cycles(1, x);
      waited++;
    end
    cycles(1, x);
  endtask

  // Check the answer and the permit over the whole time the read was owed
  function void owed_judge(int x, string what, logic [2:0] status);
    string name;
    string first;
    int span;
    name = owed_side(x);
    span = owed_last[x] - owed_take[x];
    env.check(owed_take[x] >= 0, $sformatf("%s taken at side %s", what, name));
    env.check(owed_last[x] >= 0 && cpl_status(owed_answer_hdr[x]) == status, $sformatf(
              "%s answered at side %s with status %0d in %0d completions, the last beat %0d cycles after the take (status %0d expected)",
              what, name, cpl_status(owed_answer_hdr[x]), owed_answers[x], span, status));
    first = "";
    if (owed_high[x] != 0) first = $sformatf(", first at take + %0d", owed_first_high[x]);
    env.check(owed_high[x] == 0 && owed_last[x] >= 0 && owed_checked[x] == span - 1, $sformatf(
              "side %s L1 permit low from take + 2 through the last beat of the answer to the %s (high in %0d of %0d cycles%s)",
              name, what, owed_high[x], owed_checked[x], first));
    owed_armed[x] = 1'b0;
  endfunction

  // The permit of an idle side rises again once the answer has left
  task owed_permit_returns(int x);
    int unsigned waited;
    await_permit(x, 4 * OWED_PERMIT_BOUND, waited);
    if (waited > owed_permit_latest) owed_permit_latest = waited;
    env.check(env.ctrl[x].vif.l1_permit && waited <= OWED_PERMIT_BOUND, $sformatf(
              "side %s L1 permit high again %0d cycles after the answer left (L1_HYST %0d)",
              owed_side(x), waited, env.model.side[x].l1_hyst));
  endtask

  function bn_tlp owed_reg_tlp(int x, logic [12:0] offset, int unsigned dwords);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b0, BAR0 + 64'(offset), 4 * dwords, env_t::SHARED_RID, env.take_tag(x),
                     BAR_0);
    return tlp;
  endfunction

  // Forwarded read of a random size and start that stays inside one 4 KB page
  function bn_tlp owed_forward_read(int x, bit bar4, int unsigned most);
    int unsigned sizes[9] = '{1, 4, 16, 64, 100, 256, 512, 1500, 4096};
    int unsigned size;
    int unsigned start;
    int unsigned page;
    do size = sizes[$urandom_range(8)]; while (size > most);
    start = $urandom_range(4096 - size);
    page = $urandom_range(3);
    if (bar4)
      return make_read(x, seg_address(x, $urandom_range(env.model.num_segs - 1),
                                      4096 * page + start), size, BAR_4);
    return make_read(x, BAR2 + off(4096 * (4 * $urandom_range(60) + page) + start), size, BAR_2);
  endfunction

  // Address of the first byte a read asks for, bits 6:0
  static function logic [6:0] owed_first_byte(bn_tlp request);
    logic [3:0] first_be;
    logic [6:0] lower;
    first_be = hdr_first_be(request.hdr);
    lower = request.addr() [6:0];
    if (first_be != 0)
      lower[1:0] = first_be[0] ? 2'd0 : first_be[1] ? 2'd1 : first_be[2] ? 2'd2 : 2'd3;
    return lower;
  endfunction

  // Completion without data that the far side's egress makes for a read of side x's hosts
  function void owed_expect_made(int x, bn_tlp request, logic [2:0] status);
    bn_pred pred;
    logic [31:0] no_data[$];
    pred = new();
    pred.ingress = x;
    pred.route = ROUTE_GEN_UR;
    pred.request = request;
    pred.out = env.model.completion_for(x, request, status, no_data);
    pred.out.hdr[70:64] = owed_first_byte(request);
    pred.hdr_mask = env_t::owed_mask();
    pred.hdr_mask[70:64] = '1;
    env.sb.add(pred);
  endfunction

  // Timeout report at side y, whose bridge tag is not known when the read never left
  function void owed_expect_timeout_report(int y, bn_tlp request);
    bn_pred pred;
    pred = new();
    pred.ingress = y;
    pred.err_valid = 1'b1;
    pred.err_kind = ERR_CPL_TIMEOUT;
    pred.request = new();
    pred.request.hdr = cpl_make(1'b0, CPL_CA, 16'h0, bn_ref_model::cpl_byte_count_for(request),
                                env.model.side[y].cfg.func_id, 10'd0, owed_first_byte(request),
                                10'd0, hdr_tc(request.hdr),
                                {hdr_ido(request.hdr), request.hdr[13:12]});
    pred.err_mask = '1;
    pred.err_mask[79:72] = '0;
    pred.err_mask[23] = 1'b0;
    pred.err_mask[19] = 1'b0;
    env.sb.add(pred);
  endfunction

  function void owed_set_bme(int y, bit enable);
    env.model.side[y].cfg.bus_master_en = enable;
    env.drive_cfg(y);
  endfunction

  task owed_release_credits(int y, int kind, int unsigned after);
    cycles(after, y);
    return_credits(y, kind);
    owed_credits_held = 1'b0;
  endtask

  // A read of side x's hosts queued behind a write that side y's controller does not take
  task owed_behind_write(int x, bit through_bar2);
    int y;
    bn_tlp write;
    bn_tlp read;
    string what;
    int unsigned waited;
    int unsigned high;
    int unsigned posted_out;
    int l1_at;
    y = 1 - x;
    what = through_bar2 ? string'("4-dword read through BAR2") : "read of PEER_SPAD[1]";

    // Give side y's scratchpad a value, set the hysteresis and let the traffic stop
    say($sformatf("side %s with L1_HYST 8, idle for 100 cycles", owed_side(x)));
    env.reg_write(y, REG_SPAD + 13'd4, 32'h0ced_0010 + 32'(x));
    env.reg_write(x, REG_L1_HYST, 32'd8);
    env.drain();
    cycles(100, x);
    await_permit(x, 200, waited);
    env.check(env.ctrl[x].vif.l1_permit, $sformatf("side %s permits L1 while idle", owed_side(x)));

    // Hold side y's posted ready and send the write
    say($sformatf("side %s holds its posted ready low, side %s writes 4 dwords through BAR2",
                  owed_side(y), owed_side(x)));
    env.ctrl[y].tx_ready_pct[CLS_P] = 0;
    posted_out = env.ctrl[y].tx_first[CLS_P];
    write = make_write(BAR2 + off(32'h7000 + 32'h100 * x), 16, BAR_2, 9100 + x);
    read = through_bar2 ? make_read(x, BAR2 + off(32'h7800 + 32'h100 * x), 16, BAR_2)
                        : owed_reg_tlp(x, REG_PEER_SPAD + 13'd4, 1);
    owed_arm(x, read, write);
    void'(env.send(x, write));
    waited = 0;
    while (owed_write_take[x] < 0 && waited < 200) begin
      cycles(1, x);
      waited++;
    end
    env.check(owed_write_take[x] >= 0, "write taken");

    // Send the read so that it is taken about 50 cycles after the write
    while (owed_cycle[x] < owed_write_take[x] + 48) cycles(1, x);
    say($sformatf("side %s sends the %s", owed_side(x), what));
    void'(env.send(x, read));
    while (owed_cycle[x] < owed_write_take[x] + 150) cycles(1, x);
    env.check(owed_take[x] >= 0, $sformatf("%s taken %0d cycles after the write", what,
                                           owed_take[x] - owed_write_take[x]));

    // Count the permit in cycles 150 to 350 after the write
    high = 0;
    for (int n = 0; n < 200; n++) begin
      cycles(1, x);
      if (env.ctrl[x].vif.l1_permit) high++;
    end
    env.check(high == 0, $sformatf(
              "side %s L1 permit low in cycles 150 to 350 after the write while the %s waits behind it (high in %0d of 200)",
              owed_side(x), what, high));
    env.check(env.ctrl[y].tx_first[CLS_P] == posted_out && owed_answers[x] == 0, $sformatf(
              "the write still waits at side %s and the %s is unanswered", owed_side(y), what));

    // Put side x's link in L1 and give side y's posted ready back
    say($sformatf("side %s link goes to L1, side %s posted ready returns", owed_side(x),
                  owed_side(y)));
    l1_at = owed_cycle[x];
    owed_wake_at[x] = -1;
    env.ctrl[x].link_timer = 0;
    env.ctrl[x].set_link(LINK_L1);
    env.ctrl[y].tx_ready_pct[CLS_P] = 100;
    waited = 0;
    while (owed_wake_at[x] < 0 && waited < 500) begin
      cycles(1, x);
      waited++;
    end
    env.check(owed_wake_at[x] >= 0 && owed_wake_at[x] - l1_at <= 16, $sformatf(
              "side %s wake rises within 16 cycles of its link going to L1 (%0d)", owed_side(x),
              owed_wake_at[x] - l1_at));

    // Return to L0 by hand when wake stayed low, so that the answer still drains
    if (owed_wake_at[x] < 0) env.ctrl[x].set_link(LINK_L0);
    owed_await(x, 4000);
    env.check(env.ctrl[x].link == LINK_L0, $sformatf("side %s link back in L0", owed_side(x)));
    owed_judge(x, what, CPL_SC);
    owed_permit_returns(x);
    env.drain(4000);
    env.check(env.sb.pending() == 0, $sformatf(
              "the write reached side %s and the answer to the %s matched the model", owed_side(y),
              what));
    env.reg_write(x, REG_L1_HYST, 32'd32);
    env.drain();
  endtask

  task test_owed_peer_read();
    setup();
    owed_start();
    owed_behind_write(0, 1'b0);
    owed_behind_write(1, 1'b0);
    owed_stop();
  endtask

  task test_owed_bar2_read();
    setup();
    owed_start();
    owed_behind_write(0, 1'b1);
    owed_behind_write(1, 1'b1);
    owed_stop();
  endtask

  // One read of side x's hosts of the given kind, with side y's transmit port throttled
  task owed_round(int x, int kind);
    int unsigned percents[4] = '{5, 20, 50, 80};
    int unsigned completion_percents[3] = '{100, 60, 25};
    int unsigned splits[4] = '{64, 128, 256, 512};
    logic [12:0] local_single[8] = '{REG_CTRL, REG_BAR2_LIMIT, REG_BAR_SIZE, REG_CPL_TIMEOUT,
                                     REG_L1_HYST, REG_DB_MASK, REG_VEC_MAP + 13'h24,
                                     REG_RID_TABLE + 13'h4};
    int y;
    bn_tlp read;
    bn_tlp write;
    bn_pred pred;
    logic [2:0] status;
    bit by_credits;
    bit lead;
    int unsigned ready_percent;
    int unsigned completion_percent;
    int unsigned hold_cycles;
    int credit_kind;
    int unsigned waited;
    int unsigned choice;
    string what;
    string throttle;
    y = 1 - x;

    // Draw the throttles and the far side's completer
    by_credits = $urandom_range(1);
    ready_percent = percents[$urandom_range(3)];
    completion_percent = completion_percents[$urandom_range(2)];
    hold_cycles = $urandom_range(400, 16);
    lead = kind inside {OWED_BAR2, OWED_BAR4, OWED_FLUSH, OWED_PEER, OWED_TIMEOUT}
        && $urandom_range(1);
    if (kind == OWED_TIMEOUT && !by_credits) lead = 1'b1;
    credit_kind = lead ? 0 : 2;
    env.completer_split[y] = splits[$urandom_range(3)];
    env.completer_latency[y] = real'($urandom_range(1500, 40));

    // Build the read and prepare the far side
    status = CPL_SC;
    write = lead ? make_write(BAR2 + off(32'hC_0000 + 64 * $urandom_range(63)), 16, BAR_2,
                              9200 + owed_kind_rounds[kind]) : null;
    case (kind)
      OWED_BAR2: read = owed_forward_read(x, 1'b0, 4096);
      OWED_BAR4: read = owed_forward_read(x, 1'b1, 4096);
      OWED_FLUSH: read = make_read(x, BAR2 + off(32'h8_0000 + 4 * $urandom_range(8191)), 0, BAR_2);
      OWED_PEER: begin
        choice = $urandom_range(3);
        case (choice)
          0: read = owed_reg_tlp(x, REG_PEER_SPAD + 13'(4 * $urandom_range(7)), 1);
          1: read = owed_reg_tlp(x, REG_PEER_SPAD + 13'(8 * $urandom_range(3)), 2);
          2: read = owed_reg_tlp(x, REG_PEER_DB_SET, 1);
          default: read = owed_reg_tlp(x, REG_PEER_MSG + 13'(4 * $urandom_range(3)), 1);
        endcase
      end
      OWED_BME, OWED_BME_HELD: begin
        status = CPL_UR;
        read = owed_forward_read(x, $urandom_range(1), 4096);
      end
      OWED_TIMEOUT: begin
        status = CPL_CA;
        read = owed_forward_read(x, $urandom_range(1), 512);
      end
      OWED_LOCAL: begin
        choice = $urandom_range(5);
        case (choice)
          0: read = owed_reg_tlp(x, REG_ID, 2);
          1: read = owed_reg_tlp(x, REG_BAR2_XLAT_LO, 2);
          2: read = owed_reg_tlp(x, REG_SPAD + 13'(8 * $urandom_range(3)), 2);
          3:
          read = owed_reg_tlp(x, REG_SEG_TABLE + 13'(8 * $urandom_range(env.model.num_segs - 1)),
                              2);
          4: read = owed_reg_tlp(x, REG_SPAD + 13'(4 * $urandom_range(7)), 1);
          default: read = owed_reg_tlp(x, local_single[$urandom_range(7)], 1);
        endcase
      end
      default: begin
        status = CPL_UR;
        choice = $urandom_range(3);
        case (choice)
          0: read = owed_reg_tlp(x, REG_SPAD, 3);
          1: read = owed_reg_tlp(x, REG_SPAD + 13'h4, 2);
          2: begin
            read = make_read(x, BAR2 + off(32'h9000), 64, BAR_2);
            read.bar = BAR_5;
          end
          default: begin
            read = make_read(x, BAR4 + off(32'h9000), 16, BAR_4);
            read.bar = BAR_1;
          end
        endcase
      end
    endcase
    what = $sformatf("%s from side %s, Length %0d", owed_kind_name(kind), owed_side(x),
                     read.len_dw());
    if (kind == OWED_BME) begin
      owed_set_bme(y, 1'b0);
      cycles(20, y);
    end
    if (kind == OWED_TIMEOUT) begin
      env.reg_write(y, REG_CPL_TIMEOUT, 1);
      env.completer_on[y] = 1'b0;
      env.drain(4000);
    end

    // Throttle side y's transmit port, and side x's completion ready
    if (kind == OWED_BME_HELD) begin
      throttle = by_credits ? string'("non-posted header credits held")
                            : "non-posted ready held low";
      if (by_credits) hold_credits(y, 2, 0);
      else env.ctrl[y].tx_ready_pct[CLS_NP] = 0;
    end else if (by_credits) begin
      throttle = $sformatf("%s header credits held for %0d cycles",
                           lead ? string'("posted") : "non-posted", hold_cycles);
      hold_credits(y, credit_kind, 0);
      owed_credits_held = 1'b1;
      fork
        owed_release_credits(y, credit_kind, hold_cycles);
      join_none
    end else if (kind == OWED_TIMEOUT) begin
      // Keep the NP ready high. With a tick of one cycle a read presented at the port can time
      // out within 16 cycles, and the controller model takes that cancel for a withdrawal.
      throttle = $sformatf("posted ready %0d %%", ready_percent);
      env.ctrl[y].tx_ready_pct[CLS_P] = ready_percent;
    end else begin
      throttle = $sformatf("transmit readies %0d %%", ready_percent);
      env.ctrl[y].tx_ready_pct = '{ready_percent, ready_percent, ready_percent};
    end
    env.ctrl[x].tx_ready_pct[CLS_CPL] = completion_percent;
    say($sformatf("%s%s, side %s %s, side %s completion ready %0d %%, completions split at %0d",
                  what, lead ? string'(", behind a write") : "", owed_side(y), throttle,
                  owed_side(x), completion_percent, env.completer_split[y]));

    // Predict and send
    owed_arm(x, read, write);
    if (lead) void'(env.send(x, write));
    case (kind)
      OWED_BME, OWED_BME_HELD: begin
        pred = env.predict(x, read);
        env.check(pred.route == ROUTE_FWD, "read is forwarded at ingress");
        owed_expect_made(x, read, CPL_UR);
        env.ctrl[x].send(read);
      end
      OWED_TIMEOUT: begin
        pred = env.predict(x, read);
        env.check(pred.route == ROUTE_FWD, "read is forwarded at ingress");

        // The read may time out before it leaves, and a read that leaves is never answered
        pred.optional = 1'b1;
        pred.orphan = 1'b1;
        env.sb.add(pred);
        owed_expect_made(x, read, CPL_CA);
        owed_expect_timeout_report(y, read);
        env.ctrl[x].send(read);
      end
      default: begin
        pred = env.send(x, read);
        env.check((kind == OWED_INGRESS_UR) == (pred.route == ROUTE_GEN_UR), $sformatf(
                  "model routes the %s as %0d", what, pred.route));
      end
    endcase

    // Clear side y's enable while the read waits at its port
    if (kind == OWED_BME_HELD) begin
      waited = 0;
      while (owed_take[x] < 0 && waited < 500) begin
        cycles(1, x);
        waited++;
      end
      cycles($urandom_range(300, 60), y);
      env.check(owed_answers[x] == 0, "read still waits when the enable falls");
      owed_set_bme(y, 1'b0);
    end

    // Follow the read to the end of its answer
    owed_await(x, 20000);
    owed_judge(x, what, status);
    owed_kind_rounds[kind]++;
    owed_kind_cycles[kind] += owed_checked[x];
    if (owed_checked[x] > owed_kind_longest[kind]) owed_kind_longest[kind] = owed_checked[x];
    owed_permit_returns(x);

    // Give back the throttles, the enable, the completer and the timeout
    env.ctrl[y].tx_ready_pct = '{100, 100, 100};
    env.ctrl[x].tx_ready_pct[CLS_CPL] = 100;
    if (kind == OWED_BME_HELD && by_credits) return_credits(y, 2);
    while (owed_credits_held) cycles(1, y);
    if (kind == OWED_BME || kind == OWED_BME_HELD) begin
      cycles(20, y);
      owed_set_bme(y, 1'b1);
      cycles(20, y);
    end
    if (kind == OWED_TIMEOUT) begin
      cycles(50, y);
      env.sb.forget_optional();
      env.held_reads[y].delete();
      env.completer_on[y] = 1'b1;
      env.reg_write(y, REG_CPL_TIMEOUT, 32'(CPL_TIMEOUT_RESET_DEFAULT));
    end
    env.drain(8000);
    env.check(env.sb.pending() == 0, $sformatf("round of the %s left nothing unmatched", what));
  endtask

  // Reads of every kind, one at a time, with L1_HYST 0 on both sides
  task test_owed_hyst0();
    int unsigned rounds;
    setup();
    if (!$value$plusargs("OWED_ROUNDS=%d", rounds)) rounds = 6;
    for (int s = 0; s < 2; s++) begin
      env.reg_write(s, REG_L1_HYST, 0);
      for (int i = 0; i < NUM_SPADS; i++) env.reg_write(s, REG_SPAD + 13'(4 * i), $urandom());
    end
    env.drain();
    owed_kind_rounds = '{default: 0};
    owed_kind_cycles = '{default: 0};
    owed_kind_longest = '{default: 0};
    owed_permit_latest = 0;
    owed_start();
    for (int r = 0; r < rounds; r++) begin
      say($sformatf("pass %0d of %0d over %0d kinds of read from both sides", r + 1, rounds,
                    OWED_KINDS));
      for (int kind = 0; kind < OWED_KINDS; kind++) begin
        owed_round(0, kind);
        owed_round(1, kind);
      end
    end
    owed_stop();
    for (int kind = 0; kind < OWED_KINDS; kind++)
      say($sformatf("%0d rounds of %s, permit checked in %0d cycles, longest wait %0d",
                    owed_kind_rounds[kind], owed_kind_name(kind), owed_kind_cycles[kind],
                    owed_kind_longest[kind]));
    say($sformatf("permit high again at most %0d cycles after an answer left", owed_permit_latest));
    for (int s = 0; s < 2; s++) env.reg_write(s, REG_L1_HYST, 32'd32);
    env.drain();
    env.check(env.sb.pending() == 0, "every read of every kind matched the model");
  endtask

  // A peer register read among peer writes, all behind a write held at the far port
  // bn_tx hands the writes to the register file ahead of the read, so the read waits in the far
  // transmit unit after the crossing has freed its slot.
  task test_owed_peer_writes();
    bn_tlp write;
    bn_tlp read;
    setup();
    env.reg_write(0, REG_L1_HYST, 0);
    env.drain();
    owed_start();
    cycles(100, 0);
    for (int round = 0; round < 4; round++) begin
      say($sformatf("round %0d, the read %s the first peer writes", round,
                    round[0] ? string'("ahead of") : string'("behind")));
      env.ctrl[1].tx_ready_pct[CLS_P] = 0;
      write = make_write(BAR2 + off(32'h7000), 16, BAR_2, 9100 + round);
      read = owed_reg_tlp(0, REG_PEER_SPAD + 13'd4, 1);
      owed_arm(0, read, write);
      void'(env.send(0, write));
      if (round[0]) void'(env.send(0, read));
      for (int k = 0; k < 3; k++) env.reg_write(0, REG_PEER_SPAD + 13'(4 * (k + 2)), 32'(k));
      if (!round[0]) void'(env.send(0, read));
      for (int k = 0; k < 3; k++) env.reg_write(0, REG_PEER_SPAD + 13'(4 * (k + 2)), 32'(k + 100));
      cycles(300, 0);
      env.ctrl[1].tx_ready_pct[CLS_P] = 100;
      owed_await(0, 4000);
      owed_judge(0, $sformatf("round %0d", round), CPL_SC);
      env.drain(4000);
      cycles(50, 0);
    end
    owed_stop();
    env.check(env.sb.pending() == 0, "every read and write matched the model");
  endtask

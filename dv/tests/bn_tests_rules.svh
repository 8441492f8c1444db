// Top-level tests: classification, registers and port rules
// Included in the body of class bn_tests.

  localparam int unsigned RULES_LANES = DATA_W / 32;
  localparam int unsigned RULES_COUNTERS = 6;
  localparam logic [4:0] RULES_TYPE_UNDEFINED = 5'b00011;
  localparam logic [4:0] RULES_TYPE_MSG_LOCAL = 5'b10100;

  // Port rule monitors, counted per side while a rules test runs
  int unsigned rules_generation = 0;
  int unsigned rules_rx_broken[2];
  int unsigned rules_rx_inside[2];
  int unsigned rules_rx_idle_inside[2];
  int unsigned rules_rx_multi[2];
  int unsigned rules_rx_refused[2];
  int unsigned rules_tx_short[2];
  int unsigned rules_tx_full[2];
  int unsigned rules_tx_nodata[2];
  int unsigned rules_tx_nodata_bad[2];
  int unsigned rules_tx_multi[2];
  int unsigned rules_tx_changed[2];
  int unsigned rules_tx_held_first[2];
  int unsigned rules_tx_held_later[2];

  // Check that a channel's ready stays high from the first to the last beat of a TLP
  task rules_watch_rx(int s, int unsigned generation);
    bit in_tlp[3];
    logic [2:0] valids;
    logic [2:0] readies;
    in_tlp = '{0, 0, 0};
    while (generation == rules_generation) begin
      @(posedge env.ctrl[s].vif.clk);
      if (env.ctrl[s].vif.rst) begin
        in_tlp = '{0, 0, 0};
        continue;
      end
      valids = {env.ctrl[s].vif.rx_cpl_valid, env.ctrl[s].vif.rx_np_valid, env.ctrl[s].vif.rx_p_valid};
      readies = {env.ctrl[s].vif.rx_cpl_ready, env.ctrl[s].vif.rx_np_ready, env.ctrl[s].vif.rx_p_ready};
      for (int c = 0; c < 3; c++) begin
        if (in_tlp[c]) begin
          rules_rx_inside[s]++;
          if (!valids[c]) rules_rx_idle_inside[s]++;
          if (!readies[c]) begin
            rules_rx_broken[s]++;
            if (rules_rx_broken[s] <= 4)
              say($sformatf("side %0d receive ready of channel %0d low inside a TLP", s, c));
          end
        end else if (valids[c] && env.ctrl[s].vif.rx_sop && !readies[c]) begin
          rules_rx_refused[s]++;
        end
        if (valids[c] && readies[c]) begin
          if (env.ctrl[s].vif.rx_sop && !env.ctrl[s].vif.rx_eop) begin
            in_tlp[c] = 1'b1;
            rules_rx_multi[s]++;
          end else if (env.ctrl[s].vif.rx_eop) begin
            in_tlp[c] = 1'b0;
          end
        end
      end
    end
  endtask

  // Check the beat rules of the transmit port: full beats but the last, one beat without
  // payload, and a presented beat unchanged until it is taken
  task rules_watch_tx(int s, int unsigned generation);
    logic [2:0] valids;
    logic [2:0] readies;
    logic [2:0] prev_valids;
    logic [HDR_W-1:0] hdr;
    logic [HDR_W-1:0] prev_hdr;
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] prev_data;
    bit sop;
    bit eop;
    bit prev_sop;
    bit prev_eop;
    int unsigned count;
    int unsigned prev_count;
    int unsigned first_wait;
    bit waiting;
    bit same;
    waiting = 1'b0;
    first_wait = 0;
    prev_valids = '0;
    prev_hdr = '0;
    prev_data = '0;
    prev_sop = 1'b0;
    prev_eop = 1'b0;
    prev_count = 0;
    while (generation == rules_generation) begin
      @(posedge env.ctrl[s].vif.clk);
      if (env.ctrl[s].vif.rst || env.ctrl[s].vif.link_state != LINK_L0) begin
        waiting = 1'b0;
        first_wait = 0;
        continue;
      end
      valids = {env.ctrl[s].vif.tx_cpl_valid, env.ctrl[s].vif.tx_np_valid, env.ctrl[s].vif.tx_p_valid};
      readies = {env.ctrl[s].vif.tx_cpl_ready, env.ctrl[s].vif.tx_np_ready, env.ctrl[s].vif.tx_p_ready};
      sop = env.ctrl[s].vif.tx_sop;
      eop = env.ctrl[s].vif.tx_eop;
      hdr = env.ctrl[s].vif.tx_hdr;
      data = env.ctrl[s].vif.tx_data;
      count = int'(env.ctrl[s].vif.tx_dw_count);

      // Compare with the beat that waited in the cycle before
      same = 1'b0;
      if (waiting) begin
        same = valids == prev_valids && sop == prev_sop && eop == prev_eop && count == prev_count
            && (!sop || hdr == prev_hdr);
        for (int j = 0; j < prev_count && j < RULES_LANES; j++)
        if (data[32*j+:32] != prev_data[32*j+:32]) same = 1'b0;
        if (same && prev_sop) rules_tx_held_first[s]++;
        else if (same) rules_tx_held_later[s]++;
        else if (!prev_sop || first_wait < 16) begin
          rules_tx_changed[s]++;
          if (rules_tx_changed[s] <= 4)
            say($sformatf(
                "side %0d transmit beat changed before it was taken: valids %b to %b, sop %0b, eop %0b, %0d to %0d dwords, header %032x",
                s, prev_valids, valids, prev_sop, prev_eop, prev_count, count, prev_hdr));
        end
      end
      first_wait = (valids != 0 && sop) ? (same ? first_wait + 1 : 1) : 0;

      // Check the shape of every beat taken
      if ((valids & readies) != 0) begin
        if (!eop) begin
          rules_tx_full[s]++;
          if (count != RULES_LANES) begin
            rules_tx_short[s]++;
            if (rules_tx_short[s] <= 4)
              say($sformatf("side %0d beat before the last carries %0d dwords", s, count));
          end
        end
        if (sop && !eop) rules_tx_multi[s]++;
        if (sop && !hdr_has_data(hdr)) begin
          rules_tx_nodata[s]++;
          if (!eop || count != 0) begin
            rules_tx_nodata_bad[s]++;
            if (rules_tx_nodata_bad[s] <= 4)
              say($sformatf("side %0d TLP without payload: eop %0b, %0d dwords, header %032x", s,
                            eop, count, hdr));
          end
        end
      end

      // Keep this beat for the next cycle
      waiting = valids != 0 && (valids & readies) == 0;
      prev_valids = valids;
      prev_sop = sop;
      prev_eop = eop;
      prev_hdr = hdr;
      prev_data = data;
      prev_count = count;
    end
  endtask

  // Start the port monitors of both sides afresh
  task rules_watch_begin();
    int unsigned generation;
    rules_generation++;
    generation = rules_generation;
    for (int s = 0; s < 2; s++) begin
      rules_rx_broken[s] = 0;
      rules_rx_inside[s] = 0;
      rules_rx_idle_inside[s] = 0;
      rules_rx_multi[s] = 0;
      rules_rx_refused[s] = 0;
      rules_tx_short[s] = 0;
      rules_tx_full[s] = 0;
      rules_tx_nodata[s] = 0;
      rules_tx_nodata_bad[s] = 0;
      rules_tx_multi[s] = 0;
      rules_tx_changed[s] = 0;
      rules_tx_held_first[s] = 0;
      rules_tx_held_later[s] = 0;
      fork
        automatic int side = s;
        rules_watch_rx(side, generation);
        rules_watch_tx(side, generation);
      join_none
    end
    cycles(1);
  endtask

  // Stop the monitors and check what they saw
  function void rules_watch_end();
    rules_generation++;
    for (int s = 0; s < 2; s++) begin
      say($sformatf(
          "side %0d receive: %0d multi-beat TLPs, %0d cycles inside them (%0d with valid low), %0d first beats refused",
          s, rules_rx_multi[s], rules_rx_inside[s], rules_rx_idle_inside[s], rules_rx_refused[s]));
      say($sformatf(
          "side %0d transmit: %0d multi-beat TLPs, %0d beats before a last beat, %0d TLPs without payload, %0d first and %0d later beats held",
          s, rules_tx_multi[s], rules_tx_full[s], rules_tx_nodata[s], rules_tx_held_first[s],
          rules_tx_held_later[s]));
      env.check(rules_rx_broken[s] == 0, $sformatf(
                "side %0d kept each receive ready high from the first to the last beat (%0d cycles low)",
                s, rules_rx_broken[s]));
      env.check(rules_tx_short[s] == 0 && rules_tx_nodata_bad[s] == 0, $sformatf(
                "side %0d sent full beats before each last beat and one empty beat per TLP without payload (%0d short, %0d bad)",
                s, rules_tx_short[s], rules_tx_nodata_bad[s]));
      env.check(rules_tx_changed[s] == 0, $sformatf(
                "side %0d kept each presented transmit beat unchanged until it was taken (%0d changed)",
                s, rules_tx_changed[s]));
    end
  endfunction

  // Receive a TLP on a channel of the test's choice
  static function bn_tlp rules_on(bn_tlp tlp, bn_class_e channel);
    tlp.channel = int'(channel);
    return tlp;
  endfunction

  // Hand a TLP to side s's controller and expect it dropped with one report
  function bn_pred rules_drop(int s, bn_tlp tlp, bn_err_e kind);
    bn_pred pred;
    pred = new();
    pred.ingress = s;
    pred.route = ROUTE_DROP;
    pred.err_valid = 1'b1;
    pred.err_kind = kind;
    pred.request = tlp;
    env.sb.add(pred);
    env.ctrl[s].send(tlp);
    return pred;
  endfunction

  // Completion with the fields of another, with or without data
  static function bn_tlp rules_cpl_from(bn_tlp base, bit with_data, logic [2:0] status);
    bn_tlp tlp;
    tlp = new();
    tlp.hdr = cpl_make(
        with_data,
        status,
        cpl_completer_id(
            base.hdr
        ),
        cpl_byte_count(
            base.hdr
        ),
        cpl_req_id(
            base.hdr
        ),
        cpl_tag(
            base.hdr
        ),
        cpl_lower_addr(
            base.hdr
        ),
        with_data ? hdr_len_dw(
            base.hdr
        ) : 10'd0,
        hdr_tc(
            base.hdr
        ),
        {
          hdr_ido(base.hdr), base.hdr[13:12]
        }
    );
    if (with_data) tlp.payload = base.payload;
    return tlp;
  endfunction

  // Completion at side x for a bridge tag, 4 dwords or none, optionally with a 4DW header
  function bn_tlp rules_cpl(int x, bit with_data, logic [2:0] status, logic [9:0] tag,
                            bit four_dw);
    bn_tlp tlp;
    tlp = new();
    tlp.hdr = cpl_make(with_data, status, env.completer_id[x], 12'd16,
                       env.model.side[x].cfg.func_id, tag, 7'h10, with_data ? 10'd4 : 10'd0, 3'd0,
                       3'd0);
    if (with_data) tlp.fill(tlp.serial);
    if (four_dw) rules_make_4dw(tlp);
    return tlp;
  endfunction

  static function void rules_make_4dw(bn_tlp tlp);
    tlp.hdr[29] = 1'b1;
    tlp.hdr[127:96] = 32'h0bad_4d4d;
  endfunction

  // Vendor message routed locally, a posted type
  function bn_tlp rules_message(int s);
    bn_tlp tlp;
    tlp = make_other(s, FMT_4DW_ND, RULES_TYPE_MSG_LOCAL, 0, 4'h0, 4'h0, 32'h0, BAR_NONE);
    tlp.hdr[39:32] = 8'h7f;
    return tlp;
  endfunction

  // Clear every counter and ERR_STATUS of side s
  function void rules_clear(int s);
    for (int i = 0; i < RULES_COUNTERS; i++) env.reg_write(s, REG_CNT_UR + 13'(4 * i), 0);
    env.reg_write(s, REG_ERR_STATUS, 32'h1);
  endfunction

  // Expect the counters of side s in register order, and ERR_STATUS
  function void rules_expect_counts(int s, int unsigned counts[RULES_COUNTERS],
                                    logic [31:0] err_status = 0);
    for (int i = 0; i < RULES_COUNTERS; i++)
    void'(env.reg_read_expect(s, REG_CNT_UR + 13'(4 * i), counts[i]));
    void'(env.reg_read_expect(s, REG_ERR_STATUS, err_status));
  endfunction

  // Wait until side x's completer holds count reads
  task rules_await_held(int x, int unsigned count);
    int unsigned waited;
    waited = 0;
    while (env.held_reads[x].size() < count && waited < 4000) begin
      cycles(1, x);
      waited++;
    end
    env.check(env.held_reads[x].size() == count, $sformatf(
              "%0d reads held at side %0d's completer (%0d)", count, x, env.held_reads[x].size()));
  endtask

  // Known types on other channels, other types on the Cpl channel and completions with a
  // 4DW header are dropped at both sides, each with ERR_MALFORMED and a count, and nothing
  // else happens
  task test_malformed_kinds();
    bn_tlp bad[$];
    bn_tlp tlp;
    bn_tlp request;
    bn_tlp parts[$];
    int unsigned counts[RULES_COUNTERS];
    int unsigned zero[RULES_COUNTERS];
    int unsigned out_before[2][3];
    int unsigned moved;
    int unsigned vectors;
    int unsigned wrong;
    int y;
    setup(1'b1);
    rules_watch_begin();
    zero = '{default: 0};
    for (int x = 0; x < 2; x++) begin
      y = 1 - x;
      rules_clear(x);
      rules_clear(y);
      env.reg_write(x, REG_SPAD + 13'd4, 32'h5150_0000 + 32'(x));
      env.drain();
      gap_watch_start();
      for (int s = 0; s < 2; s++) for (int c = 0; c < 3; c++) out_before[s][c] = env.ctrl[s].tx_first[c];
      vectors = env.vector_count(x, VEC_ERR);
      bad.delete();

      // Send memory and register requests on a channel other than their own
      say($sformatf("side %0d: writes and reads on the wrong channel, one write of 8 beats", x));
      bad.push_back(rules_on(make_write(BAR2 + off(32'h3000), 64, BAR_2, 700 + x), CLS_NP));
      bad.push_back(rules_on(make_write(BAR2 + off(32'h3200), 512, BAR_2, 710 + x), CLS_NP));
      bad.push_back(rules_on(make_write(seg_address(x, 1, 32'h400), 128, BAR_4, 720 + x), CLS_CPL));
      bad.push_back(rules_on(make_read(x, BAR2 + off(32'h3600), 64, BAR_2), CLS_P));
      bad.push_back(rules_on(make_read(x, seg_address(x, 2, 32'h800), 256, BAR_4), CLS_CPL));
      tlp = new();
      tlp.make_request(1'b1, BAR0 + off(int'(REG_SPAD) + 4), 4, env_t::SHARED_RID, 10'd0, BAR_0);
      tlp.fill(730 + x);
      bad.push_back(rules_on(tlp, CLS_NP));
      bad.push_back(rules_on(make_read(x, BAR0 + off(int'(REG_SPAD) + 4), 4, BAR_0), CLS_CPL));

      // Send other request types on a channel other than their own
      say($sformatf("side %0d: configuration, IO, message and AtomicOp requests on the wrong channel",
                    x));
      bad.push_back(rules_on(make_other(x, FMT_3DW_ND, TYPE_CFG0, 1, 4'h1, 4'h0, 32'h0200_0010,
                                        BAR_NONE), CLS_P));
      bad.push_back(rules_on(make_other(x, FMT_3DW_D, TYPE_IO, 1, 4'h1, 4'h0, 32'h0000_1004,
                                        BAR_NONE), CLS_CPL));
      bad.push_back(rules_on(rules_message(x), CLS_NP));
      bad.push_back(rules_on(make_other(x, FMT_3DW_D, TYPE_FETCH_ADD, 1, 4'h0, 4'h0,
                                        32'(BAR2) + 32'h3900, BAR_2), CLS_CPL));

      // Send a type the bridge does not know on the Cpl channel
      say($sformatf("side %0d: an undefined type on the Cpl channel", x));
      bad.push_back(rules_on(make_other(x, FMT_3DW_ND, RULES_TYPE_UNDEFINED, 1, 4'hf, 4'h0,
                                        32'(BAR2) + 32'h3a00, BAR_2), CLS_CPL));

      // Send completions on P and NP, and completions with a 4DW header
      say($sformatf("side %0d: completions on P and NP, and with a 4DW header", x));
      bad.push_back(rules_on(rules_cpl(x, 1'b1, CPL_SC, 10'h03a, 1'b0), CLS_P));
      bad.push_back(rules_on(rules_cpl(x, 1'b0, CPL_UR, 10'h03b, 1'b0), CLS_NP));
      bad.push_back(rules_cpl(x, 1'b1, CPL_SC, 10'h03c, 1'b1));
      bad.push_back(rules_cpl(x, 1'b0, CPL_CA, 10'h03d, 1'b1));
      foreach (bad[i]) void'(rules_drop(x, bad[i], ERR_MALFORMED));
      gap_settle(x);
      cycles(50, x);

      // Check that nothing left either side and that each TLP was reported once
      moved = 0;
      for (int s = 0; s < 2; s++) for (int c = 0; c < 3; c++) moved += env.ctrl[s].tx_first[c] - out_before[s][c];
      env.check(moved == 0, $sformatf("no TLP left either side for the %0d malformed TLPs (%0d did)",
                                      bad.size(), moved));
      wrong = 0;
      foreach (gap_reports[x][i]) begin
        if (gap_reports[x][i].kind != ERR_MALFORMED) wrong++;
      end
      env.check(gap_reports[x].size() == bad.size() && wrong == 0, $sformatf(
                "side %0d reported %0d ERR_MALFORMED (%0d reports, %0d of another type)", x,
                bad.size(), gap_reports[x].size(), wrong));
      env.check(gap_reports[y].size() == 0, $sformatf("side %0d reported nothing (%0d)", y,
                                                      gap_reports[y].size()));
      env.check(env.vector_count(x, VEC_ERR) > vectors, $sformatf(
                "side %0d requested the error vector", x));

      // Read the counters, ERR_STATUS and the scratchpad that the wrong-channel write named
      counts = '{default: 0};
      counts[1] = bad.size();
      rules_expect_counts(x, counts);
      rules_expect_counts(y, zero);
      void'(env.reg_read(x, REG_SPAD + 13'd4));
      env.drain();

      // Send a 4DW copy of a held read's completion, then the proper one
      say($sformatf("side %0d: a 4DW copy of the completion of a held read, then the proper one",
                    x));
      env.completer_on[x] = 1'b0;
      env.completer_split[x] = 4096;
      void'(env.read(y, BAR2 + off(32'h3c00), 128, BAR_2));
      rules_await_held(x, 1);
      if (env.held_reads[x].size() > 0) begin
        request = env.held_reads[x].pop_front();
        parts.delete();
        env.completion_parts(x, request, parts);
        tlp = parts[0].copy();
        rules_make_4dw(tlp);
        void'(rules_drop(x, tlp, ERR_MALFORMED));
        cycles(100, x);
        void'(env.send(x, parts[0]));
        env.model.read_by_tag[x].delete(int'(hdr_req_tag(request.hdr)));
      end
      env.completer_on[x] = 1'b1;
      env.completer_split[x] = 64;
      env.drain();
      counts[1] = bad.size() + 1;
      rules_expect_counts(x, counts);

      // Send traffic both ways, which still flows
      void'(env.write(x, BAR2 + off(32'h3e00), 512, BAR_2, 740 + x));
      void'(env.read(x, BAR2 + off(32'h3f00), 128, BAR_2));
      void'(env.write(y, seg_address(y, 1, 32'h600), 256, BAR_4, 750 + x));
      env.drain();
      gap_watch_stop();
    end
    rules_watch_end();
    env.check(env.sb.pending() == 0, "every malformed TLP was dropped and reported as received");
  endtask

  // Locked completions are dropped as unexpected without ending their tag, and poisoned
  // completions are forwarded with EP kept on data and cleared without it, both ways
  task test_cpl_lock_poison();
    bn_tlp locked[$];
    bn_tlp parts[$];
    bn_tlp tlp;
    bn_tlp held[$];
    int unsigned counts[RULES_COUNTERS];
    int unsigned zero[RULES_COUNTERS];
    int unsigned first;
    logic [HDR_W-1:0] hdr;
    int y;
    setup(1'b1);
    rules_watch_begin();
    zero = '{default: 0};
    for (int x = 0; x < 2; x++) begin
      y = 1 - x;
      rules_clear(x);
      rules_clear(y);
      env.drain();
      gap_watch_start();

      // Hold three reads of side y at side x's completer, each answered by one completion
      say($sformatf("three 128-byte reads from side %0d held at side %0d's completer", y, x));
      env.completer_on[x] = 1'b0;
      env.completer_split[x] = 4096;
      for (int k = 0; k < 3; k++) void'(env.read(y, BAR2 + off(32'h5000 + 32'h200 * k), 128, BAR_2));
      rules_await_held(x, 3);
      if (env.held_reads[x].size() < 3) continue;
      held = env.held_reads[x];
      env.held_reads[x].delete();
      first = gap_first[y][2].size();

      // Send a CplDLk and a CplLk with the first read's tag
      say($sformatf("side %0d receives a CplDLk and a UR CplLk with the first read's tag", x));
      parts.delete();
      env.completion_parts(x, held[0], parts);
      locked.delete();
      tlp = parts[0].copy();
      tlp.hdr[28:24] = TYPE_CPL_LK;
      locked.push_back(tlp);
      tlp = rules_cpl_from(parts[0], 1'b0, CPL_UR);
      tlp.hdr[28:24] = TYPE_CPL_LK;
      locked.push_back(tlp);
      foreach (locked[i]) void'(rules_drop(x, locked[i], ERR_UNEXP_CPL));

      // Send a CplDLk with a 4DW header, which fails row 1 first, then the proper completion
      say("and a CplDLk with a 4DW header and the same tag");
      tlp = locked[0].copy();
      rules_make_4dw(tlp);
      locked.push_back(tlp);
      void'(rules_drop(x, tlp, ERR_MALFORMED));
      cycles(100, x);
      say("then the first read's proper completion");
      void'(env.send(x, parts[0]));

      // Answer the second read with a poisoned CplD and the third with a poisoned UR Cpl
      say("a poisoned CplD answers the second read and a poisoned UR Cpl the third");
      parts.delete();
      env.completion_parts(x, held[1], parts);
      parts[0].set_ep(1'b1);
      void'(env.send(x, parts[0]));
      parts.delete();
      env.completion_parts(x, held[2], parts);
      tlp = rules_cpl_from(parts[0], 1'b0, CPL_UR);
      tlp.set_ep(1'b1);
      void'(env.send(x, tlp));
      foreach (held[i]) env.model.read_by_tag[x].delete(int'(hdr_req_tag(held[i].hdr)));
      env.completer_on[x] = 1'b1;
      env.completer_split[x] = 64;
      env.drain();

      // Check the three completions at side y and their EP bits
      env.check(gap_first[y][2].size() - first == 3, $sformatf(
                "3 completions reached side %0d (%0d)", y, gap_first[y][2].size() - first));
      if (gap_first[y][2].size() - first == 3) begin
        hdr = gap_first[y][2][first].hdr;
        env.check(hdr_type(hdr) == TYPE_CPL && hdr_has_data(hdr) && cpl_status(hdr) == CPL_SC
                  && !hdr_ep(hdr), $sformatf("the first read got its CplD after the locked ones (%032x)",
                                             hdr));
        hdr = gap_first[y][2][first+1].hdr;
        env.check(hdr_type(hdr) == TYPE_CPL && hdr_has_data(hdr) && hdr_ep(hdr), $sformatf(
                  "the poisoned CplD left with EP set (%032x)", hdr));
        hdr = gap_first[y][2][first+2].hdr;
        env.check(hdr_type(hdr) == TYPE_CPL && !hdr_has_data(hdr) && cpl_status(hdr) == CPL_UR
                  && !hdr_ep(hdr), $sformatf("the poisoned UR Cpl left with EP clear (%032x)", hdr));
      end
      env.check(gap_reports[x].size() == 3 && gap_reports[y].size() == 0, $sformatf(
                "three reports at side %0d and none at side %0d (%0d, %0d)", x, y,
                gap_reports[x].size(), gap_reports[y].size()));
      for (int i = 0; i < gap_reports[x].size() && i < 3; i++)
      env.check(gap_reports[x][i].kind == (i < 2 ? ERR_UNEXP_CPL : ERR_MALFORMED)
                && gap_reports[x][i].hdr == locked[i].hdr, $sformatf(
                "report %0d is %s with the locked completion as received (type %0d, %032x)", i,
                i < 2 ? "ERR_UNEXP_CPL" : "ERR_MALFORMED", gap_reports[x][i].kind,
                gap_reports[x][i].hdr));

      // Read the counters, of which only CNT_UNEXP_CPL and CNT_MALFORMED count
      counts = '{default: 0};
      counts[1] = 1;
      counts[4] = 2;
      rules_expect_counts(x, counts);
      rules_expect_counts(y, zero);
      env.drain();
      gap_watch_stop();
    end
    rules_watch_end();
    env.check(env.sb.pending() == 0, "every locked and poisoned completion matched the model");
  endtask

  // A requester in three entries of the table, whose lowest matching entry decides. The hit
  // index is not visible at the ports, so the test checks what it orders: an IDO read of every
  // other requester of the table passes the requester's held writes, and the requester's own
  // IDO read waits for them.
  task test_rid_lowest();
    int unsigned entries[3] = '{3, 5, 6};
    logic [15:0] requester;
    int unsigned posted_out;
    int unsigned reads_out;
    int unsigned probes;
    int unsigned passed;
    int unsigned writes_first;
    int unsigned reads_first;
    bit shared;
    int y;
    setup(1'b1);
    rules_watch_begin();
    for (int x = 0; x < 2; x++) begin
      y = 1 - x;
      requester = 16'h0c50 + 16'(x);
      say($sformatf("side %0d: requester %04x valid in entries 3, 5 and 6, every other entry another requester",
                    x, requester));
      foreach (entries[i]) env.reg_write(x, REG_RID_TABLE + 13'(4 * entries[i]), {16'h8000, requester});
      env.drain();
      gap_watch_start();

      // Hold two writes of the requester at side y's posted ready
      say($sformatf("two writes of %04x held at side %0d's posted ready", requester, y));
      env.ctrl[y].tx_ready_pct[0] = 0;
      cycles(4, y);
      posted_out = env.ctrl[y].tx_p_taken;
      writes_first = gap_first[y][0].size();
      for (int k = 0; k < 2; k++)
      void'(env.write(x, BAR2 + off(32'hd000 + 512 * k), 64, BAR_2, 760 + 2 * x + k, requester));
      cycles(100, y);

      // Send an IDO read of every other requester, which passes them
      say("an IDO read of every other requester in the table passes the held writes");
      probes = 0;
      passed = 0;
      for (int unsigned r = 0; r < env.model.num_rids; r++) begin
        shared = 1'b0;
        foreach (entries[i]) if (entries[i] == r) shared = 1'b1;
        if (shared) continue;
        reads_out = env.ctrl[y].tx_first[CLS_NP];
        void'(ido_read(x, BAR2 + off(32'he000 + 64 * r), 64, env.host_rid(x, r)));
        wait_tx(y, CLS_NP, reads_out + 1, 400);
        probes++;
        if (env.ctrl[y].tx_first[CLS_NP] == reads_out + 1) passed++;
        else say($sformatf("the IDO read of entry %0d waited", r));
      end
      env.check(passed == probes && env.ctrl[y].tx_p_taken == posted_out, $sformatf(
                "%0d of %0d IDO reads of other requesters left side %0d while the writes were held",
                passed, probes, y));

      // Send the requester's own IDO read, which waits
      say($sformatf("an IDO read of %04x waits for its writes", requester));
      cycles(2, y);
      reads_out = env.ctrl[y].tx_first[CLS_NP];
      reads_first = gap_first[y][1].size();
      void'(ido_read(x, BAR2 + off(32'hf000), 64, requester));
      cycles(300, y);
      env.check(env.ctrl[y].tx_first[CLS_NP] == reads_out, "the requester's IDO read waited");

      // Open the port and check that the writes leave before the read
      env.ctrl[y].tx_ready_pct[0] = 100;
      env.drain();
      env.check(gap_first[y][0].size() == writes_first + 2 && gap_first[y][1].size() == reads_first + 1,
                $sformatf("both writes and the read left (%0d writes, %0d reads)",
                          gap_first[y][0].size() - writes_first, gap_first[y][1].size() - reads_first));
      if (gap_first[y][0].size() == writes_first + 2 && gap_first[y][1].size() == reads_first + 1)
        env.check(gap_first[y][0][writes_first+1].cycle < gap_first[y][1][reads_first].cycle,
                  $sformatf("the read left after the second write (cycles %0d and %0d)",
                            gap_first[y][0][writes_first+1].cycle,
                            gap_first[y][1][reads_first].cycle));

      // Put the table back
      foreach (entries[i])
      env.reg_write(x, REG_RID_TABLE + 13'(4 * entries[i]), {16'h8000, env.host_rid(x, entries[i])});
      env.drain();
      gap_watch_stop();
    end
    rules_watch_end();
    env.check(env.sb.pending() == 0, "every request of the duplicated requester matched the model");
  endtask

  // Expect a register read to return either of two values
  function void rules_expect_either(int s, logic [12:0] offset, logic [31:0] one,
                                    logic [31:0] other);
    bn_pred first;
    bn_pred second;
    first = env.reg_read_expect(s, offset, one);
    second = new();
    second.ingress = s;
    second.route = first.route;
    second.request = first.request;
    second.out = first.out.copy();
    for (int b = 0; b < 4; b++) second.out.payload[b] = other[8*b+:8];
    first.optional = 1'b1;
    second.optional = 1'b1;
    env.sb.add(second);
    env.sb.add_pair(first, second);
  endfunction

  // Every register of side x at the reset value of the register table
  function void rules_expect_reset(int x);
    logic [31:0] cap;
    cap = {8'h0, 8'(env.model.num_tags - 1), 8'(env.model.num_rids), 8'(env.model.num_segs)};
    void'(env.reg_read_expect(x, REG_ID, 32'h424e_0100));
    void'(env.reg_read_expect(x, REG_CAP, cap));
    void'(env.reg_read_expect(x, REG_CTRL, 32'h0000_0010));
    rules_expect_either(x, REG_STATUS, 32'h0, 32'h4);
    void'(env.reg_read_expect(x, REG_BAR2_XLAT_LO, 0));
    void'(env.reg_read_expect(x, REG_BAR2_XLAT_HI, 0));
    void'(env.reg_read_expect(x, REG_BAR2_LIMIT, 0));
    void'(env.reg_read_expect(x, REG_BAR_SIZE, 32'h0000_1414));
    void'(env.reg_read_expect(x, REG_CPL_TIMEOUT, 32'(env.model.side[x].cpl_timeout_reset)));
    void'(env.reg_read_expect(x, REG_L1_HYST, 32'h0000_0020));
    void'(env.reg_read_expect(x, REG_COALESCE, 0));
    void'(env.reg_read_expect(x, REG_ERR_STATUS, 0));
    for (int i = 0; i < RULES_COUNTERS; i++)
    void'(env.reg_read_expect(x, REG_CNT_UR + 13'(4 * i), 0));
    void'(env.reg_read_expect(x, REG_DB_STATUS, 0));
    void'(env.reg_read_expect(x, REG_DB_MASK, 0));
    void'(env.reg_read_expect(x, REG_DB_MASK_SET, 0));
    void'(env.reg_read_expect(x, REG_DB_MASK_CLR, 0));
    void'(env.reg_read_expect(x, REG_MSG_STATUS, 0));
    for (int i = 0; i < NUM_DOORBELLS; i++)
    void'(env.reg_read_expect(x, REG_VEC_MAP + 13'(4 * i), 32'(i)));
    for (int i = 0; i < NUM_SPADS; i++) void'(env.reg_read_expect(x, REG_SPAD + 13'(4 * i), 0));
    for (int i = 0; i < NUM_MSGS; i++) void'(env.reg_read_expect(x, REG_MSG_IN + 13'(4 * i), 0));
    for (int unsigned s = 0; s < env.model.num_segs; s++) begin
      void'(env.reg_read_expect(x, REG_SEG_TABLE + 13'(8 * s), 0));
      void'(env.reg_read_expect(x, REG_SEG_TABLE + 13'(8 * s) + 13'd4, 0));
    end
    for (int unsigned r = 0; r < env.model.num_rids; r++)
    void'(env.reg_read_expect(x, REG_RID_TABLE + 13'(4 * r), 0));
  endfunction

  // Set every register of side x away from its reset value, reset x alone and read them all
  // in the first cycles after the reset
  task rules_reset_round(int x);
    bn_tlp tlp;
    bn_tlp request;
    int unsigned ones[RULES_COUNTERS];
    int unsigned waited;
    int y;
    y = 1 - x;
    ones = '{default: 1};
    rules_clear(x);
    env.drain();

    // Set the registers of x away from reset, and the scratchpads of y
    say($sformatf("side %0d: registers written away from their reset values", x));
    env.reg_write(x, REG_BAR2_XLAT_HI, 32'h0000_0001);
    env.reg_write(x, REG_BAR_SIZE, 32'h0000_1515);
    env.reg_write(x, REG_L1_HYST, 32'h0000_0040);
    env.reg_write(x, REG_COALESCE, 32'h0000_0010);
    env.reg_write(x, REG_DB_MASK, 32'h0000_ff00);
    for (int i = 0; i < NUM_DOORBELLS; i++)
    env.reg_write(x, REG_VEC_MAP + 13'(4 * i), 32'((i + 7) % 35));
    for (int i = 0; i < NUM_SPADS; i++) begin
      env.reg_write(x, REG_SPAD + 13'(4 * i), 32'h5a5a_0000 + 32'(i));
      env.reg_write(y, REG_SPAD + 13'(4 * i), 32'h6b6b_0000 + 32'(i));
    end
    env.reg_write(y, REG_PEER_DB_SET, 32'h0003_0300);
    env.reg_write(y, REG_PEER_MSG + 13'd4, 32'h1234_5678);
    env.drain();

    // Raise one event of each counter with the report ready low, so that the fifth report
    // finds the queue full
    say($sformatf("side %0d: one event of each counter with its error ready low", x));
    env.ctrl[x].err_ready_pct = 0;
    cycles(4, x);
    void'(gap_bad_write(x, 20));
    void'(rules_drop(x, rules_on(make_read(x, BAR2 + off(32'h3600), 64, BAR_2), CLS_P),
                     ERR_MALFORMED));
    tlp = make_write(BAR0 + off(int'(REG_SPAD) + 8), 4, BAR_0, 790);
    tlp.set_ep(1'b1);
    void'(env.send(x, tlp));
    void'(rules_drop(x, rules_cpl(x, 1'b1, CPL_SC, 10'h03e, 1'b0), ERR_UNEXP_CPL));
    gap_settle(x);

    // Drop a write toward x at x's egress while its bus master enable is clear
    env.model.side[x].cfg.bus_master_en = 1'b0;
    env.drive_cfg(x);
    cycles(20, x);
    env.send_egress_drop(y, make_write(BAR2 + off(32'h4000), 64, BAR_2, 791));
    gap_settle(y);
    cycles(100, x);
    env.model.side[x].cfg.bus_master_en = 1'b1;
    env.drive_cfg(x);
    cycles(20, x);

    // Let a read of y's hosts time out at x
    env.reg_write(x, REG_CPL_TIMEOUT, 32'd16);
    env.completer_on[x] = 1'b0;
    gap_settle(x);
    void'(env.read(y, BAR2 + off(32'h4200), 64, BAR_2));
    rules_await_held(x, 1);
    if (env.held_reads[x].size() > 0) begin
      request = env.held_reads[x].pop_front();
      env.expect_owed(y, env.model.read_by_tag[x][int'(hdr_req_tag(request.hdr))], CPL_CA);
      env.model.read_by_tag[x].delete(int'(hdr_req_tag(request.hdr)));
    end
    env.sb.optional_err[x][ERR_CPL_TIMEOUT] = 1'b1;
    waited = 0;
    while (env.sb.exp_cpl[y].size() > 0 && waited < 2000) begin
      cycles(1, x);
      waited++;
    end
    env.completer_on[x] = 1'b1;

    // Read the changed values back
    say($sformatf("side %0d: the values before the reset", x));
    rules_expect_counts(x, ones, 32'h1);
    void'(env.reg_read(x, REG_CTRL));
    void'(env.reg_read(x, REG_BAR_SIZE));
    void'(env.reg_read(x, REG_CPL_TIMEOUT));
    void'(env.reg_read(x, REG_L1_HYST));
    void'(env.reg_read(x, REG_DB_STATUS));
    void'(env.reg_read(x, REG_DB_MASK));
    void'(env.reg_read(x, REG_MSG_STATUS));
    void'(env.reg_read(x, REG_MSG_IN + 13'd4));
    void'(env.reg_read(x, REG_VEC_MAP));
    void'(env.reg_read(x, REG_SPAD));
    void'(env.reg_read(x, REG_SEG_TABLE));
    void'(env.reg_read(x, REG_RID_TABLE));
    gap_settle(x);
    env.check(env.sb.exp_cpl[x].size() == 0, $sformatf(
              "side %0d's registers read back away from reset", x));

    // Reset x with four reports still queued, and read every register right after it
    say($sformatf("side %0d reset alone with four reports queued, every register read as it leaves reset",
                  x));
    env.ctrl[x].vif.rst_n = 1'b0;
    env.ctrl[x].abort_rx();
    cycles(5, x);
    env.sb.flush(x);
    env.sb.optional_err[x].delete();
    env.ctrl[x].err_ready_pct = 100;
    env.model.side[x].reset();
    restart_credits(x);
    rules_expect_reset(x);
    cycles(20, x);
    env.ctrl[x].vif.rst_n = 1'b1;
    waited = 0;
    while (env.ctrl[x].vif.rst && waited < 100) begin
      cycles(1, x);
      waited++;
    end
    while (!env.ctrl[x].rx_idle() && waited < 4000) begin
      cycles(1, x);
      waited++;
    end
    cycles(300, x);
    env.sb.settle_pairs();
    env.check(env.ctrl[x].rx_idle() && env.sb.exp_cpl[x].size() == 0, $sformatf(
              "every register read of side %0d after its reset was answered", x));

    // Check that the other side kept its registers and that the peer's state arrived
    say($sformatf("side %0d kept its scratchpads, side %0d's STATUS reads 0 once side %0d is up", y,
                  x, y));
    for (int i = 0; i < NUM_SPADS; i++) void'(env.reg_read(y, REG_SPAD + 13'(4 * i)));
    void'(env.reg_read(y, REG_CTRL));
    void'(env.reg_read_expect(x, REG_STATUS, 32'h0));
    env.drain();

    // Configure x again
    env.configure(x);
    env.drain();
  endtask

  task test_reset_values();
    setup(1'b1);
    rules_watch_begin();
    gap_watch_start();
    for (int x = 0; x < 2; x++) rules_reset_round(x);
    gap_watch_stop();
    rules_watch_end();
    env.check(env.sb.pending() == 0, "every register read around the resets matched");
  endtask

  // Transmit beats of writes, reads and completions of every size with every transmit ready
  // of both sides high one cycle in 2, 3 or 5
  task test_tx_beats();
    int unsigned periods[3] = '{2, 3, 5};
    int unsigned base;
    setup(1'b1);
    rules_watch_begin();
    for (int s = 0; s < 2; s++) env.completer_split[s] = 4096;
    foreach (periods[p]) begin
      say($sformatf("every transmit ready of both sides high one cycle in %0d", periods[p]));
      for (int s = 0; s < 2; s++)
      for (int c = 0; c < 3; c++) env.ctrl[s].set_ready_pulse(c, periods[p], (c + s) % periods[p]);
      for (int x = 0; x < 2; x++) begin
        base = 32'h1_0000 * (p + 1);
        void'(env.write(x, BAR2 + off(base), 512, BAR_2, 800 + 10 * p + x));
        void'(env.write(x, BAR2 + off(base + 32'h400), 300, BAR_2, 802 + 10 * p + x));
        void'(env.write(x, seg_address(x, 3, 32'h1000 * p + 32'h802), 5, BAR_4, 804 + 10 * p + x));
        void'(env.read(x, BAR2 + off(base + 32'h1000), 512, BAR_2));
        void'(env.read(x, seg_address(x, 4, 32'h1000 * p + 32'h400), 300, BAR_4));
        void'(env.read(x, BAR2 + off(base + 32'h1800), 0, BAR_2));
        void'(env.read(x, BAR2 + off(base + 32'h1900), 64, BAR_1));
        void'(env.reg_read(x, REG_SPAD, 2));
      end
      env.drain(8000);
    end
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < 3; c++) env.ctrl[s].set_ready_pulse(c, 0);
      env.completer_split[s] = 64;
    end
    env.drain();
    env.check(rules_tx_multi[0] > 0 && rules_tx_multi[1] > 0 && rules_tx_nodata[0] > 0
              && rules_tx_nodata[1] > 0, $sformatf(
              "multi-beat TLPs and TLPs without payload left both sides (%0d, %0d, %0d, %0d)",
              rules_tx_multi[0], rules_tx_multi[1], rules_tx_nodata[0], rules_tx_nodata[1]));
    env.check(rules_tx_held_later[0] > 0 && rules_tx_held_later[1] > 0 && rules_tx_held_first[0] > 0
              && rules_tx_held_first[1] > 0, $sformatf(
              "first and later beats waited for their ready at both sides (%0d, %0d, %0d, %0d)",
              rules_tx_held_first[0], rules_tx_held_later[0], rules_tx_held_first[1],
              rules_tx_held_later[1]));
    rules_watch_end();
    env.check(env.sb.pending() == 0, "every TLP under pulsed readies matched the model");
  endtask

  // Multi-beat writes and completions with idle cycles between their beats, sent while the
  // queues behind them fill
  task test_rx_ready_hold();
    int unsigned refused;
    int unsigned multi[2];
    int y;
    setup(1'b1);
    rules_watch_begin();
    for (int x = 0; x < 2; x++) begin
      y = 1 - x;

      // Send writes until the posted queue toward y is full
      say($sformatf("side %0d: twelve 512-byte writes with 0 to 4 idle cycles between beats, side %0d's posted ready low",
                    x, y));
      multi = rules_rx_multi;
      refused = rules_rx_refused[x];
      env.ctrl[x].rx_beat_gap_min = 0;
      env.ctrl[x].rx_beat_gap_max = 4;
      env.ctrl[y].tx_ready_pct[0] = 0;
      for (int k = 0; k < 12; k++)
      void'(env.write(x, BAR2 + off(32'hc000 + 512 * k), 512, BAR_2, 820 + 12 * x + k));
      cycles(600, x);
      env.check(rules_rx_refused[x] > refused, $sformatf(
                "side %0d's posted ready fell between writes once the queue was full", x));
      env.ctrl[y].tx_ready_pct[0] = 100;
      env.drain();

      // Send unsplit completions with gaps between their beats, held at x's completion ready
      say($sformatf("side %0d: 512-byte completions with idle cycles between beats, side %0d's completion ready low",
                    y, x));
      env.ctrl[x].rx_beat_gap_max = 0;
      env.completer_split[y] = 4096;
      env.ctrl[y].rx_beat_gap_max = 4;
      env.ctrl[x].tx_ready_pct[2] = 0;
      for (int k = 0; k < 8; k++) void'(env.read(x, BAR2 + off(32'hd000 + 512 * k), 512, BAR_2));
      cycles(1500, y);
      env.ctrl[x].tx_ready_pct[2] = 100;
      env.drain();
      env.ctrl[y].rx_beat_gap_max = 0;
      env.completer_split[y] = 64;
      env.check(rules_rx_multi[x] - multi[x] >= 12 && rules_rx_multi[y] - multi[y] >= 8, $sformatf(
                "12 writes taken at side %0d and 8 completions at side %0d as multi-beat TLPs (%0d, %0d)",
                x, y, rules_rx_multi[x] - multi[x], rules_rx_multi[y] - multi[y]));
    end
    env.check(rules_rx_idle_inside[0] > 0 && rules_rx_idle_inside[1] > 0, $sformatf(
              "valid was low between beats at both sides (%0d, %0d cycles)", rules_rx_idle_inside[0],
              rules_rx_idle_inside[1]));
    rules_watch_end();
    env.check(env.sb.pending() == 0, "every TLP sent with gaps between beats matched the model");
  endtask

  // NP and Cpl readies of side x while 512-byte writes fill the posted queue toward the other
  // side, counted apart inside a write (from the cycle after its first beat to its last beat),
  // where they must be low, and between writes, where their queues have room
  task test_rx_ready_other();
    int unsigned between_low[2];
    int unsigned inside_low[2];
    int unsigned p_low[2];
    int unsigned inside_cycles[2];
    bit in_write;
    int y;
    setup(1'b0);
    rules_watch_begin();
    for (int x = 0; x < 2; x++) begin
      y = 1 - x;
      say($sformatf("side %0d: twelve 512-byte writes with 0 to 4 idle cycles between beats, side %0d's posted ready low",
                    x, y));
      env.ctrl[x].rx_beat_gap_min = 0;
      env.ctrl[x].rx_beat_gap_max = 4;
      env.ctrl[y].tx_ready_pct[0] = 0;
      for (int k = 0; k < 12; k++)
      void'(env.write(x, BAR2 + off(32'hc000 + 512 * k), 512, BAR_2, 860 + 12 * x + k));

      // Sample the readies of every cycle, and whether a write is in progress
      between_low[x] = 0;
      inside_low[x] = 0;
      p_low[x] = 0;
      inside_cycles[x] = 0;
      in_write = 1'b0;
      for (int i = 0; i < 600; i++) begin
        @(posedge env.ctrl[x].vif.clk);
        if (!env.ctrl[x].vif.rx_p_ready) p_low[x]++;
        if (in_write) inside_cycles[x]++;
        if (in_write && !env.ctrl[x].vif.rx_np_ready && !env.ctrl[x].vif.rx_cpl_ready)
          inside_low[x]++;
        if (!in_write && (!env.ctrl[x].vif.rx_np_ready || !env.ctrl[x].vif.rx_cpl_ready))
          between_low[x]++;
        if (env.ctrl[x].vif.rx_p_valid && env.ctrl[x].vif.rx_p_ready) begin
          if (env.ctrl[x].vif.rx_sop && !env.ctrl[x].vif.rx_eop) in_write = 1'b1;
          else if (env.ctrl[x].vif.rx_eop) in_write = 1'b0;
        end
      end
      say($sformatf("side %0d: posted ready low in %0d cycles, %0d cycles inside writes, NP and Cpl both low in %0d cycles inside, either low in %0d between",
                    x, p_low[x], inside_cycles[x], inside_low[x], between_low[x]));
      env.ctrl[y].tx_ready_pct[0] = 100;
      env.ctrl[x].rx_beat_gap_max = 0;
      env.drain();
    end

    // Check both sides
    for (int x = 0; x < 2; x++) begin
      env.check(p_low[x] > 0 && between_low[x] == 0, $sformatf(
                "side %0d's NP and Cpl readies stayed high between writes while the posted queue was full (%0d cycles low)",
                x, between_low[x]));
      env.check(inside_cycles[x] > 0 && inside_low[x] == inside_cycles[x], $sformatf(
                "side %0d's NP and Cpl readies stayed low inside writes (%0d of %0d cycles low)",
                x, inside_low[x], inside_cycles[x]));
    end
    rules_watch_end();
    env.check(env.sb.pending() == 0, "every write of the ready test matched the model");
  endtask

  function bit rules_readies_high(int s);
    return env.ctrl[s].vif.rx_p_ready && env.ctrl[s].vif.rx_np_ready && env.ctrl[s].vif.rx_cpl_ready;
  endfunction

  int unsigned rules_hold_max;

  // Rewrite one register of side s with its own value and trace the receive readies after the
  // write is taken. A table write must hold all three low from the next cycle for 1 to 16
  // cycles, and any other write must not hold them. A loaded probe watches the P and Cpl
  // readies alone, because the NP ready is low for want of a generated-completion slot.
  task rules_hold_probe(int s, logic [12:0] offset, int unsigned dwords, bit is_table,
                        bit loaded = 1'b0);
    bn_tlp tlp;
    logic [31:0] mask;
    logic [31:0] value;
    logic [2:0] trace[$];
    int unsigned waited;
    int unsigned hold;
    int unsigned mixed;
    bit taken;
    logic [2:0] watched;
    watched = loaded ? 3'b101 : 3'b111;
    waited = 0;
    while ((!env.ctrl[s].rx_idle() || (!loaded && !rules_readies_high(s))) && waited < 2000) begin
      cycles(1, s);
      waited++;
    end

    // Write the present value back
    tlp = new();
    tlp.make_request(1'b1, BAR0 + 64'(offset), 4 * dwords, env_t::SHARED_RID, 10'd0, BAR_0);
    for (int d = 0; d < dwords; d++) begin
      value = env.model.reg_value(s, offset + 13'(4 * d), mask);
      for (int b = 0; b < 4; b++) tlp.payload.push_back(value[8*b+:8]);
    end
    void'(env.send(s, tlp));

    // Find the cycle its beat is taken, then trace the readies
    taken = 1'b0;
    waited = 0;
    while (!taken && waited < 200) begin
      @(posedge env.ctrl[s].vif.clk);
      waited++;
      taken = env.ctrl[s].vif.rx_p_valid && env.ctrl[s].vif.rx_p_ready && env.ctrl[s].vif.rx_sop
          && env.ctrl[s].vif.rx_bar == BAR_0 && hdr_addr(env.ctrl[s].vif.rx_hdr) [12:0] == offset;
    end
    for (int i = 0; i < 24; i++) begin
      @(posedge env.ctrl[s].vif.clk);
      trace.push_back(watched & {env.ctrl[s].vif.rx_cpl_ready, env.ctrl[s].vif.rx_np_ready,
                                 env.ctrl[s].vif.rx_p_ready});
    end

    // Measure the hold and look for readies apart from it
    hold = 0;
    while (hold < trace.size() && trace[hold] == 3'b000) hold++;
    mixed = 0;
    for (int i = hold; i < 17; i++) if (trace[i] != watched) mixed++;
    if (is_table && hold > rules_hold_max) rules_hold_max = hold;
    say($sformatf("side %0d %0d-dword write to 0x%03x: readies low for %0d cycles after the take, %0d more cycles not all high",
                  s, dwords, offset, hold, mixed));
    if (is_table)
      env.check(taken && hold >= 1 && hold <= 16 && mixed == 0, $sformatf(
                "table write to 0x%03x held all three readies low from the next cycle for 1 to 16 cycles (%0d)",
                offset, hold));
    else
      env.check(taken && hold == 0 && mixed == 0, $sformatf(
                "write to 0x%03x left the readies high for 16 cycles", offset));
  endtask

  // Table-write hold of every table register kind, and none for other registers
  task test_table_hold();
    logic [12:0] tables[$];
    logic [12:0] others[$];
    int unsigned waited;
    setup(1'b0);
    rules_watch_begin();
    rules_hold_max = 0;
    tables = '{REG_CTRL, REG_BAR2_XLAT_LO, REG_BAR2_XLAT_HI, REG_BAR2_LIMIT, REG_BAR_SIZE,
               REG_SEG_TABLE, REG_SEG_TABLE + 13'd4, REG_SEG_TABLE + 13'(8 * (env.model.num_segs - 1)),
               REG_RID_TABLE, REG_RID_TABLE + 13'(4 * (env.model.num_rids - 1))};
    others = '{REG_CPL_TIMEOUT, REG_L1_HYST, REG_COALESCE, REG_DB_MASK, REG_VEC_MAP + 13'd8,
               REG_SPAD + 13'd4};
    for (int s = 0; s < 2; s++) begin
      say($sformatf("side %0d: table writes one at a time on an idle port", s));
      foreach (tables[i]) rules_hold_probe(s, tables[i], 1, 1'b1);
      rules_hold_probe(s, REG_SEG_TABLE + 13'd8, 2, 1'b1);
      rules_hold_probe(s, REG_BAR2_XLAT_LO, 2, 1'b1);
      say($sformatf("side %0d: other register writes", s));
      foreach (others[i]) rules_hold_probe(s, others[i], 1, 1'b0);
      env.drain();

      // Fill the generated-completion and peer read response slots of s, then write the tables
      say($sformatf("side %0d: four register reads fill its generated-completion slots and two peer reads from side %0d its response slots, both completion readies low",
                    s, 1 - s));
      env.ctrl[s].tx_ready_pct[2] = 0;
      env.ctrl[1-s].tx_ready_pct[2] = 0;
      cycles(4, s);
      for (int k = 0; k < 4; k++) void'(env.reg_read(s, REG_SPAD + 13'(4 * k)));
      for (int k = 0; k < 2; k++) void'(env.reg_read(1 - s, REG_PEER_SPAD + 13'(4 * k)));
      waited = 0;
      while ((!env.ctrl[s].rx_idle() || !env.ctrl[1-s].rx_idle()) && waited < 1000) begin
        cycles(1, s);
        waited++;
      end
      cycles(50, s);
      env.check(env.ctrl[s].rx_idle() && !env.ctrl[s].vif.rx_np_ready, $sformatf(
                "side %0d took the reads and its NP ready is low with every generated-completion slot held",
                s));
      foreach (tables[i]) rules_hold_probe(s, tables[i], 1, 1'b1, 1'b1);
      env.ctrl[s].tx_ready_pct[2] = 100;
      env.ctrl[1-s].tx_ready_pct[2] = 100;
      env.drain();
    end
    say($sformatf("longest hold %0d cycles", rules_hold_max));
    rules_watch_end();
    env.check(env.sb.pending() == 0, "every register write of the hold test matched the model");
  endtask

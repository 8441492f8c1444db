// Top-level tests: Posted writes, translation, throughput and credits
// Included in the body of class bn_tests.

  // Posted writes through BAR2 and BAR4 in both directions
  task test_posted();
    int unsigned sizes  [] = '{4, 8, 12, 60, 64, 100, 128, 252, 256, 384, 512};
    int unsigned size;
    int unsigned offset;
    int unsigned seg;
    setup(1'b0);
    for (int s = 0; s < 2; s++) env.ctrl[s].tx_ready_pct = '{70, 70, 70};
    say("writes of every size through both windows");
    for (int round = 0; round < 4; round++) begin
      foreach (sizes[i]) begin
        for (int s = 0; s < 2; s++) begin
          size   = sizes[i];
          offset = ($urandom_range(200) * 512) + 4 * $urandom_range(3) + $urandom_range(3);
          if (offset % 4 + size > 512) size = 512 - offset % 4;
          void'(env.write(s, BAR2 + off(offset), size, BAR_2, $urandom()));
          seg = $urandom_range(env.model.num_segs - 1);
          offset = 4096 * $urandom_range(1) + 64 * $urandom_range(7) + $urandom_range(3);
          size = sizes[i];
          if (offset % 4 + size > 512) size = 512 - offset % 4;
          void'(env.write(s, seg_address(s, seg, offset), size, BAR_4, $urandom()));
        end
      end
    end
    say("random gaps and a burst of back-to-back 512-byte writes");
    env.ctrl[0].rx_gap_max = 3;
    for (int k = 0; k < 40; k++) begin
      void'(env.write(k % 2, BAR2 + off(k * 512), 512, BAR_2, $urandom()));
    end
    env.drain();
  endtask

  // Translation against the generated header vectors, side A to side B
  task test_xlat_vectors();
    logic [127:0] words[0:191];
    logic [127:0] setup_word;
    bn_tlp tlp;
    bn_pred pred;
    logic [HDR_W-1:0] mask;
    int unsigned count;
    setup();
    foreach (words[i]) words[i] = '0;
    $readmemh(vectors, words);
    count = 0;
    while (count < 64 && words[3*count+1] != '0) count++;
    env.check(count > 0, $sformatf("read %0d vectors from %s", count, vectors));
    for (int unsigned i = 0; i < count; i++) begin
      setup_word = words[3*i];
      if (setup_word[119:112] == 2) begin
        env.reg_write(0, REG_BAR2_XLAT_LO, setup_word[31:0]);
        env.reg_write(0, REG_BAR2_XLAT_HI, setup_word[63:32]);
      end else begin
        env.set_seg(0, int'(setup_word[111:104]), setup_word[63:0], 1'b1);
      end
      tlp = new();
      tlp.hdr = words[3*i+1];
      tlp.bar = 3'(setup_word[119:112]);
      if (tlp.cls() == CLS_P) tlp.fill(i);
      pred = env.send(0, tlp);
      mask = pred.tag_masked ? bn_scoreboard::tag_mask() : '1;
      env.check(
          pred.route == ROUTE_FWD && pred.out != null
                && ((pred.out.hdr ^ words[3*i+2]) & mask) == 0,
          $sformatf("model matches vector %0d: %032x", i, words[3*i+2]));
      env.drain(4000);
    end
  endtask

  // Requests that end at or past a window's end
  task test_window_end();
    bn_pred pred;
    int unsigned seg_bytes;
    setup();
    seg_bytes = 1 << env.model.seg_log2(0);
    for (int s = 0; s < 2; s++) begin
      say($sformatf("BAR2 limit edges on side %0d", s));
      env.reg_write(s, REG_BAR2_LIMIT, 32'h0000_7ff0);
      void'(env.write(s, BAR2 + 64'h7fe0, 16, BAR_2));
      pred = env.write(s, BAR2 + 64'h7fe0, 20, BAR_2);
      env.check(pred.route == ROUTE_DROP && pred.err_kind == ERR_UR, "write past BAR2 limit is UR");
      pred = env.read(s, BAR2 + 64'h7fc0, 64, BAR_2);
      env.check(pred.route == ROUTE_GEN_UR, "read past BAR2 limit gets a UR completion");
      void'(env.read(s, BAR2 + 64'h7fc0, 48, BAR_2));
      pred = env.write(s, BAR2 + 64'h7ff0, 1, BAR_2);
      env.check(pred.route == ROUTE_DROP, "write at the limit is UR");
      say($sformatf("BAR4 segment end on side %0d", s));
      void'(env.write(s, seg_address(s, 2, seg_bytes - 64), 64, BAR_4));
      pred = env.write(s, seg_address(s, 2, seg_bytes - 64), 68, BAR_4);
      env.check(pred.err_valid && pred.route == ROUTE_DROP, "write past a segment end is dropped");
      pred = env.read(s, seg_address(s, env.model.num_segs - 1, seg_bytes - 32), 64, BAR_4);
      env.check(pred.err_valid, "read past the last segment is refused");
      void'(env.read(s, seg_address(s, env.model.num_segs - 1, seg_bytes - 32), 32, BAR_4));
      env.reg_write(s, REG_BAR2_LIMIT, 32'h0010_0000);
    end
    env.drain();
  endtask

  // Requester-ID table miss
  task test_rid_miss();
    bn_pred pred;
    setup();
    for (int s = 0; s < 2; s++) begin
      say($sformatf("unknown requester on side %0d", s));
      pred = env.write(s, BAR2 + 64'h100, 64, BAR_2, 7, 16'h4321);
      env.check(pred.route == ROUTE_DROP && pred.err_kind == ERR_UR,
                "write from a missing ID is UR");
      pred = env.read(s, BAR2 + 64'h200, 64, BAR_2, 16'h4321);
      env.check(pred.route == ROUTE_GEN_UR, "read from a missing ID gets UR");
      void'(env.write(s, BAR4 + 64'h40, 32, BAR_4, 9, env.host_rid(s, env.model.num_rids - 1)));
      say("invalidate the last table entry");
      env.reg_write(s, REG_RID_TABLE + 13'(4 * (env.model.num_rids - 1)), {
                    16'h0000, env.host_rid(s, env.model.num_rids - 1)});
      pred = env.write(s, BAR4 + 64'h80, 32, BAR_4, 11, env.host_rid(s, env.model.num_rids - 1));
      env.check(pred.route == ROUTE_DROP, "write from an invalid entry is UR");
      say("disable the requester check");
      env.reg_write(s, REG_CTRL, 32'h07);
      pred = env.write(s, BAR2 + 64'h300, 64, BAR_2, 13, 16'h4321);
      env.check(pred.route == ROUTE_FWD, "write is forwarded without the check");
      void'(env.read(s, BAR2 + 64'h400, 16, BAR_2, 16'h4321));
      env.reg_write(s, REG_CTRL, 32'h17);
    end
    env.drain();
  endtask

  // Requests that cross a 4 KB boundary are malformed
  task test_cross_4k();
    bn_pred pred;
    setup(1'b0);
    for (int s = 0; s < 2; s++) begin
      pred = env.write(s, BAR2 + 64'h0ff0, 32, BAR_2);
      env.check(pred.err_kind == ERR_MALFORMED, "write across 4 KB is malformed");
      pred = env.read(s, BAR2 + 64'h1f00, 512, BAR_2);
      env.check(pred.err_kind == ERR_MALFORMED && pred.out == null,
                "read across 4 KB is malformed without a completion");
      void'(env.write(s, BAR2 + 64'h0fe0, 32, BAR_2));
      pred = env.write(s, seg_address(s, 1, 4096 - 4), 8, BAR_4);
      env.check(pred.err_kind == ERR_MALFORMED, "segment write across 4 KB is malformed");
      void'(env.write(s, BAR2 + 64'h2000, 64, BAR_2));
    end
    env.drain();
  endtask

  // Poisoned writes under both policies
  task test_poison();
    bn_tlp  tlp;
    bn_pred pred;
    setup();
    for (int s = 0; s < 2; s++) begin
      say($sformatf("poisoned writes forwarded on side %0d", s));
      tlp = new();
      tlp.make_request(1'b1, BAR2 + 64'h500, 128, env_t::SHARED_RID, 10'd3, BAR_2);
      tlp.fill(77);
      tlp.set_ep(1'b1);
      pred = env.send(s, tlp);
      env.check(pred.route == ROUTE_FWD && hdr_ep(pred.out.hdr) && pred.err_kind == ERR_POISONED,
                "poisoned write forwarded with EP and reported");
      tlp = new();
      tlp.make_request(1'b0, BAR2 + 64'h600, 64, env_t::SHARED_RID, env.take_tag(s), BAR_2);
      tlp.set_ep(1'b1);
      pred = env.send(s, tlp);
      env.check(pred.route == ROUTE_FWD ? !pred.err_valid : env.ctrl[s].vif.quarantine,
                "EP on a read is ignored");
      say("poisoned register write is dropped");
      env.reg_write(s, REG_SPAD, 32'h1111_2222);
      tlp = new();
      tlp.make_request(1'b1, BAR0 + off(int'(REG_SPAD)), 4, env_t::SHARED_RID, 10'd0, BAR_0);
      tlp.fill(5);
      tlp.set_ep(1'b1);
      void'(env.send(s, tlp));
      void'(env.reg_read(s, REG_SPAD));
      say("poisoned writes dropped");
      env.reg_write(s, REG_CTRL, 32'h1f);
      tlp = new();
      tlp.make_request(1'b1, BAR4 + 64'h40, 64, env_t::SHARED_RID, 10'd4, BAR_4);
      tlp.fill(78);
      tlp.set_ep(1'b1);
      pred = env.send(s, tlp);
      env.check(pred.route == ROUTE_DROP && pred.err_kind == ERR_POISONED,
                "poisoned write dropped and reported");
      void'(env.write(s, BAR4 + 64'h80, 64, BAR_4));
      env.reg_write(s, REG_CTRL, 32'h17);
    end
    env.drain();
  endtask

  // Table, limit and enable writes followed at once by traffic that uses them
  task test_cfg_b2b();
    logic [63:0] base;
    setup();
    for (int s = 0; s < 2; s++) begin
      say($sformatf("back-to-back table writes on side %0d", s));
      for (int k = 0; k < 4; k++) begin
        base = 64'h0000_0003_0000_0000 + off(k) * 64'h0100_0000 + off(s) * 64'h10_0000;
        env.set_seg(s, 5, base, 1'b1);
        void'(env.write(s, seg_address(s, 5, 64 * k), 64, BAR_4));
        void'(env.read(s, seg_address(s, 5, 1024 + 64 * k), 64, BAR_4));
      end
      env.set_seg(s, 6, env.seg_base(s, 6), 1'b0);
      void'(env.write(s, seg_address(s, 6, 0), 64, BAR_4));
      env.set_seg(s, 6, env.seg_base(s, 6), 1'b1);
      void'(env.write(s, seg_address(s, 6, 0), 64, BAR_4));
      env.reg_write(s, REG_RID_TABLE + 13'd4, 32'h8000_5555);
      void'(env.write(s, BAR2 + 64'h40, 32, BAR_2, 3, 16'h5555));
      void'(env.read(s, BAR2 + 64'h80, 32, BAR_2, 16'h5555));
      env.reg_write(s, REG_RID_TABLE + 13'd4, 32'h0000_5555);
      void'(env.write(s, BAR2 + 64'h40, 32, BAR_2, 4, 16'h5555));
      env.reg_write(s, REG_BAR2_LIMIT, 32'h0000_1000);
      void'(env.write(s, BAR2 + 64'h1000, 64, BAR_2));
      env.reg_write(s, REG_BAR2_LIMIT, 32'h0000_2000);
      void'(env.write(s, BAR2 + 64'h1000, 64, BAR_2));
      env.reg_write(s, REG_BAR2_XLAT_HI, 32'h0000_0007);
      void'(env.write(s, BAR2 + 64'h1800, 64, BAR_2));
      env.reg_write(s, REG_BAR2_XLAT_HI, 32'h0000_0000);
      void'(env.write(s, BAR2 + 64'h1800, 64, BAR_2));
      env.reg_write(s, REG_CTRL, 32'h16);
      void'(env.write(s, BAR2 + 64'h1c00, 64, BAR_2));
      void'(env.read(s, BAR2 + 64'h1c00, 64, BAR_2));
      env.reg_write(s, REG_CTRL, 32'h17);
      void'(env.write(s, BAR2 + 64'h1c00, 64, BAR_2));
      env.reg_write(s, REG_BAR2_LIMIT, 32'h0010_0000);
    end
    env.drain();
  endtask

  // Posted throughput and latency at link rate with backpressure
  task test_perf();
    localparam int unsigned WRITES = 2475;
    localparam real OFFER_NS = 8.08 * 2.222;
    bn_pred sent[2][$];
    realtime start;
    realtime span;
    real ratio;
    setup(1'b0);
    for (int s = 0; s < 2; s++) begin
      env.ctrl[s].tx_ready_pct = '{80, 80, 80};
      env.sb.period_ns[s] = env.ctrl[s].period_ns;
      env.sb.latency_max[s] = 0.0;
    end
    say($sformatf("offering %0d writes of 256 bytes each way, one per %.2f ns", WRITES, OFFER_NS));
    start = $realtime + 20.0;
    for (int k = 0; k < WRITES; k++) begin
      for (int s = 0; s < 2; s++) begin
        bn_pred pred;
        pred = env.write(s, BAR2 + off(256 * (k & (2048 - 1))), 256, BAR_2, k + 1);
        pred.request.t_release = start + OFFER_NS * k;
        sent[s].push_back(pred);
      end
    end
    for (int k = 0; k < 8; k++) begin
      cycles(2500);
      say($sformatf("progress %0d of %0d writes out at side B", env.sb.delivered_p[0], WRITES));
    end
    env.drain(40000);
    for (int s = 0; s < 2; s++) begin
      span  = sent[s][WRITES-1].t_out - sent[s][0].request.t_enter + 4.0 * env.ctrl[1-s].period_ns;
      ratio = (OFFER_NS * WRITES) / span;
      $display("MEASURE %s direction %s throughput %.2f %% of offered (target 99 %%)",
               env.test_name, s == 0 ? "A to B" : "B to A", 100.0 * ratio);
      $display("MEASURE %s direction %s worst posted latency %.1f egress cycles (target 24)",
               env.test_name, s == 0 ? "A to B" : "B to A", env.sb.latency_max[1-s]);
      env.check(ratio >= 0.99, "posted throughput reaches 99 % of offered");
      env.check(env.sb.latency_max[1-s] <= 24.0, "posted latency within 24 egress cycles");
    end
  endtask

  // Credit limits at their largest legal values and a slow credit return
  task test_credits();
    setup(1'b0);
    say("2048 posted data credits advertised at side B");
    env.ctrl[1].cred_adv[1] = 2048;
    env.ctrl[1].cred_adv[0] = 128;
    env.ctrl[0].cred_adv[0] = 2;
    env.ctrl[0].cred_adv[1] = 40;
    env.ctrl[0].cred_delay  = 200;
    cycles(10);
    for (int k = 0; k < 16; k++) begin
      void'(env.write(0, BAR2 + off(512 * k), 512, BAR_2));
      void'(env.write(1, BAR2 + off(512 * k), 512, BAR_2));
    end
    say("side A returns credits slowly, two headers at a time");
    env.drain();
  endtask

  // Single-beat TLPs back to back against a few header credits
  task test_credit_tight();
    setup();
    say("side B advertises 3 posted and 2 non-posted header credits, returned late");
    env.ctrl[1].cred_adv[0] = 3;
    env.ctrl[1].cred_adv[2] = 2;
    env.ctrl[1].cred_delay = 40;
    cycles(10, 1);
    for (int k = 0; k < 48; k++) begin
      void'(env.write(0, BAR2 + off(64 * k), 4, BAR_2));
      if (k % 3 == 0) void'(env.read(0, BAR2 + off(32'h8000 + 64 * k), 4, BAR_2));
    end
    env.drain();
    say("the same with the header credits of side B returned at once");
    env.ctrl[1].cred_delay = 1;
    for (int k = 0; k < 48; k++) void'(env.write(0, BAR2 + off(64 * k), 4, BAR_2));
    env.drain();
    env.ctrl[1].cred_adv[0] = 64;
    env.ctrl[1].cred_adv[2] = 64;
    env.ctrl[1].cred_delay = 20;
    env.check(env.sb.pending() == 0, "every TLP left within the advertised credits");
  endtask

  // Round robin between a stream of one-beat writes and a read that has the last
  // non-posted header credit. The read waits on its channel ready, so it is ready to
  // start from the cycle after that ready rises, and at most one write may start first.
  task test_rr_np_credit();
    int unsigned p_before;
    int unsigned worst;
    int unsigned waited;
    int unsigned p_out;
    int unsigned np_out;
    bit ready_seen;
    bit np_started;
    setup();
    say("side B advertises one non-posted header credit and holds its NP ready low");
    env.ctrl[1].cred_adv[2] = 1;
    worst = 0;
    for (int round = 0; round < 12; round++) begin
      env.ctrl[1].tx_ready_pct[1] = 0;
      np_out = env.ctrl[1].tx_first[CLS_NP];
      void'(env.read(0, BAR2 + off(32'h8000 + 64 * round), 4, BAR_2));
      for (int k = 0; k < 96; k++) void'(env.write(0, BAR2 + off(64 * k), 4, BAR_2));

      // Open the NP ready once the writes stream out of side B, at a different phase each round
      p_out  = env.ctrl[1].tx_first[CLS_P];
      waited = 0;
      while (env.ctrl[1].tx_first[CLS_P] < p_out + 24 + round % 6 && waited < 3000) begin
        cycles(1, 1);
        waited++;
      end
      env.check(env.ctrl[1].tx_first[CLS_P] >= p_out + 24, "writes stream out of side B");
      env.ctrl[1].tx_ready_pct[1] = 100;

      // Count the writes that start between the ready rising and the read starting
      ready_seen = 1'b0;
      np_started = 1'b0;
      p_before = 0;
      waited = 0;
      while (!np_started && waited < 400) begin
        @(posedge env.ctrl[1].vif.clk);
        waited++;
        if (ready_seen && env.ctrl[1].vif.tx_sop && env.ctrl[1].vif.tx_p_valid
            && env.ctrl[1].vif.tx_p_ready)
          p_before++;
        if (ready_seen && env.ctrl[1].vif.tx_sop && env.ctrl[1].vif.tx_np_valid
            && env.ctrl[1].vif.tx_np_ready)
          np_started = 1'b1;
        if (env.ctrl[1].vif.tx_np_ready) ready_seen = 1'b1;
      end
      env.check(np_started, $sformatf("round %0d: the read started after its ready rose", round));
      env.check(env.ctrl[1].tx_first[CLS_NP] <= np_out + 1, "one read left per round");
      say($sformatf("round %0d: %0d writes started between the NP ready rising and the read",
                    round, p_before));
      if (p_before > worst) worst = p_before;
      env.drain();
    end
    env.check(worst <= 1, $sformatf(
              "at most one write starts ahead of a read that is ready to start (worst %0d)",
              worst));
    env.ctrl[1].cred_adv[2] = 64;
    env.ctrl[1].tx_ready_pct[1] = 100;
    env.check(env.sb.pending() == 0, "every write and read arrived");
  endtask

  // Completions made by the bridge queued behind a low completion ready, then sent back to back
  task test_gen_burst();
    setup();
    env.reg_write(0, REG_BAR2_LIMIT, 32'h0000_8000);
    env.drain();
    for (int round = 0; round < 4; round++) begin
      say($sformatf("UR completions and register reads held at side A, round %0d", round));
      env.ctrl[0].tx_ready_pct[2] = 0;
      for (int k = 0; k < 3; k++) begin
        void'(env.read(0, BAR2 + off(32'h8000 + 64 * k), 64, BAR_2));
        void'(env.reg_read(0, REG_SPAD + 13'(4 * ((round + k) % 8))));
        void'(env.read(0, BAR2 + off(64 * k), 64, BAR_2, 16'h4321));
      end
      cycles(300, 0);
      env.ctrl[0].tx_ready_pct[2] = (round % 2 == 0) ? 100 : 60;
      env.drain();
    end
    env.ctrl[0].tx_ready_pct[2] = 100;
    env.reg_write(0, REG_BAR2_LIMIT, 32'h0010_0000);
    env.drain();
    env.check(env.sb.pending() == 0, "every completion made by the bridge arrived once");
  endtask

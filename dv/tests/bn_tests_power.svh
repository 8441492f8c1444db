// Top-level tests: Power management, L1 and link-down containment
// Included in the body of class bn_tests.

  // Clock enable duty at 10% load and L1 permit
  task test_power();
    localparam int unsigned WRITES = 100;
    int unsigned on_cycles[2][2];
    int unsigned total;
    int unsigned permit_cycles;
    setup(1'b0);
    say("one 256-byte write every 81 cycles, side A to side B");
    for (int k = 0; k < WRITES; k++) void'(env.write(0, BAR2 + off(256 * k), 256, BAR_2));
    for (int k = 0; k < WRITES; k++)
      env.ctrl[0].rx_queue[k].t_release = $realtime + 81.0 * 2.222 * k;
    total = 0;
    on_cycles = '{'{0, 0}, '{0, 0}};
    repeat (81 * WRITES) begin
      @(posedge env.ctrl[0].vif.clk);
      total++;
      for (int s = 0; s < 2; s++) begin
        on_cycles[s][0] += env.ctrl[s].vif.ing_en;
        on_cycles[s][1] += env.ctrl[s].vif.egr_en;
      end
    end
    for (int s = 0; s < 2; s++) begin
      for (int g = 0; g < 2; g++) begin
        $display("MEASURE %s side %s %s enable active %.1f %% of cycles (target under 15 %%)",
                 env.test_name, s == 0 ? "A" : "B", g == 0 ? "ingress" : "egress",
                 100.0 * on_cycles[s][g] / total);
        env.check(on_cycles[s][g] * 100 < 15 * total, "enable duty under 15 % at 10 % load");
      end
    end
    env.drain();
    say("L1 permit after the last TLP toward side B");
    env.ctrl[1].l1_enable = 1'b1;
    void'(env.write(0, BAR2, 256, BAR_2));
    env.drain(2000);
    while (!env.ctrl[1].vif.l1_permit && env.ctrl[1].cycle < env.ctrl[1].tx_last_cycle + 500)
      cycles(1, 1);
    permit_cycles = env.ctrl[1].permit_rise_cycle - env.ctrl[1].tx_last_cycle;
    $display("MEASURE %s L1 permit %0d cycles after the last TLP (target 64)", env.test_name,
             permit_cycles);
    env.check(env.ctrl[1].vif.l1_permit && permit_cycles <= 64, "L1 permit within 64 cycles");
    cycles(100, 1);
    env.check(env.ctrl[1].link == LINK_L1, "side B entered L1");
    say("write and doorbell toward the sleeping side wake it");
    void'(env.write(0, BAR2 + 64'h400, 256, BAR_2));
    env.reg_write(0, REG_PEER_DB_SET, 32'h1);
    env.drain(4000);
    env.check(env.vector_count(1, 0) == 1, "doorbell vector delivered after wake");
    env.ctrl[1].l1_enable = 1'b0;
    cycles(200, 1);
  endtask

  // Link down of side B with reads outstanding
  task test_link_down();
    bn_pred reads[$];
    bn_pred pred;
    logic [31:0] no_data[$];
    logic [HDR_W-1:0] mask;
    int unsigned bytes_before;
    setup();
    env.completer_on[1] = 1'b0;
    bytes_before = env.cpl_bytes_out[0];
    say("reads outstanding at side B when its link goes down");
    for (int k = 0; k < 4; k++) reads.push_back(env.read(0, BAR2 + off(128 * k), 128, BAR_2));
    cycles(300);
    env.check(env.sb.exp_np[1].size() == 0, "reads reached side B");
    mask = '0;
    mask[31:24] = '1;
    mask[63:32] = 32'hffff_efff;
    mask[95:72] = '1;
    mask[23] = 1'b1;
    mask[19] = 1'b1;
    foreach (reads[k]) begin
      pred = new();
      pred.ingress = 0;
      pred.route = ROUTE_GEN_UR;
      pred.request = reads[k].request;
      pred.out = env.model.completion_for(0, reads[k].request, CPL_UR, no_data);
      pred.hdr_mask = mask;
      env.sb.add(pred);
    end
    env.model.side[1].link = LINK_DOWN;
    env.ctrl[1].set_link(LINK_DOWN);
    cycles(100);
    say("traffic toward the down side");
    for (int k = 0; k < 4; k++) begin
      pred = env.write(0, BAR2 + off(256 * k), 256, BAR_2);
      env.check(pred.err_kind == ERR_PEER_DROP, "write toward a down link is dropped");
      void'(env.read(0, BAR2 + off(256 * k), 64, BAR_2));
    end
    env.drain(4000);
    env.check(env.cpl_bytes_out[0] == bytes_before, "no data returned for lost reads");
    say("link returns");
    env.model.side[1].link = LINK_L0;
    env.ctrl[1].set_link(LINK_L0);
    env.completer_on[1] = 1'b1;
    cycles(200);
    for (int k = 0; k < 8; k++) begin
      void'(env.write(0, BAR2 + off(256 * k), 256, BAR_2));
      void'(env.read(0, BAR4 + off(64 * k), 64, BAR_4));
      void'(env.write(1, BAR2 + off(256 * k), 256, BAR_2));
    end
    env.drain();
  endtask

  // No L1 permit while a read of the side's hosts is outstanding
  task test_l1_reads();
    int unsigned permit_cycles;
    int unsigned window;
    setup();
    env.completer_latency[1] = 3000.0;
    say("side A reads from side B, then allows L1");
    for (int k = 0; k < 4; k++) void'(env.read(0, BAR2 + off(256 * k), 256, BAR_2));
    while (env.sb.exp_np[1].size() != 0) cycles(1);
    env.ctrl[0].l1_enable = 1'b1;
    permit_cycles = 0;
    window = 0;
    while (window < 1000) begin
      cycles(1);
      window++;
      permit_cycles += env.ctrl[0].vif.l1_permit;
    end
    env.check(permit_cycles == 0, $sformatf(
              "no L1 permit at side A while its reads are outstanding (%0d cycles)", permit_cycles
              ));
    env.drain();
    while (!env.ctrl[0].vif.l1_permit && env.ctrl[0].cycle < env.ctrl[0].tx_last_cycle + 500)
      cycles(1);
    permit_cycles = env.ctrl[0].permit_rise_cycle - env.ctrl[0].tx_last_cycle;
    $display("MEASURE %s L1 permit %0d cycles after the last completion (target 64)",
             env.test_name, permit_cycles);
    env.check(env.ctrl[0].vif.l1_permit && permit_cycles <= 64,
              "L1 permit within 64 cycles of the last completion");
    cycles(100);
    env.check(env.ctrl[0].link == LINK_L1, "side A entered L1");
    say("a write toward the sleeping side wakes it");
    void'(env.write(1, BAR2 + off(4096), 256, BAR_2));
    env.drain(4000);
    env.ctrl[0].l1_enable = 1'b0;
    cycles(100);
  endtask

  // Link down of side B with completions owed to side A, whose completion ready is low
  task test_down_owed();
    bn_tlp request;
    bn_tlp original;
    int unsigned bridge_tag;
    int unsigned reads_out;
    setup();
    env.completer_on[1] = 1'b0;
    say("reads outstanding at side B, side A holds its completion ready low");
    reads_out = env.ctrl[1].tx_first[CLS_NP];
    for (int k = 0; k < 6; k++) void'(env.read(0, BAR2 + off(256 * k), 128, BAR_2));
    wait_tx(1, CLS_NP, reads_out + 6);
    cycles(20, 1);
    env.check(env.held_reads[1].size() == 6, "six reads reached side B");
    env.ctrl[0].tx_ready_pct[2] = 0;

    // Every flushed read is owed a UR completion
    while (env.held_reads[1].size() > 0) begin
      request = env.held_reads[1].pop_front();
      bridge_tag = int'(hdr_req_tag(request.hdr));
      original = env.model.read_by_tag[1][bridge_tag];
      env.model.read_by_tag[1].delete(bridge_tag);
      env.expect_owed(0, original, CPL_UR);
    end
    say("side B link down, then back");
    env.model.side[1].link = LINK_DOWN;
    env.ctrl[1].set_link(LINK_DOWN);
    cycles(300, 1);
    env.model.side[1].link = LINK_L0;
    env.ctrl[1].set_link(LINK_L0);
    env.completer_on[1] = 1'b1;
    cycles(100, 1);

    say("new reads from side A while the owed completions wait");
    for (int k = 0; k < 4; k++) void'(env.read(0, BAR2 + off(32'h4000 + 256 * k), 128, BAR_2));
    cycles(1000);
    env.ctrl[0].tx_ready_pct[2] = 100;
    env.drain(10000);
    env.check(env.sb.pending() == 0, "owed and new completions all arrived");
  endtask

  // Doorbell, write and completion toward side B at every offset through its L1 entry
  task test_l1_doorbell();
    int unsigned vectors_before;
    int unsigned waited;
    int unsigned cpls_out;
    bit l1_seen;
    setup();

    // Lengthen the handshake so that a completion can arrive inside it
    env.ctrl[1].l1_entry_delay = 48;
    env.completer_latency[0]   = 10.0;
    for (int d = 0; d <= 48; d += 3) begin
      say($sformatf("doorbell, write and read %0d cycles into side B's L1 entry", d));
      env.ctrl[1].l1_enable = 1'b1;
      waited = 0;
      while (!env.ctrl[1].l1_entering && env.ctrl[1].link == LINK_L0 && waited < 2000) begin
        cycles(1, 1);
        waited++;
      end
      env.check(env.ctrl[1].l1_entering, "side B started its L1 entry");
      cycles(d, 1);
      vectors_before = env.vector_count(1, 3);
      cpls_out = env.ctrl[1].tx_first[CLS_CPL];
      void'(env.read(1, BAR2 + off(64 * d), 64, BAR_2));
      void'(env.write(0, BAR2 + off(512 * d), 256, BAR_2));
      env.reg_write(0, REG_PEER_DB_SET, 32'h0000_0008);
      waited  = 0;
      l1_seen = 1'b0;
      while ((env.vector_count(
          1, 3
      ) == vectors_before || env.ctrl[1].tx_first[CLS_CPL] == cpls_out) && waited < 3000) begin
        cycles(1, 1);
        waited++;
        if (env.ctrl[1].link == LINK_L1) l1_seen = 1'b1;
      end
      env.check(env.vector_count(1, 3) == vectors_before + 1, $sformatf(
                "doorbell vector delivered %0d cycles later, L1 %0s",
                waited,
                l1_seen ? "entered" : "not entered"
                ));
      env.check(env.ctrl[1].tx_first[CLS_CPL] == cpls_out + 1, "completion delivered");
      env.ctrl[1].l1_enable = 1'b0;
      env.drain(4000);
      env.reg_write(1, REG_DB_STATUS, 32'h0000_0008);
      env.drain();
    end
    env.ctrl[1].l1_entry_delay = 16;
    env.completer_latency[0]   = 200.0;
  endtask

  // Idle gaps of every length between TLPs on every channel
  task test_idle_gaps();
    realtime start;
    real period;
    setup();
    period = env.ctrl[0].period_ns;
    env.completer_split[0] = 64;
    env.completer_latency[0] = 100.0;
    for (int gap = 0; gap <= 40; gap++) begin
      say($sformatf("gap of %0d cycles", gap));
      env.completer_gap[0] = period * real'(gap + 1);
      start = $realtime + 5.0 * period;
      for (int k = 0; k < 4; k++) begin
        bn_pred pred;
        pred = env.write(0, BAR2 + off(512 * k), 64, BAR_2);
        pred.request.t_release = start + period * real'((2 * k) * (gap + 1));
        pred = env.read(0, BAR2 + off(32'h8000 + 128 * k), 64, BAR_2);
        pred.request.t_release = start + period * real'((2 * k + 1) * (gap + 1));
      end
      void'(env.read(1, BAR2 + off(32'h1000 * (gap % 8)), 256, BAR_2));
      env.drain(4000);
    end
  endtask

  // Send one write and one read per spacing from side s, each predicted when it is due
  task offer_load(int s, realtime start, int unsigned periods, int unsigned spacing,
                  int unsigned offset, int unsigned read_offset);
    real period;
    period = env.ctrl[s].period_ns;
    for (int k = 0; k < periods; k++) begin
      while ($realtime < start + period * real'(k * spacing + offset)) cycles(1, s);
      void'(env.write(s, BAR2 + off(256 * (k % 64)), 256, BAR_2, 700 + 2 * k + s));
      while ($realtime < start + period * real'(k * spacing + offset + read_offset)) cycles(1, s);
      void'(env.read(s, BAR2 + off(32'h8000 + 512 * (k % 32)), 512, BAR_2));
    end
  endtask

  // Clock enable duty at 10% load both ways, with writes and reads mixed
  task test_power_mixed();
    localparam int unsigned PERIODS = 90;
    localparam int unsigned SPACING = 243;
    localparam int unsigned SIDE_OFFSET = 121;
    localparam int unsigned READ_OFFSET = 60;
    int unsigned on_cycles[2][2];
    int unsigned total;
    int unsigned permit_cycles;
    int unsigned waited;
    realtime start;
    real period;
    setup();
    period = env.ctrl[0].period_ns;

    // Each side sends one 256-byte write and one 512-byte read per spacing, so each direction
    // carries 768 bytes of payload per 243 cycles, 10% of the link payload rate
    say($sformatf("%0d periods of %0d cycles, each side one 256-byte write and one 512-byte read",
                  PERIODS, SPACING));
    start = $realtime + 10.0 * period;
    total = 0;
    on_cycles = '{'{0, 0}, '{0, 0}};
    fork
      offer_load(0, start, PERIODS, SPACING, 0, READ_OFFSET);
      offer_load(1, start, PERIODS, SPACING, SIDE_OFFSET, READ_OFFSET);
      begin
        while ($realtime < start) cycles(1);
        repeat (PERIODS * SPACING) begin
          @(posedge env.ctrl[0].vif.clk);
          total++;
          for (int s = 0; s < 2; s++) begin
            on_cycles[s][0] += env.ctrl[s].vif.ing_en;
            on_cycles[s][1] += env.ctrl[s].vif.egr_en;
          end
          if (total % 5000 == 0)
            say($sformatf("%0d cycles, %0d and %0d TLPs taken at A and B", total,
                          env.ctrl[0].rx_taken, env.ctrl[1].rx_taken));
        end
      end
    join
    for (int s = 0; s < 2; s++) begin
      for (int g = 0; g < 2; g++) begin
        string group;
        if (g == 0) group = "ingress";
        else group = "egress";
        $display("MEASURE %s side %s %s enable active %.1f %% of cycles (target under 15 %%)",
                 env.test_name, s == 0 ? "A" : "B", group, 100.0 * on_cycles[s][g] / total);
        env.check(on_cycles[s][g] * 100 < 15 * total, $sformatf(
                  "side %s %s enable duty under 15 %% at 10 %% load both ways", s == 0 ? "A" : "B",
                  group));
      end
    end

    // Both sides go idle. A side stays busy until the completions of the reads issued on its
    // own link are taken at its receive port, so the permit is timed from the later of that
    // and its last transmitted TLP.
    env.drain();
    for (int s = 0; s < 2; s++) begin
      string name;
      int unsigned idle_from;
      name = s == 0 ? "A" : "B";
      idle_from = env.ctrl[s].tx_last_cycle;
      if (env.ctrl[s].rx_cur != null && env.ctrl[s].rx_cur.is_cpl()
          && env.ctrl[s].rx_cur.enter_cycle > idle_from)
        idle_from = env.ctrl[s].rx_cur.enter_cycle;
      waited = 0;
      while (!(env.ctrl[s].vif.l1_permit && env.ctrl[s].permit_rise_cycle > idle_from)
             && waited < 500) begin
        cycles(1, s);
        waited++;
      end
      permit_cycles = env.ctrl[s].permit_rise_cycle - idle_from;
      $display("MEASURE %s side %s L1 permit %0d cycles after the last TLP toward it (target 64)",
               env.test_name, name, permit_cycles);
      say($sformatf("side %s last transmitted TLP at cycle %0d, last completion received at cycle %0d",
                    name, env.ctrl[s].tx_last_cycle, idle_from));
      env.check(env.ctrl[s].vif.l1_permit && env.ctrl[s].permit_rise_cycle > idle_from
                && permit_cycles <= 64, $sformatf("side %s L1 permit within 64 cycles", name));
    end
  endtask

  // Link down of side B with reads outstanding and queued and writes queued toward it,
  // timing the delivery of the owed completions at side A
  task test_down_drain();
    localparam int unsigned ISSUED = 40;
    localparam int unsigned QUEUED = 3;
    localparam int unsigned LOCAL_BOUND = 16 + 8 + 16 + 8 + 8 + 16;
    bn_tlp request;
    bn_tlp original;
    bn_pred pred;
    int unsigned bridge_tag;
    int unsigned reads_out;
    int unsigned cpls_before;
    int unsigned start_cycle;
    int unsigned delivery;
    int unsigned bound;
    int unsigned waited;
    setup();
    bound = 32768 / 64 + env.model.num_tags + 8 + 32;
    env.reg_write(1, REG_CNT_PEER_DROP, 0);
    env.drain();
    env.completer_on[1] = 1'b0;

    say($sformatf("%0d reads of 512 bytes outstanding on side B's link", ISSUED));
    reads_out = env.ctrl[1].tx_first[CLS_NP];
    for (int k = 0; k < ISSUED; k++) void'(env.read(0, BAR2 + off(512 * k), 512, BAR_2));
    wait_tx(1, CLS_NP, reads_out + ISSUED, 8000);
    cycles(20, 1);
    env.check(env.held_reads[1].size() == ISSUED, $sformatf("%0d reads reached side B",
                                                            env.held_reads[1].size()));
    while (env.held_reads[1].size() > 0) begin
      request = env.held_reads[1].pop_front();
      bridge_tag = int'(hdr_req_tag(request.hdr));
      original = env.model.read_by_tag[1][bridge_tag];
      env.model.read_by_tag[1].delete(bridge_tag);
      env.expect_owed(0, original, CPL_UR);
    end

    say($sformatf("%0d writes and %0d reads queued toward side B behind closed readies", QUEUED,
                  QUEUED));
    env.ctrl[1].tx_ready_pct = '{0, 0, 100};
    for (int k = 0; k < QUEUED; k++) begin
      void'(env.write(0, BAR2 + off(32'h8000 + 256 * k), 256, BAR_2));
      void'(env.read(0, BAR2 + off(32'hA000 + 256 * k), 256, BAR_2));
    end
    cycles(300, 1);
    env.check(env.ctrl[0].rx_idle() && env.sb.exp_p[1].size() == QUEUED
              && env.sb.exp_np[1].size() == QUEUED,
              "side A took the writes and reads, and they wait toward side B");

    // Queued writes are discarded and counted, queued reads are owed a UR completion
    env.sb.exp_p[1].delete();
    env.model.p_count[0] -= QUEUED;
    while (env.sb.exp_np[1].size() > 0) begin
      pred = env.sb.exp_np[1].pop_front();
      env.expect_owed(0, pred.request, CPL_UR);
    end

    say("side B link down");
    cpls_before = env.ctrl[0].tx_first[CLS_CPL];
    start_cycle = env.ctrl[0].cycle;
    env.model.side[1].link = LINK_DOWN;
    env.ctrl[1].set_link(LINK_DOWN);
    waited = 0;
    while (env.ctrl[0].tx_first[CLS_CPL] - cpls_before < ISSUED + QUEUED && waited < 5000) begin
      cycles(1, 0);
      waited++;
    end
    delivery = env.ctrl[0].tx_last_cycle - start_cycle;
    $display(
        "MEASURE %s owed completions delivered %0d side A cycles after side B's link went down (bound %0d plus local containment %0d)",
        env.test_name, delivery, bound, LOCAL_BOUND);
    env.check(env.ctrl[0].tx_first[CLS_CPL] - cpls_before == ISSUED + QUEUED, $sformatf(
              "%0d of %0d owed completions delivered", env.ctrl[0].tx_first[CLS_CPL] - cpls_before,
              ISSUED + QUEUED));
    env.check(delivery <= bound + LOCAL_BOUND, "owed completions delivered within the bound");
    env.drain(2000);

    say("link returns");
    env.model.side[1].link = LINK_L0;
    env.ctrl[1].set_link(LINK_L0);
    env.ctrl[1].tx_ready_pct = '{100, 100, 100};
    env.completer_on[1] = 1'b1;
    cycles(200, 1);
    void'(env.reg_read_expect(1, REG_CNT_PEER_DROP, QUEUED));
    env.drain();
    env.check(env.last_reg_value(1) == QUEUED, $sformatf(
              "CNT_PEER_DROP of side B counts the %0d discarded writes (%0d)", QUEUED,
              env.last_reg_value(1)));
    env.sb.delivered_p[0] = env.model.p_count[0];
    for (int k = 0; k < 8; k++) begin
      void'(env.write(0, BAR2 + off(256 * k), 256, BAR_2));
      void'(env.read(0, BAR4 + off(64 * k), 64, BAR_4));
    end
    env.drain();
    env.check(env.sb.pending() == 0, "traffic after the link returned is exact");
  endtask

  // Doorbell, write and completion toward a side at every cycle offset of its L1 entry
  task test_l1_every_offset();
    int unsigned vectors_before;
    int unsigned cpls_out;
    int unsigned waited;
    int unsigned entered;
    bit l1_seen;
    int x;
    int y;
    setup();
    entered = 0;
    for (int round = 0; round < 2; round++) begin
      x = 1 - round;
      y = round;
      env.ctrl[x].l1_entry_delay = 48;
      env.completer_latency[y] = 10.0;
      for (int d = 0; d <= 48; d++) begin
        say($sformatf("doorbell, write and read %0d cycles into side %0d's L1 entry", d, x));
        env.ctrl[x].l1_enable = 1'b1;
        waited = 0;
        while (!env.ctrl[x].l1_entering && env.ctrl[x].link == LINK_L0 && waited < 2000) begin
          cycles(1, x);
          waited++;
        end
        env.check(env.ctrl[x].l1_entering, $sformatf("side %0d started its L1 entry", x));
        cycles(d, x);
        vectors_before = env.vector_count(x, 6);
        cpls_out = env.ctrl[x].tx_first[CLS_CPL];
        void'(env.read(x, BAR2 + off(64 * d), 64, BAR_2));
        void'(env.write(y, BAR2 + off(512 * d), 256, BAR_2));
        env.reg_write(y, REG_PEER_DB_SET, 32'h0000_0040);
        waited  = 0;
        l1_seen = 1'b0;
        while ((env.vector_count(x, 6) == vectors_before
                || env.ctrl[x].tx_first[CLS_CPL] == cpls_out) && waited < 3000) begin
          cycles(1, x);
          waited++;
          if (env.ctrl[x].link == LINK_L1) l1_seen = 1'b1;
        end
        if (l1_seen) entered++;
        env.check(env.vector_count(x, 6) == vectors_before + 1 &&
                  env.ctrl[x].tx_first[CLS_CPL] == cpls_out + 1, $sformatf(
                  "doorbell vector and completion delivered to side %0d, %0d cycles later", x,
                  waited));
        env.ctrl[x].l1_enable = 1'b0;
        env.drain(4000);
        env.reg_write(x, REG_DB_STATUS, 32'h0000_0040);
        env.drain();
      end
      env.ctrl[x].l1_entry_delay = 16;
      env.completer_latency[y] = 200.0;
    end
    say($sformatf("the link reached L1 with work pending at %0d of 98 offsets", entered));
  endtask

  // L1 permit of side B while side A is held in reset
  task test_l1_peer_reset();
    int unsigned waited;
    setup(1'b0);
    for (int k = 0; k < 8; k++) void'(env.write(0, BAR2 + off(256 * k), 256, BAR_2));
    env.drain();

    say("hold side A in reset while side B is idle");
    env.sb.lossy = '{1, 1};
    env.ctrl[0].vif.rst_n = 1'b0;
    env.ctrl[0].abort_rx();
    cycles(5, 0);
    env.model.side[0].reset();
    env.model.side[0].in_reset = 1'b1;
    env.ctrl[0].rx_queue.delete();
    waited = 0;
    while (!env.ctrl[1].vif.l1_permit && waited < 400) begin
      cycles(1, 1);
      waited++;
    end
    env.check(env.ctrl[1].vif.l1_permit, $sformatf(
              "side B permits L1 %0d cycles into side A's reset (L1_HYST %0d)", waited,
              env.model.side[1].l1_hyst));
    cycles(200, 1);
    env.check(env.ctrl[1].vif.l1_permit, "side B still permits L1 while side A is in reset");

    say("release side A and check clean traffic");
    env.ctrl[0].vif.rst_n = 1'b1;
    while (env.ctrl[0].vif.rst) cycles(1, 0);
    env.model.side[0].in_reset = 1'b0;
    cycles(200, 0);
    env.sb.flush(0);
    env.sb.flush(1);
    env.sb.lossy = '{0, 0};
    env.configure(0);
    env.drain();
    for (int k = 0; k < 8; k++) begin
      void'(env.write(0, BAR2 + off(512 * k), 512, BAR_2));
      void'(env.write(1, BAR2 + off(512 * k), 512, BAR_2));
    end
    env.drain();
    env.check(env.sb.pending() == 0, "traffic after the reset of side A is exact");
  endtask

  // An idle side raises its L1 permit once L1_HYST idle cycles have passed
  task check_l1_permit(int s);
    int unsigned waited;
    waited = 0;
    while (!env.ctrl[s].vif.l1_permit && waited < 200) begin
      cycles(1, s);
      waited++;
    end
    env.check(env.ctrl[s].vif.l1_permit, $sformatf(
              "idle side %0d permits L1 after %0d more cycles (L1_HYST %0d)", s, waited,
              env.model.side[s].l1_hyst));
  endtask

// Top-level tests: Reads, completions, tags and timeouts
// Included in the body of class bn_tests.

  // Reads of every shape through both windows
  task test_reads();
    int unsigned sizes  [] = '{0, 1, 2, 3, 4, 5, 8, 63, 64, 65, 100, 256, 512, 1000, 4096};
    int unsigned offset;
    setup();
    for (int s = 0; s < 2; s++) begin
      env.completer_split[s]   = 64;
      env.ctrl[s].tx_ready_pct = '{80, 80, 80};
    end
    say("reads of every size, split at 64 bytes");
    foreach (sizes[i]) begin
      for (int s = 0; s < 2; s++) begin
        offset = 8192 * i + $urandom_range(3);
        if (sizes[i] == 4096) offset = 8192 * i;
        void'(env.read(s, BAR2 + off(offset), sizes[i], BAR_2));
        void'(env.read(s, seg_address(s, 3, 64 * i), sizes[i] > 2048 ? 2048 : sizes[i], BAR_4));
      end
    end
    env.drain();
    say("zero-length read as a flush after writes");
    for (int s = 0; s < 2; s++) begin
      env.completer_split[s] = 128;
      for (int k = 0; k < 6; k++) void'(env.write(s, BAR2 + off(512 * k), 512, BAR_2));
      void'(env.read(s, BAR2 + 64'h100, 0, BAR_2));
    end
    env.drain();
    say("reads and writes mixed");
    for (int k = 0; k < 40; k++) begin
      void'(env.write(k % 2, BAR2 + off(256 * k), 256, BAR_2));
      void'(env.read(k % 2, BAR4 + off(128 * k), 128 + 4 * (k % 5), BAR_4));
    end
    env.drain();
  endtask

  // Transmit stalls inside multi-beat writes and completions
  task test_tx_stall();
    int unsigned stalled[2][2];
    bit watching;
    setup();
    for (int s = 0; s < 2; s++) begin
      env.completer_split[s] = 512;
      env.ctrl[s].tx_ready_pct = '{25, 100, 25};
      stalled[s] = '{0, 0};
    end
    watching = 1'b1;

    // Count stalled beats after the first of their TLP at each transmit port
    for (int s = 0; s < 2; s++) begin
      fork
        automatic int side = s;
        while (watching) begin
          @(posedge env.ctrl[side].vif.clk);
          if (env.ctrl[side].vif.tx_p_valid && !env.ctrl[side].vif.tx_p_ready &&
              !env.ctrl[side].vif.tx_sop)
            stalled[side][0]++;
          if (env.ctrl[side].vif.tx_cpl_valid && !env.ctrl[side].vif.tx_cpl_ready &&
              !env.ctrl[side].vif.tx_sop)
            stalled[side][1]++;
        end
      join_none
    end

    say("512 and 256-byte writes and unsplit 512-byte reads both ways, transmit ready at 25%");
    for (int k = 0; k < 24; k++) begin
      for (int s = 0; s < 2; s++) begin
        void'(env.write(s, BAR2 + off(512 * k), (k % 3 == 2) ? 256 : 512, BAR_2, $urandom()));
        void'(env.read(s, BAR2 + off(32'h10000 + 512 * k), 512, BAR_2));
      end
    end
    env.drain();
    watching = 1'b0;

    // Show that beats were held inside TLPs on both streams of both sides
    for (int s = 0; s < 2; s++) begin
      say($sformatf("side %0d: %0d posted and %0d completion beats stalled inside a TLP", s,
                    stalled[s][0], stalled[s][1]));
      env.check(stalled[s][0] > 0, $sformatf("posted stalls inside a TLP at side %0d", s));
      env.check(stalled[s][1] > 0, $sformatf("completion stalls inside a TLP at side %0d", s));
      env.ctrl[s].tx_ready_pct = '{100, 100, 100};
      env.completer_split[s]   = 64;
    end
  endtask

  // Read throughput at 1.5 us completer latency
  task test_read_perf();
    localparam int unsigned READS = 400;
    localparam real LINK_BYTES_PER_NS = 14.25;
    realtime start;
    realtime finish;
    int unsigned bytes_start;
    real ratio;
    setup();
    env.completer_latency[1] = 1500.0;
    env.completer_split[1] = 64;
    env.completer_gap[1] = 64.0 / LINK_BYTES_PER_NS;
    say($sformatf("%0d reads of 512 bytes from side A", READS));
    for (int k = 0; k < READS; k++)
      void'(env.read(0, BAR2 + off(512 * (k & (1024 - 1))), 512, BAR_2));
    while (env.cpl_bytes_out[0] < 512 * 80) cycles(1);
    start = $realtime;
    bytes_start = env.cpl_bytes_out[0];
    while (env.cpl_bytes_out[0] < 512 * (READS - 20)) cycles(1);
    finish = $realtime;
    ratio  = real'(env.cpl_bytes_out[0] - bytes_start) / ((finish - start) * LINK_BYTES_PER_NS);
    $display("MEASURE %s read completion payload %.1f %% of link rate (target 90 %%)",
             env.test_name, 100.0 * ratio);
    env.check(ratio >= 0.90, "reads reach 90 % of the completion payload rate");
    env.drain(40000);
  endtask

  // Every tag busy while a long write burst passes waiting reads
  task test_tags_busy();
    int unsigned burst_start;
    int unsigned reads_out;
    int unsigned waited;
    setup();
    env.completer_latency[1] = 10000.0;
    say("more reads than tags");
    reads_out = env.ctrl[1].tx_first[CLS_NP];
    for (int k = 0; k < env.model.num_tags + 16; k++) begin
      void'(env.read(0, BAR2 + off(64 * k), 64, BAR_2, env.host_rid(0, 1 + k % 2)));
    end
    waited = 0;
    while (env.ctrl[1].tx_first[CLS_NP] - reads_out < env.model.num_tags && waited < 5000) begin
      cycles(1, 1);
      waited++;
    end
    env.check(env.ctrl[1].tx_first[CLS_NP] - reads_out == env.model.num_tags, $sformatf(
              "every tag in use (%0d reads out at side B)", env.ctrl[1].tx_first[CLS_NP] - reads_out
              ));
    say("write burst, then IDO and plain reads, while every tag is in use");
    burst_start = env.model.p_count[0];
    for (int k = 0; k < 300; k++) void'(env.write(0, BAR4 + off(256 * (k & 127)), 256, BAR_4));
    for (int k = 0; k < 8; k++) begin
      bn_tlp tlp;
      tlp = new();
      tlp.make_request(1'b0, BAR2 + 64'h8000 + off(64 * k), 64, env.host_rid(0, 3), env.take_tag(0),
                       BAR_2);
      tlp.set_attr(k % 2 == 0, 1'b0);
      void'(env.send(0, tlp));
    end

    // Count first beats at both ports while the reads wait for tags
    for (int step = 0; step < 6; step++) begin
      int unsigned p_ready_cycles;
      int unsigned p_offered;
      p_ready_cycles = 0;
      p_offered = 0;
      repeat (500) begin
        @(posedge env.ctrl[1].vif.clk);
        p_ready_cycles += env.ctrl[0].vif.rx_p_ready;
        p_offered += env.ctrl[0].vif.rx_p_valid;
      end
      say($sformatf(
          "A receive took P %0d NP %0d, B transmit gave P %0d NP %0d, A P ready %0d and valid %0d of 500 cycles",
          env.ctrl[0].rx_first[CLS_P],
          env.ctrl[0].rx_first[CLS_NP],
          env.ctrl[1].tx_first[CLS_P],
          env.ctrl[1].tx_first[CLS_NP],
          p_ready_cycles,
          p_offered
          ));
    end
    env.check(
        env.sb.delivered_p[0] - burst_start == 300, $sformatf(
        "write burst passed the waiting reads (%0d of 300 out)", env.sb.delivered_p[0] - burst_start
        ));
    env.check(env.ctrl[1].tx_first[CLS_NP] - reads_out == env.model.num_tags,
              "no read left before a tag was freed");
    env.drain(60000);
  endtask

  // Requester-ID table rewrite with IDO completions behind queued writes
  task test_rid_rewrite();
    logic [15:0] mover;
    setup();
    mover = env.host_rid(1, 3);
    env.completer_id[1] = mover;
    env.completer_latency[1] = 50.0;
    env.ctrl[0].tx_ready_pct = '{15, 100, 100};
    say("queue writes from the moving requester toward side A");
    for (int k = 0; k < 24; k++) void'(env.write(1, BAR2 + off(256 * k), 256, BAR_2, k + 3, mover));
    env.reg_write(1, REG_RID_TABLE + 13'd12, {16'h0000, mover});
    env.reg_write(1, REG_RID_TABLE + 13'(4 * (env.model.num_rids - 1)), {16'h8000, mover});
    say("side A reads, side B completes with IDO");
    for (int k = 0; k < 8; k++) begin
      bn_tlp tlp;
      tlp = new();
      tlp.make_request(1'b0, BAR2 + 64'h4000 + off(128 * k), 128, env_t::SHARED_RID, env.take_tag(0
                       ), BAR_2);
      tlp.set_attr(1'b1, 1'b0);
      void'(env.send(0, tlp));
    end
    for (int k = 0; k < 24; k++)
      void'(env.write(1, BAR2 + off(256 * k), 256, BAR_2, k + 50, mover));
    env.drain(60000);
  endtask

  // Reset value of CPL_TIMEOUT in a build with the default parameters
  task test_cpl_timeout_reset();
    bn_pred pred;
    logic [31:0] value;

    // Read the register before the configuration writes it
    if (!started) begin
      env.reset_all();
      env.start();
      started = 1'b1;
    end
    for (int s = 0; s < 2; s++) begin
      pred  = env.reg_read(s, REG_CPL_TIMEOUT);
      value = {pred.out.payload[3], pred.out.payload[2], pred.out.payload[1], pred.out.payload[0]};
      env.check(value == 32'h0008_9544, $sformatf(
                "side %0d CPL_TIMEOUT expected at its reset value 0x089544 (model %06x)", s, value
                ));
    end
    env.drain();
  endtask

  function bn_pred ido_read(int s, logic [63:0] address, int unsigned size, logic [15:0] req_id);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b0, address, size, req_id, env.take_tag(s), BAR_2);
    tlp.set_attr(1'b1, 1'b0);
    return env.send(s, tlp);
  endfunction

  // Wait until side y's transmit port has given a number of first beats on a channel
  task wait_tx(int y, bn_class_e cls, int unsigned count, int unsigned max_cycles = 4000);
    int unsigned waited;
    waited = 0;
    while (env.ctrl[y].tx_first[cls] < count && waited < max_cycles) begin
      cycles(1, y);
      waited++;
    end
  endtask

  // A read arriving at every offset around the send of the last posted write
  task test_np_arrival();
    bn_pred pred;
    realtime t0;
    int unsigned reads_out;
    setup();
    for (int d = -24; d <= 8; d++) begin
      say($sformatf("read released %0d cycles from the posted ready at side B", d));
      env.ctrl[1].tx_ready_pct[0] = 0;
      void'(env.write(0, BAR2 + off(64 * (d + 24)), 64, BAR_2));
      cycles(150, 1);
      reads_out = env.ctrl[1].tx_first[CLS_NP];
      t0 = $realtime + 30.0 * env.ctrl[0].period_ns;
      pred = env.read(0, BAR2 + off(8192 + 64 * (d + 24)), 64, BAR_2);
      pred.request.t_release = t0 + real'(d) * env.ctrl[0].period_ns;
      while ($realtime < t0) cycles(1, 1);
      env.ctrl[1].tx_ready_pct[0] = 100;
      wait_tx(1, CLS_NP, reads_out + 1, 2000);
      env.check(env.ctrl[1].tx_first[CLS_NP] == reads_out + 1, $sformatf(
                "read at offset %0d left after the write", d));
      env.drain(4000);
    end
  endtask

  // IDO read and completion behind a write of their ID held at the transmit port
  task test_ido_held();
    logic [15:0] requester;
    bn_tlp tlp;
    int unsigned reads_out;
    int unsigned cpls_out;
    setup();
    for (int round = 0; round < 2; round++) begin
      if (round == 0) begin
        requester = 16'h4321;
        say("requester missing from the table, requester check off");
        env.reg_write(0, REG_CTRL, 32'h07);
      end else begin
        requester = env.host_rid(0, 5);
        say("requester in the table");
        env.reg_write(0, REG_CTRL, 32'h17);
      end
      env.drain();
      env.ctrl[1].tx_ready_pct[0] = 0;
      env.completer_id[0] = requester;
      reads_out = env.ctrl[1].tx_first[CLS_NP];
      cpls_out = env.ctrl[1].tx_first[CLS_CPL];
      void'(env.write(0, BAR2 + off(32'h2000), 512, BAR_2, 21 + round, requester));

      // Side B reads from side A, whose completer answers with IDO and the writer's ID
      tlp = new();
      tlp.make_request(1'b0, BAR2 + off(32'h3000), 64, env_t::SHARED_RID, env.take_tag(1), BAR_2);
      tlp.set_attr(1'b1, 1'b0);
      void'(env.send(1, tlp));
      cycles(100, 1);
      void'(ido_read(0, BAR2 + off(32'h2800), 64, requester));
      cycles(600, 1);
      env.check(env.ctrl[1].tx_first[CLS_NP] == reads_out,
                "IDO read waits for the held write of its requester");
      env.check(env.ctrl[1].tx_first[CLS_CPL] == cpls_out,
                "IDO completion waits for the held write of its completer ID");
      env.ctrl[1].tx_ready_pct[0] = 100;
      env.drain();
      env.check(
          env.ctrl[1].tx_first[CLS_NP] == reads_out + 1 &&
                env.ctrl[1].tx_first[CLS_CPL] == cpls_out + 1,
          "read and completion left once the write was sent");
    end
    env.completer_id[0] = 16'h0900;
  endtask

  // Small writes of one ID fill the posted queue, then an IDO read of that ID
  task test_ido_fill();
    logic [15:0] requester;
    int unsigned reads_out;
    setup();
    requester = env.host_rid(0, 6);
    for (int round = 0; round < 3; round++) begin
      say($sformatf("one-dword writes behind transmit backpressure, round %0d", round));
      env.ctrl[1].tx_ready_pct[0] = (round == 0) ? 0 : 10 * round;
      reads_out = env.ctrl[1].tx_first[CLS_NP];
      for (int k = 0; k < 48; k++)
      void'(env.write(0, BAR2 + off(32'h4000 + 4 * k), 4, BAR_2, k + 1, requester));
      void'(ido_read(0, BAR2 + off(32'h5000), 64, requester));
      if (round == 0) begin
        cycles(400, 1);
        env.check(env.ctrl[1].tx_first[CLS_NP] == reads_out,
                  "IDO read waits while the writes of its requester are held");
      end
      cycles(200, 1);
      env.ctrl[1].tx_ready_pct[0] = 100;
      env.drain();
    end
  endtask

  // Completions for a requester whose link went down and came back
  task test_split_down();
    bn_tlp tlp;
    bn_tlp request;
    bn_tlp parts[$];
    bn_tlp late[$];
    logic [9:0] tag;
    int unsigned bridge_tag;
    setup();
    env.completer_on[1] = 1'b0;
    env.completer_split[1] = 64;

    say("split completion whose last part arrives after side A's link went down");
    void'(env.read(0, BAR2 + off(32'h1000), 256, BAR_2));
    wait_tx(1, CLS_NP, env.ctrl[1].tx_first[CLS_NP] + 1);
    cycles(20, 1);
    env.check(env.held_reads[1].size() == 1, "read reached side B");
    request = env.held_reads[1].pop_front();
    bridge_tag = int'(hdr_req_tag(request.hdr));
    env.completion_parts(1, request, parts);
    for (int i = 0; i + 1 < parts.size(); i++) void'(env.send(1, parts[i]));
    env.drain(3000);
    env.model.side[0].link = LINK_DOWN;
    env.ctrl[0].set_link(LINK_DOWN);
    env.model.read_by_tag[1].delete(bridge_tag);
    env.model.orphaned[1][bridge_tag] = 1'b1;
    cycles(100, 1);
    void'(env.send(1, parts[parts.size()-1]));
    cycles(300, 1);
    env.model.side[0].link = LINK_L0;
    env.ctrl[0].set_link(LINK_L0);
    cycles(300);
    env.drain(3000);
    env.model.orphaned[1].delete(bridge_tag);

    say("late completion after side A went down and came back, its tag reused");
    tag = 10'h2a;
    tlp = new();
    tlp.make_request(1'b0, BAR2 + off(32'h1400), 128, env_t::SHARED_RID, tag, BAR_2);
    void'(env.send(0, tlp));
    wait_tx(1, CLS_NP, env.ctrl[1].tx_first[CLS_NP] + 1);
    cycles(20, 1);
    request = env.held_reads[1].pop_front();
    bridge_tag = int'(hdr_req_tag(request.hdr));
    late.delete();
    env.completion_parts(1, request, late);
    env.model.side[0].link = LINK_DOWN;
    env.ctrl[0].set_link(LINK_DOWN);
    env.model.read_by_tag[1].delete(bridge_tag);
    env.model.orphaned[1][bridge_tag] = 1'b1;
    cycles(200);
    env.model.side[0].link = LINK_L0;
    env.ctrl[0].set_link(LINK_L0);
    cycles(200);
    env.completer_on[1] = 1'b1;
    tlp = new();
    tlp.make_request(1'b0, BAR2 + off(32'h1800), 128, env_t::SHARED_RID, tag, BAR_2);
    void'(env.send(0, tlp));
    cycles(50);
    foreach (late[i]) void'(env.send(1, late[i]));
    env.drain(4000);
    env.model.orphaned[1].delete(bridge_tag);
  endtask

  // Completion timeout on every tag, late completions, then normal reads
  task test_cpl_timeout();
    localparam int unsigned TICK = 64;
    bn_tlp request;
    bn_tlp original;
    bn_tlp parts[$];
    int unsigned tags;
    int unsigned reads_out;
    int unsigned bridge_tag;
    setup();
    tags = env.model.num_tags;
    for (int s = 0; s < 2; s++) begin
      env.reg_write(s, REG_CPL_TIMEOUT, TICK);
      env.reg_write(s, REG_CNT_TIMEOUT, 0);
      env.reg_write(s, REG_CNT_UNEXP_CPL, 0);
    end
    env.drain();
    env.completer_on[1] = 1'b0;
    env.sb.optional_err[1][ERR_CPL_TIMEOUT] = 1'b1;

    say($sformatf("%0d reads that side B never completes", tags));
    reads_out = env.ctrl[1].tx_first[CLS_NP];
    for (int k = 0; k < tags; k++) void'(env.read(0, BAR2 + off(64 * k), 64, BAR_2));
    wait_tx(1, CLS_NP, reads_out + tags);
    cycles(20, 1);
    env.check(env.held_reads[1].size() == tags, $sformatf(
              "%0d reads reached side B", env.held_reads[1].size()));
    foreach (env.held_reads[1][i]) begin
      bridge_tag = int'(hdr_req_tag(env.held_reads[1][i].hdr));
      original   = env.model.read_by_tag[1][bridge_tag];
      env.expect_owed(0, original, CPL_CA);
      env.model.read_by_tag[1].delete(bridge_tag);
    end
    env.drain(9 * 8 * TICK);

    say("late completions meet quarantined tags");
    for (int i = 0; i < 4 && env.held_reads[1].size() > 0; i++) begin
      request = env.held_reads[1].pop_front();
      parts.delete();
      env.completion_parts(1, request, parts);
      void'(env.send(1, parts[0]));
    end
    env.held_reads[1].delete();
    env.drain(2000);
    void'(env.reg_read_expect(1, REG_CNT_TIMEOUT, tags));
    env.drain();
    env.check(env.last_reg_value(1) == tags, $sformatf(
              "CNT_TIMEOUT counts %0d timeouts (%0d reported)",
              env.last_reg_value(
                  1
              ),
              env.sb.optional_seen[1]
              ));
    void'(env.reg_read_expect(1, REG_CNT_UNEXP_CPL, 4));
    env.drain();
    env.check(env.last_reg_value(1) == 4, "CNT_UNEXP_CPL counts the 4 late completions");
    env.sb.optional_err[1].delete();

    say("reads after the quarantine ends");
    cycles(10 * 8 * TICK, 1);
    env.completer_on[1] = 1'b1;
    for (int s = 0; s < 2; s++) env.reg_write(s, REG_CPL_TIMEOUT, 32'(CPL_TIMEOUT_RESET_DEFAULT));
    for (int k = 0; k < tags + 8; k++) void'(env.read(0, BAR2 + off(128 * k), 128, BAR_2));
    env.drain(20000);
  endtask

  // Failed and unaligned reads, then a burst that needs every tag and line
  task test_read_leak();
    int unsigned size;
    int unsigned offset;
    setup();
    say("reads refused, malformed, unaligned and of zero length");
    env.set_seg(0, 7, env.seg_base(0, 7), 1'b0);
    for (int k = 0; k < 160; k++) begin
      case (k % 4)
        0: void'(env.read(0, seg_address(0, 7, 64 * k), 64, BAR_4));
        1: void'(env.read(0, BAR2 + off(4096 * (k % 16) + 4064), 64, BAR_2));
        2: begin
          size   = 1 + $urandom_range(70);
          offset = 128 * k + $urandom_range(3);
          void'(env.read(0, BAR2 + off(offset), size, BAR_2));
        end
        default: void'(env.read(0, BAR2 + off(128 * k + 1), 0, BAR_2));
      endcase
    end
    env.drain(20000);
    env.set_seg(0, 7, env.seg_base(0, 7), 1'b1);
    say("burst of 512-byte reads");
    for (int k = 0; k < 2 * env.model.num_tags; k++)
      void'(env.read(0, BAR2 + off(512 * k), 512, BAR_2));
    env.drain(40000);
  endtask

  // Completion with RO set passes writes held at the transmit port
  task test_ro_cpl();
    bn_tlp tlp;
    int unsigned cpls_out;
    setup();
    env.drain();
    env.ctrl[1].tx_ready_pct[0] = 0;
    cpls_out = env.ctrl[1].tx_first[CLS_CPL];
    say("writes toward side B held at its transmit port");
    for (int k = 0; k < 2; k++) void'(env.write(0, BAR2 + off(32'h2000 + 256 * k), 256, BAR_2));
    cycles(100, 1);
    say("side B reads side A with RO set, and the completion carries it back");
    tlp = new();
    tlp.make_request(1'b0, BAR2 + off(32'h3000), 64, env_t::SHARED_RID, env.take_tag(1), BAR_2);
    tlp.set_attr(1'b0, 1'b1);
    void'(env.send(1, tlp));
    cycles(800, 1);
    env.check(env.ctrl[1].tx_first[CLS_CPL] == cpls_out + 1,
              "RO completion passed the writes held at the transmit port");
    env.ctrl[1].tx_ready_pct[0] = 100;
    env.drain();
  endtask

  // Register read responses and forwarded completions competing for one port
  task test_cpl_reg_mix();
    setup();
    say("side A reads side B while it reads its own registers");
    for (int k = 0; k < 16; k++) void'(env.read(0, BAR2 + off(512 * k), 512, BAR_2));
    cycles(60, 0);
    for (int k = 0; k < 48; k++) begin
      void'(env.reg_read(0, REG_SPAD + 13'(4 * (k % 8))));
      cycles(4, 0);
    end
    env.drain();
  endtask

  // Completions taken at each transmit port while the watch is on
  bit cpl_watch_on = 1'b0;
  bn_tlp cpl_seen[2][$];

  task watch_cpls();
    cpl_watch_on = 1'b1;
    cpl_seen[0].delete();
    cpl_seen[1].delete();
    fork
      watch_cpl_side(0);
      watch_cpl_side(1);
    join_none
  endtask

  task watch_cpl_side(int s);
    bn_tlp last;
    last = env.sb.last_cpl[s];
    while (cpl_watch_on) begin
      @(posedge env.ctrl[s].vif.clk);
      if (env.sb.last_cpl[s] != last) begin
        last = env.sb.last_cpl[s];
        cpl_seen[s].push_back(last);
      end
    end
  endtask

  // Completions with data queued toward side A when its link goes down
  task test_cpl_flush();
    setup();
    say("side A reads side B with its completion ready low");
    env.ctrl[0].tx_ready_pct[2] = 0;
    for (int k = 0; k < 8; k++) void'(env.read(0, BAR2 + off(512 * k), 512, BAR_2));
    cycles(2000, 0);

    say("side A link down with the completions queued toward it");
    env.sb.lossy = '{1, 1};
    env.model.side[0].link = LINK_DOWN;
    env.ctrl[0].set_link(LINK_DOWN);
    cycles(300, 0);
    env.model.side[0].link = LINK_L0;
    env.ctrl[0].set_link(LINK_L0);
    env.ctrl[0].tx_ready_pct[2] = 100;
    cycles(500, 0);
    env.sb.flush(0);
    env.sb.flush(1);
    env.sb.lossy = '{0, 0};

    say("reads and writes after the link returns");
    for (int k = 0; k < 16; k++) begin
      void'(env.read(0, BAR2 + off(32'h8000 + 256 * k), 256 - 4 * (k % 3), BAR_2));
      void'(env.write(0, BAR2 + off(32'h1_0000 + 256 * k), 256, BAR_2));
    end
    env.drain();
    env.check(env.sb.pending() == 0, "completions after the link returned are exact");
  endtask

  // Reads from side A queued toward side B when side A's link goes down
  task test_np_discard();
    setup();
    say("reads from side A wait behind side B's NP ready");
    env.ctrl[1].tx_ready_pct[1] = 0;
    for (int k = 0; k < 12; k++) void'(env.read(0, BAR2 + off(256 * k), 64, BAR_2));
    cycles(400, 0);

    say("side A link down, then side B takes reads again");
    env.sb.lossy = '{1, 1};
    env.model.side[0].link = LINK_DOWN;
    env.ctrl[0].set_link(LINK_DOWN);
    cycles(200, 0);
    env.ctrl[1].tx_ready_pct[1] = 100;
    cycles(2000, 0);
    env.model.side[0].link = LINK_L0;
    env.ctrl[0].set_link(LINK_L0);
    cycles(500, 0);
    env.sb.flush(0);
    env.sb.flush(1);
    env.sb.lossy = '{0, 0};

    say("reads from side A after its link returns, with side B's NP ready low at times");
    env.ctrl[1].tx_ready_pct[1] = 20;
    for (int k = 0; k < 40; k++) void'(env.read(0, BAR2 + off(32'h8000 + 128 * k), 128, BAR_2));
    env.drain();
    env.ctrl[1].tx_ready_pct[1] = 100;
    env.check(env.sb.pending() == 0, "reads after the link returned all completed");
    check_l1_permit(1);
  endtask

  // Single-beat completions queued toward side A when its link goes down, few
  // enough that bn_npt never waits to hand one over
  task test_cpl_flush_short();
    setup();
    say("side A reads side B with its completion ready low");
    env.ctrl[0].tx_ready_pct[2] = 0;
    for (int k = 0; k < 8; k++) void'(env.read(0, BAR2 + off(512 * k), 64, BAR_2));
    cycles(1500, 0);

    say("side A link down with the completions queued toward it");
    env.sb.lossy = '{1, 1};
    env.model.side[0].link = LINK_DOWN;
    env.ctrl[0].set_link(LINK_DOWN);
    cycles(300, 0);
    env.model.side[0].link = LINK_L0;
    env.ctrl[0].set_link(LINK_L0);
    env.ctrl[0].tx_ready_pct[2] = 100;
    cycles(500, 0);
    env.sb.flush(0);
    env.sb.flush(1);
    env.sb.lossy = '{0, 0};

    say("reads after the link returns");
    for (int k = 0; k < 24; k++)
    void'(env.read(0, BAR2 + off(32'h8000 + 256 * k), 64 + 64 * (k % 4), BAR_2));
    env.drain();
    env.check(env.sb.pending() == 0, "completions after the link returned are exact");
  endtask

  // Link of side A down for a few cycles in the middle of a completion toward it
  task test_cpl_glitch();
    int unsigned waited;
    int unsigned round;
    setup();
    env.completer_split[1] = 512;
    round = 0;
    for (int length = 2; length <= 4; length++) begin
      for (int d = 0; d < 8; d++) begin
        say($sformatf("link down for %0d cycles, %0d cycles into a completion", length, d));
        void'(env.read(0, BAR2 + off(512 * round), 512, BAR_2));
        waited = 0;
        while (!(env.ctrl[0].tx_in_tlp && env.ctrl[0].tx_cls == CLS_CPL) && waited < 3000) begin
          cycles(1, 0);
          waited++;
        end
        env.check(env.ctrl[0].tx_in_tlp, "a completion toward side A started");
        cycles(d, 0);
        env.sb.lossy = '{1, 1};
        env.model.side[0].link = LINK_DOWN;
        env.ctrl[0].set_link(LINK_DOWN);

        // The controller discards the partial TLP once its readies are low, which
        // its model leaves to the test
        cycles(2, 0);
        env.ctrl[0].tx_in_tlp = 1'b0;
        cycles(length - 2, 0);
        env.model.side[0].link = LINK_L0;
        env.ctrl[0].set_link(LINK_L0);
        cycles(300, 0);
        env.sb.flush(0);
        env.sb.flush(1);
        env.sb.lossy = '{0, 0};
        void'(env.read(0, BAR2 + off(32'h4_0000 + 512 * round), 256, BAR_2));
        env.drain(4000);
        round++;
      end
    end
    env.check(env.sb.pending() == 0, "every read after a glitch completed");
  endtask

  // Link of side A down for a single cycle in the middle of a completion toward it
  task test_cpl_glitch_short();
    int unsigned waited;
    setup();
    env.completer_split[1] = 512;
    for (int d = 0; d < 8; d++) begin
      say($sformatf("link down for one cycle, %0d cycles into a completion", d));
      void'(env.read(0, BAR2 + off(512 * d), 512, BAR_2));
      waited = 0;
      while (!(env.ctrl[0].tx_in_tlp && env.ctrl[0].tx_cls == CLS_CPL) && waited < 3000) begin
        cycles(1, 0);
        waited++;
      end
      env.check(env.ctrl[0].tx_in_tlp, "a completion toward side A started");
      cycles(d, 0);
      env.sb.lossy = '{1, 1};
      env.model.side[0].link = LINK_DOWN;
      env.ctrl[0].set_link(LINK_DOWN);

      // Step past the controller's own clock edge, then discard the partial TLP
      cycles(1, 0);
      #0.1;
      env.ctrl[0].tx_in_tlp = 1'b0;
      env.model.side[0].link = LINK_L0;
      env.ctrl[0].set_link(LINK_L0);
      cycles(300, 0);
      env.sb.flush(0);
      env.sb.flush(1);
      env.sb.lossy = '{0, 0};
      void'(env.read(0, BAR2 + off(32'h4_0000 + 512 * d), 256, BAR_2));
      env.drain(4000);
    end
    env.check(env.sb.pending() == 0, "every read after a glitch completed");
  endtask

  // Link of side A down for one cycle in the middle of a completion toward it,
  // under completion backpressure and with writes toward side A in flight. The
  // glitch comes at the round's offset into the completion, or earlier if the
  // completion shows a gap between beats.
  task test_cpl_gap_down();
    int unsigned waited;
    int unsigned gaps;
    bit gap;
    setup();
    env.completer_split[1] = 512;
    gaps = 0;
    for (int round = 0; round < 48; round++) begin
      env.ctrl[0].tx_ready_pct[2] = (round % 4 == 0) ? 100 : 25 * (round % 4);
      if (round % 2 == 1)
        for (int k = 0; k < 6; k++) void'(env.write(1, BAR2 + off(256 * k), 256, BAR_2));
      void'(env.read(0, BAR2 + off(512 * round), 512, BAR_2));

      // Wait for the completion toward side A, then for the offset or a gap
      waited = 0;
      while (!(env.ctrl[0].tx_in_tlp && env.ctrl[0].tx_cls == CLS_CPL) && waited < 3000) begin
        cycles(1, 0);
        waited++;
      end
      env.check(env.ctrl[0].tx_in_tlp, $sformatf("round %0d: a completion toward side A started",
                                                 round));
      gap = 1'b0;
      for (int k = 0; k < round % 8 && !gap; k++) begin
        cycles(1, 0);
        gap = env.ctrl[0].tx_in_tlp && env.ctrl[0].tx_cls == CLS_CPL
            && !env.ctrl[0].vif.tx_cpl_valid;
      end
      if (gap) gaps++;

      // Drop the link for one cycle, then discard the partial TLP
      env.sb.lossy = '{1, 1};
      env.model.side[0].link = LINK_DOWN;
      env.ctrl[0].set_link(LINK_DOWN);
      cycles(1, 0);
      #0.1;
      env.ctrl[0].tx_in_tlp = 1'b0;
      env.model.side[0].link = LINK_L0;
      env.ctrl[0].set_link(LINK_L0);
      cycles(300, 0);
      env.sb.flush(0);
      env.sb.flush(1);
      env.sb.lossy = '{0, 0};

      // Check that the port carries clean completions again
      env.ctrl[0].tx_ready_pct[2] = 100;
      void'(env.read(0, BAR2 + off(32'h4_0000 + 512 * round), 256, BAR_2));
      env.drain(4000);
      env.check(env.sb.pending() == 0, $sformatf("round %0d: the read after the glitch completed",
                                                 round));
    end
    say($sformatf("the glitch met a gap between completion beats in %0d of 48 rounds", gaps));
    env.check(env.sb.pending() == 0, "every read completed");
  endtask

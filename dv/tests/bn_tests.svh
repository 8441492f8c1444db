// Top-level tests of the bridge

class bn_tests #(
    parameter int unsigned DATA_W = 512
);
  typedef bn_env#(DATA_W) env_t;
  env_t  env;
  string vectors;
  bit    skip_read_wait;

  localparam logic [63:0] BAR0 = env_t::BAR0_BASE;
  localparam logic [63:0] BAR2 = env_t::BAR2_BASE;
  localparam logic [63:0] BAR4 = env_t::BAR4_BASE;

  function new(env_t test_env);
    env = test_env;
    if (!$value$plusargs("VECTORS=%s", vectors)) vectors = "dv/tests/cases/xlat_vectors.hex";
    skip_read_wait = $test$plusargs("NO_READ_WAIT");
  endfunction

  static function logic [63:0] off(int unsigned value);
    return {32'd0, value};
  endfunction

  function void say(string text);
    $display("[%0t] %s: %s", $time, env.test_name, text);
  endfunction

  task cycles(int unsigned count, int s = 0);
    repeat (count) @(posedge env.ctrl[s].vif.clk);
  endtask

  function logic [63:0] seg_address(int s, int unsigned seg, int unsigned offset);
    return BAR4 + (off(seg) << env.model.seg_log2(s)) + off(offset);
  endfunction

  bit started = 1'b0;

  // Bring the bridge up once per simulation and configure it for each test
  task setup(bit reads = 1'b1);
    if (!started) begin
      env.reset_all();
      env.start();
      started = 1'b1;
    end
    say("configuring both sides");
    env.configure(0);
    env.configure(1);
    env.drain();
    if (reads && !skip_read_wait) env.wait_quarantine();
  endtask

  task run(string name);
    case (name)
      "posted": test_posted();
      "xlat_vectors": test_xlat_vectors();
      "window_end": test_window_end();
      "rid_miss": test_rid_miss();
      "cross_4k": test_cross_4k();
      "poison": test_poison();
      "cfg_b2b": test_cfg_b2b();
      "reset_mid": test_reset_mid();
      "perf": test_perf();
      "reads": test_reads();
      "read_perf": test_read_perf();
      "tags_busy": test_tags_busy();
      "rid_rewrite": test_rid_rewrite();
      "regs": test_regs();
      "power": test_power();
      "link_down": test_link_down();
      "credits": test_credits();
      "l1_reads": test_l1_reads();
      default: env.check(1'b0, {"no test named ", name});
    endcase
  endtask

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

  // Reset of each side in mid-traffic, with an access right after release
  task test_reset_mid();
    bn_pred first_read;
    int x;
    setup(1'b0);
    for (int round = 0; round < 2; round++) begin
      x = round;
      say($sformatf("reset side %0d under traffic", x));
      for (int k = 0; k < 60; k++) begin
        void'(env.write(0, BAR2 + off(512 * (k & (64 - 1))), 512, BAR_2, $urandom()));
        void'(env.write(1, BAR4 + off(256 * (k & (64 - 1))), 256, BAR_4, $urandom()));
      end
      cycles(60, x);
      env.sb.lossy = '{1, 1};
      env.ctrl[x].vif.rst_n = 1'b0;
      env.ctrl[x].abort_rx();
      cycles(5, x);
      env.model.side[x].reset();
      env.ctrl[x].rx_queue.delete();
      first_read = env.reg_read(x, REG_ID);
      cycles(20, x);
      env.ctrl[x].vif.rst_n = 1'b1;
      while (env.ctrl[x].vif.rst) cycles(1, x);
      cycles(1, x);
      env.check(!env.ctrl[x].rx_idle(), "an access is waiting as the reset ends");
      cycles(30, x);
      env.check(!env.sb.exp_cpl[x].exists(bn_scoreboard::cpl_key(first_read.out.hdr)),
                "register read right after the reset completes");
      env.drain(3000);
      env.ctrl[1-x].rx_queue.delete();
      cycles(200, x);
      env.sb.flush(0);
      env.sb.flush(1);
      env.sb.lossy = '{0, 0};
      say("reconfigure and check clean traffic");
      env.configure(x);
      for (int k = 0; k < 20; k++) begin
        void'(env.write(0, BAR2 + off(512 * k), 512, BAR_2, $urandom()));
        void'(env.write(1, BAR2 + off(512 * k), 512, BAR_2, $urandom()));
        void'(env.read(k % 2, BAR4 + off(64 * k), 64, BAR_4));
      end
      env.drain();
      env.check(env.sb.pending() == 0, $sformatf("traffic after reset of side %0d is exact", x));
    end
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
    int unsigned reads_in;
    setup();
    env.completer_latency[1] = 10000.0;
    say("more reads than tags, then a write burst, then IDO and plain reads");
    for (int k = 0; k < env.model.num_tags + 16; k++) begin
      void'(env.read(0, BAR2 + off(64 * k), 64, BAR_2, env.host_rid(0, 1 + k % 2)));
    end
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
    reads_in = env.ctrl[0].rx_taken;
    cycles(3000, 1);
    say($sformatf(
        "%0d writes passed a waiting read at the receive port, %0d TLPs taken",
        env.ctrl[0].rx_passed,
        env.ctrl[0].rx_taken - reads_in
        ));
    env.check(
        env.sb.delivered_p[0] - burst_start == 300, $sformatf(
        "write burst passed the waiting reads (%0d of 300 out)", env.sb.delivered_p[0] - burst_start
        ));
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

  // Doorbells, scratchpads and masks
  task test_regs();
    int unsigned msix_count;
    bn_pred pred;
    setup(1'b0);
    say("register reads on both sides");
    for (int s = 0; s < 2; s++) begin
      void'(env.reg_read(s, REG_ID));
      void'(env.reg_read(s, REG_CAP));
      void'(env.reg_read(s, REG_BAR2_XLAT_LO, 2));
      void'(env.reg_read(s, REG_SEG_TABLE + 13'd8));
      void'(env.reg_read(s, REG_RID_TABLE));
    end
    env.drain();
    say("doorbell after data writes");
    env.ctrl[1].tx_ready_pct = '{40, 100, 100};
    for (int k = 0; k < 12; k++) void'(env.write(0, BAR2 + off(512 * k), 512, BAR_2));
    env.ctrl[1].msix_log.delete();
    env.reg_write(0, REG_PEER_DB_SET, 32'h0000_0008);
    env.drain();
    cycles(100, 1);
    env.check(env.vector_count(1, 3) == 1, "doorbell 3 raised vector 3 once");
    foreach (env.ctrl[1].msix_log[i]) begin
      if (env.ctrl[1].msix_log[i].vector == 3)
        env.check(env.ctrl[1].msix_log[i].p_taken >= 12, $sformatf(
                  "MSI-X after the 12 data writes (%0d taken)", env.ctrl[1].msix_log[i].p_taken));
    end
    void'(env.reg_read(1, REG_DB_STATUS));
    env.reg_write(1, REG_DB_STATUS, 32'h0000_0008);
    void'(env.reg_read(1, REG_DB_STATUS));
    env.drain();
    say("masked doorbell");
    env.ctrl[1].msix_log.delete();
    env.reg_write(1, REG_DB_MASK_SET, 32'h0000_0020);
    env.reg_write(1, REG_VEC_MAP + 13'd20, 32'd9);
    env.drain();
    env.reg_write(0, REG_PEER_DB_SET, 32'h0000_0020);
    env.drain();
    cycles(300, 1);
    env.check(env.vector_count(1, 9) == 0 && env.vector_count(1, 5) == 0,
              "masked doorbell raises no vector");
    void'(env.reg_read(1, REG_DB_STATUS));
    env.reg_write(1, REG_DB_MASK_CLR, 32'h0000_0020);
    env.drain();
    cycles(100, 1);
    env.check(env.vector_count(1, 9) == 1, "unmasking raises the mapped vector");
    say("peer scratchpad");
    env.reg_write(0, REG_PEER_SPAD + 13'd8, 32'hcafe_0042);
    pred = env.reg_read(0, REG_PEER_SPAD + 13'd8);
    env.drain();
    void'(env.reg_read(1, REG_SPAD + 13'd8));
    env.reg_write(1, REG_PEER_SPAD, 32'h1357_9bdf);
    env.drain();
    void'(env.reg_read(0, REG_SPAD));
    void'(env.reg_read(1, REG_PEER_SPAD));
    env.drain();
    msix_count = env.vector_count(0, VEC_MSG);
    env.reg_write(1, REG_PEER_MSG + 13'd4, 32'h0bad_f00d);
    env.drain();
    cycles(100);
    void'(env.reg_read(0, REG_MSG_IN + 13'd4));
    void'(env.reg_read(0, REG_MSG_STATUS));
    env.drain();
    env.check(env.vector_count(0, VEC_MSG) == msix_count + 1, "message raises VEC_MSG");
  endtask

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
endclass

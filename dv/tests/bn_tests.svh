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
      "cpl_timeout_reset": test_cpl_timeout_reset();
      "np_arrival": test_np_arrival();
      "ido_held": test_ido_held();
      "ido_fill": test_ido_fill();
      "split_down": test_split_down();
      "cpl_timeout": test_cpl_timeout();
      "read_leak": test_read_leak();
      "peer_reads_full": test_peer_reads_full();
      "bme_clear": test_bme_clear();
      "msix": test_msix();
      "down_owed": test_down_owed();
      "l1_doorbell": test_l1_doorbell();
      "idle_gaps": test_idle_gaps();
      "ro_cpl": test_ro_cpl();
      "cpl_reg_mix": test_cpl_reg_mix();
      "stopped_clock": test_stopped_clock();
      "power_mixed": test_power_mixed();
      "reset_first_cycle": test_reset_first_cycle();
      "reset_held_edge": test_reset_held_edge();
      "down_drain": test_down_drain();
      "l1_every_offset": test_l1_every_offset();
      "reg_upper": test_reg_upper();
      "l1_peer_reset": test_l1_peer_reset();
      "cpl_flush": test_cpl_flush();
      "np_discard": test_np_discard();
      "cpl_flush_short": test_cpl_flush_short();
      "credit_tight": test_credit_tight();
      "cpl_glitch": test_cpl_glitch();
      "gen_burst": test_gen_burst();
      "cpl_glitch_short": test_cpl_glitch_short();
      "random": test_random();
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

  // Peer register reads from both hosts while both completion readies are low
  task test_peer_reads_full();
    setup(1'b0);
    say("peer scratchpad reads both ways with completion ready low on both sides");
    for (int s = 0; s < 2; s++) begin
      for (int i = 4; i < 8; i++)
      env.reg_write(s, REG_PEER_SPAD + 13'(4 * i), 32'h7000_0000 + 32'(16 * s + i));
    end
    env.drain();
    for (int s = 0; s < 2; s++) env.ctrl[s].tx_ready_pct[2] = 0;

    // Later writes may pass a waiting read, so the reads use scratchpads that are not written again
    for (int k = 0; k < 40; k++) begin
      for (int s = 0; s < 2; s++) begin
        env.reg_write(s, REG_PEER_SPAD + 13'(4 * (k % 4)), 32'h5000_0000 + 32'(256 * s + k));
        void'(env.reg_read(s, REG_PEER_SPAD + 13'(16 + 4 * (k % 4))));
        void'(env.write(s, BAR2 + off(256 * k), 256, BAR_2));
      end
    end
    cycles(3000);
    say($sformatf(
        "%0d and %0d TLPs still queued at the receive ports",
        env.ctrl[0].rx_queue.size(),
        env.ctrl[1].rx_queue.size()
        ));
    for (int s = 0; s < 2; s++) env.ctrl[s].tx_ready_pct[2] = 100;
    env.drain(20000);
    env.check(env.sb.pending() == 0, "every peer read completed once the readies rose");
  endtask

  // Bus master enable clear at side B
  task test_bme_clear();
    bn_tlp tlp;
    setup(1'b0);
    env.reg_write(1, REG_CNT_PEER_DROP, 0);
    env.drain();
    say("forwarded writes toward side B with its bus master enable clear");
    env.model.side[1].cfg.bus_master_en = 1'b0;
    env.drive_cfg(1);
    cycles(20);
    for (int k = 0; k < 6; k++) begin
      tlp = new();
      tlp.make_request(1'b1, BAR2 + off(256 * k), 256, env_t::SHARED_RID, 10'd0, BAR_2);
      tlp.fill(k + 1);
      env.send_egress_drop(0, tlp);
    end
    say("internal operations and completions toward side B continue");
    env.reg_write(0, REG_PEER_SPAD + 13'd12, 32'h0bad_cafe);
    env.reg_write(0, REG_PEER_DB_SET, 32'h0000_0002);
    void'(env.read(1, BAR2 + off(32'h600), 64, BAR_2));
    env.drain();
    void'(env.reg_read(1, REG_SPAD + 13'd12));
    void'(env.reg_read(1, REG_DB_STATUS));
    env.drain();
    void'(env.reg_read_expect(1, REG_CNT_PEER_DROP, 6));
    env.drain();
    env.check(env.last_reg_value(1) == 6, $sformatf(
              "CNT_PEER_DROP of side B counts the 6 writes (%0d)", env.last_reg_value(1)));
    env.model.side[1].cfg.bus_master_en = 1'b1;
    env.drive_cfg(1);
    cycles(20);
    void'(env.write(0, BAR2 + off(32'h800), 256, BAR_2));
    env.drain();
  endtask

  // MSI-X coalescing, masked doorbells and a doorbell behind data writes
  task test_msix();
    localparam int unsigned HOLD_OFF = 300;
    int unsigned first;
    int unsigned taken_before;
    setup(1'b0);
    say("doorbells during the hold-off merge into one request");
    env.reg_write(1, REG_COALESCE, HOLD_OFF);
    env.drain();
    env.ctrl[1].msix_log.delete();
    env.reg_write(0, REG_PEER_DB_SET, 32'h0000_0004);
    env.drain(1000);
    env.check(env.vector_count(1, 2) == 1, "first doorbell raised vector 2 at once");
    first = env.ctrl[1].msix_log.size() > 0 ? env.ctrl[1].msix_log[0].cycle : 0;
    for (int k = 0; k < 6; k++) env.reg_write(0, REG_PEER_DB_SET, 32'h0000_0004);
    cycles(HOLD_OFF + 200, 1);
    env.check(
        env.vector_count(1, 2) == 2, $sformatf(
        "six doorbells in the hold-off made one more request (%0d in all)", env.vector_count(1, 2)
        ));
    foreach (env.ctrl[1].msix_log[i]) begin
      if (i > 0 && env.ctrl[1].msix_log[i].vector == 2)
        env.check(env.ctrl[1].msix_log[i].cycle >= first + HOLD_OFF, $sformatf(
                  "merged request %0d cycles after the first (hold-off %0d)",
                  env.ctrl[1].msix_log[i].cycle - first,
                  HOLD_OFF
                  ));
    end
    env.reg_write(1, REG_DB_STATUS, 32'hffff_ffff);
    env.reg_write(1, REG_COALESCE, 0);
    env.drain();

    say("masked doorbell rung three times, then unmasked");
    env.ctrl[1].msix_log.delete();
    env.reg_write(1, REG_DB_MASK_SET, 32'h0000_0010);
    env.drain();
    for (int k = 0; k < 3; k++) env.reg_write(0, REG_PEER_DB_SET, 32'h0000_0010);
    env.drain();
    cycles(200, 1);
    env.check(env.vector_count(1, 4) == 0, "masked doorbell raises no vector");
    env.reg_write(1, REG_DB_MASK_CLR, 32'h0000_0010);
    env.drain();
    cycles(200, 1);
    env.check(env.vector_count(1, 4) == 1, "unmasking raises exactly one request");
    env.reg_write(1, REG_DB_STATUS, 32'hffff_ffff);

    say("doorbell behind data writes under heavy posted backpressure");
    env.ctrl[1].msix_log.delete();
    env.ctrl[1].tx_ready_pct[0] = 10;
    taken_before = env.ctrl[1].tx_p_taken;
    for (int k = 0; k < 16; k++) void'(env.write(0, BAR2 + off(512 * k), 512, BAR_2));
    env.reg_write(0, REG_PEER_DB_SET, 32'h0000_0002);
    env.drain(20000);
    cycles(100, 1);
    env.check(env.vector_count(1, 1) == 1, "doorbell 1 raised vector 1 once");
    foreach (env.ctrl[1].msix_log[i]) begin
      if (env.ctrl[1].msix_log[i].vector == 1)
        env.check(env.ctrl[1].msix_log[i].p_taken >= taken_before + 16, $sformatf(
                  "MSI-X after the 16 data writes were taken (%0d of 16)",
                  env.ctrl[1].msix_log[i].p_taken - taken_before
                  ));
    end
    env.ctrl[1].tx_ready_pct[0] = 100;
    env.reg_write(1, REG_DB_STATUS, 32'hffff_ffff);
    env.drain();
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

  // Ports of a side whose logic is in reset, sampled on the other side's clock
  bit port_watch_on = 1'b0;
  int unsigned port_watch_samples;
  int unsigned port_watch_high;

  function bit port_outputs_high(int x);
    return env.ctrl[x].vif.rx_p_ready || env.ctrl[x].vif.rx_np_ready
        || env.ctrl[x].vif.rx_cpl_ready || env.ctrl[x].vif.tx_p_valid
        || env.ctrl[x].vif.tx_np_valid || env.ctrl[x].vif.tx_cpl_valid
        || env.ctrl[x].vif.l1_permit || env.ctrl[x].vif.wake || env.ctrl[x].vif.msix_valid
        || env.ctrl[x].vif.err_valid;
  endfunction

  task watch_ports(int x);
    port_watch_on = 1'b1;
    port_watch_samples = 0;
    port_watch_high = 0;
    fork
      begin
        while (port_watch_on) begin
          @(posedge env.ctrl[1-x].vif.clk);
          port_watch_samples++;
          if (port_watch_samples % 500 == 0)
            say($sformatf("side %0d receive readies P NP Cpl %0b%0b%0b, %0d TLPs taken, %0d waiting",
                          1 - x, env.ctrl[1-x].vif.rx_p_ready, env.ctrl[1-x].vif.rx_np_ready,
                          env.ctrl[1-x].vif.rx_cpl_ready, env.ctrl[1-x].rx_taken,
                          env.ctrl[1-x].rx_queue.size() + env.ctrl[1-x].rx_presenting));
          if (port_outputs_high(x)) begin
            if (port_watch_high == 0)
              say($sformatf(
                  "side %0d in reset: readies P NP Cpl %0b%0b%0b, valids P NP Cpl %0b%0b%0b, permit %0b, wake %0b, msix %0b, err %0b",
                  x, env.ctrl[x].vif.rx_p_ready, env.ctrl[x].vif.rx_np_ready,
                  env.ctrl[x].vif.rx_cpl_ready, env.ctrl[x].vif.tx_p_valid,
                  env.ctrl[x].vif.tx_np_valid, env.ctrl[x].vif.tx_cpl_valid,
                  env.ctrl[x].vif.l1_permit, env.ctrl[x].vif.wake, env.ctrl[x].vif.msix_valid,
                  env.ctrl[x].vif.err_valid));
            port_watch_high++;
          end
        end
      end
    join_none
  endtask

  // Restart the controller's credit accounting of side x along with the bridge's reset.
  // The bridge clears its consumed counters in reset, so limits that kept advancing would
  // read as more than half the counter space ahead and block the port for good.
  function void restart_credits(int x);
    foreach (env.ctrl[x].cred_out[i]) begin
      env.ctrl[x].cred_out[i] = 0;
      env.ctrl[x].cred_returned[i] = 0;
    end
    env.ctrl[x].cred_pending.delete();
  endfunction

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

  // Predict a TLP without handing it to the controller yet
  function bn_pred expect_only(int s, bn_tlp tlp);
    bn_pred pred;
    env.model.side[0].quarantine = env.ctrl[0].vif.quarantine;
    env.model.side[1].quarantine = env.ctrl[1].vif.quarantine;
    pred = env.model.predict(s, tlp);
    env.sb.add(pred);
    return pred;
  endfunction

  function bn_tlp make_write(logic [63:0] address, int unsigned size, logic [2:0] bar,
                             int unsigned seed);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b1, address, size, env_t::SHARED_RID, 10'(seed & 8'hff), bar);
    tlp.fill(seed);
    return tlp;
  endfunction

  function bn_tlp make_read(int s, logic [63:0] address, int unsigned size, logic [2:0] bar);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b0, address, size, env_t::SHARED_RID, env.take_tag(s), bar);
    return tlp;
  endfunction

  // Both outcomes of a write from y that may meet the crossing toward x still held
  int unsigned either_count;
  bit either_had_last;
  int unsigned either_last;

  function void expect_either(int y, bn_tlp tlp, output bn_pred forwarded,
                              output bn_pred dropped);
    int x;
    bit in_reset;
    int unsigned rid;
    x = 1 - y;
    in_reset = env.model.side[x].in_reset;
    env.model.side[x].in_reset = 1'b1;
    dropped = env.model.predict(y, tlp);
    env.model.side[x].in_reset = 1'b0;
    rid = int'(hdr_req_id(tlp.hdr));
    either_count = env.model.p_count[y];
    either_had_last = env.model.p_last_of_rid[y].exists(rid);
    if (either_had_last) either_last = env.model.p_last_of_rid[y][rid];
    forwarded = env.model.predict(y, tlp);
    env.model.side[x].in_reset = in_reset;
    env.sb.add(dropped);
    env.sb.add(forwarded);
  endfunction

  // Keep the outcome that happened and forget the other one
  function void resolve_either(int y, bn_tlp tlp, bn_pred forwarded, bn_pred dropped);
    int x;
    int out_index;
    int report_index;
    int unsigned rid;
    x = 1 - y;
    out_index = -1;
    report_index = -1;
    foreach (env.sb.exp_p[x][i]) if (env.sb.exp_p[x][i] == forwarded) out_index = i;
    foreach (env.sb.exp_err[y][i]) if (env.sb.exp_err[y][i] == dropped) report_index = i;
    env.check((out_index < 0) != (report_index < 0), $sformatf(
              "write from side %0d was forwarded or dropped with ERR_PEER_DROP, exactly once (%s)",
              y, out_index < 0 ? "forwarded" : report_index < 0 ? "dropped" : "neither"));
    if (out_index >= 0) begin
      env.sb.exp_p[x].delete(out_index);
      rid = int'(hdr_req_id(tlp.hdr));
      env.model.p_count[y] = either_count;
      if (either_had_last) env.model.p_last_of_rid[y][rid] = either_last;
      else env.model.p_last_of_rid[y].delete(rid);
    end
    if (report_index >= 0) env.sb.exp_err[y].delete(report_index);
  endfunction

  // Whether a prediction still waits in the scoreboard
  function bit waiting(bn_pred pred);
    for (int s = 0; s < 2; s++) begin
      foreach (env.sb.exp_p[s][i]) if (env.sb.exp_p[s][i] == pred) return 1'b1;
      foreach (env.sb.exp_np[s][i]) if (env.sb.exp_np[s][i] == pred) return 1'b1;
      foreach (env.sb.exp_err[s][i]) if (env.sb.exp_err[s][i] == pred) return 1'b1;
      foreach (env.sb.exp_cpl[s][key]) begin
        foreach (env.sb.exp_cpl[s][key][i]) if (env.sb.exp_cpl[s][key][i] == pred) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Wait on one side's clock until every expectation is met or a cycle budget ends
  task settle(int s, int unsigned max_cycles);
    int unsigned waited;
    int unsigned quiet;
    waited = 0;
    quiet  = 0;
    while (quiet < 20 && waited < max_cycles) begin
      cycles(1, s);
      waited++;
      if (env.sb.pending() == 0 && env.ctrl[s].rx_idle()) quiet++;
      else quiet = 0;
    end
    cycles(30, s);
  endtask

  // Present a TLP at side y in its next cycle. A first beat not yet taken is withdrawn and
  // presented again right after it.
  int unsigned present_cycle[2];

  function void present_next(int y, bn_tlp tlp);
    present_cycle[y] = env.ctrl[y].cycle + 1;
    if (env.ctrl[y].rx_presenting && env.ctrl[y].rx_beat == 0) begin
      say($sformatf("side %0d withdraws %s", y, env.ctrl[y].rx_cur.describe()));
      env.ctrl[y].abort_rx();
      env.ctrl[y].rx_queue.push_front(env.ctrl[y].rx_cur);
    end
    env.ctrl[y].rx_queue.push_front(tlp);
  endfunction

  function bit presenting(int s, bn_tlp tlp);
    bit valid;
    case (tlp.cls())
      CLS_P:   valid = env.ctrl[s].vif.rx_p_valid;
      CLS_NP:  valid = env.ctrl[s].vif.rx_np_valid;
      default: valid = env.ctrl[s].vif.rx_cpl_valid;
    endcase
    return valid && env.ctrl[s].vif.rx_sop && env.ctrl[s].vif.rx_hdr == tlp.hdr;
  endfunction

  // Release the reset of side x just after an edge of its clock. The internal reset ends on
  // the third edge, so first_x is handed over before that edge and is presented in the
  // first cycle out of reset. first_y is presented at the other side in its first cycle
  // after that edge.
  task release_side(int x, bn_tlp first_x, bn_tlp first_y);
    int y;
    bit in_reset_before;
    y = 1 - x;
    @(posedge env.ctrl[x].vif.clk);
    #0.3;
    env.ctrl[x].vif.rst_n = 1'b1;
    cycles(2, x);
    #0.3;
    if (first_x != null) env.ctrl[x].rx_queue.push_front(first_x);
    @(posedge env.ctrl[x].vif.clk);
    in_reset_before = env.ctrl[x].vif.rst;
    present_cycle[x] = env.ctrl[x].cycle;
    #0.01;
    if (first_y != null) present_next(y, first_y);
    fork
      begin
        @(posedge env.ctrl[x].vif.clk);
        env.check(in_reset_before && !env.ctrl[x].vif.rst, $sformatf(
                  "side %0d internal reset ends on the third edge after its reset input rises", x));
        if (first_x != null)
          env.check(presenting(x, first_x), $sformatf(
                    "side %0d presents %s in its first cycle out of reset", x, first_x.describe()));
      end
      begin
        if (first_y != null) begin
          cycles(2, y);
          env.check(presenting(y, first_y), $sformatf(
                    "side %0d presents %s in its first cycle after side %0d left reset", y,
                    first_y.describe(), x));
        end
      end
    join
  endtask

  // Cycles from the first cycle a TLP was presented to the cycle its first beat was taken
  function string taken_after(int s, bn_tlp tlp);
    if (tlp.t_enter == 0) return "never taken";
    return $sformatf("taken %0d cycles after first presented", int'(tlp.enter_cycle) - int'(
                     present_cycle[s]) - 1);
  endfunction

  // Traffic from side y toward side x while x's logic is in reset
  task send_toward_reset(int y);
    int x;
    bn_pred pred;
    logic [31:0] value;
    int unsigned drops;
    int unsigned refusals;
    x = 1 - y;
    drops = 0;
    refusals = 0;
    env.reg_write(y, REG_CNT_PEER_DROP, 0);
    env.reg_write(y, REG_CNT_UR, 0);
    say($sformatf("side %0d sends writes, reads and peer register traffic toward side %0d", y, x));
    for (int k = 0; k < 4; k++) begin
      pred = env.write(y, BAR2 + off(32'h6000 + 512 * k), 256, BAR_2, 300 + k);
      env.check(pred.route == ROUTE_DROP && pred.err_kind == ERR_PEER_DROP,
                "write toward the side in reset is dropped with ERR_PEER_DROP");
      drops++;
      pred = env.read(y, seg_address(y, 2, 128 * k), 128, BAR_4);
      env.check(pred.route == ROUTE_GEN_UR && pred.err_kind == ERR_UR,
                "read toward the side in reset gets UR at ingress");
      refusals++;
    end
    env.reg_write(y, REG_PEER_SPAD + 13'd4, 32'h5a5a_0000 + 32'(y));
    env.reg_write(y, REG_PEER_DB_SET, 32'h0000_0100);
    drops += 2;
    pred = env.reg_read(y, REG_PEER_SPAD + 13'd4);
    env.check(pred.route == ROUTE_GEN_UR, "peer scratchpad read gets UR");
    refusals++;

    // Local registers are served
    value = 32'h0c0f_fee0 + 32'(y);
    env.reg_write(y, REG_SPAD + 13'd12, value);
    void'(env.reg_read(y, REG_SPAD + 13'd12));
    void'(env.reg_read(y, REG_ID));
    pred = env.reg_read(y, REG_STATUS);
    env.check(pred.out.payload[0][2], "model expects STATUS.PEER_DOWN set");
    settle(y, 4000);
    env.check(env.ctrl[y].rx_idle(), $sformatf(
              "side %0d took every TLP toward the side in reset (%0d left, readies P %0b NP %0b)",
              y, env.ctrl[y].rx_queue.size() + env.ctrl[y].rx_presenting,
              env.ctrl[y].vif.rx_p_ready, env.ctrl[y].vif.rx_np_ready));
    void'(env.reg_read_expect(y, REG_CNT_PEER_DROP, drops));
    settle(y, 2000);
    env.check(env.last_reg_value(y) == drops, $sformatf(
              "CNT_PEER_DROP of side %0d counts %0d of %0d dropped writes", y,
              env.last_reg_value(y), drops));
    void'(env.reg_read_expect(y, REG_CNT_UR, refusals));
    settle(y, 2000);
    env.check(env.last_reg_value(y) == refusals, $sformatf(
              "CNT_UR of side %0d counts %0d of %0d refused reads", y, env.last_reg_value(y),
              refusals));
    env.check(env.sb.pending() == 0, "every drop, refusal and register access toward the reset side is as specified");
  endtask

  // Restart the clock of side x, release its reset and check clean traffic both ways
  task restart_side(int x);
    int y;
    bn_tlp first_x;
    bn_tlp first_y;
    bn_pred forwarded;
    bn_pred dropped;
    bn_pred pred_x;
    int unsigned link_events;
    y = 1 - x;
    say($sformatf("side %0d clock restarts with its reset held for 8 cycles", x));
    link_events = env.vector_count(y, VEC_LINK);
    env.ctrl[x].vif.clk_run = 1'b1;
    cycles(8, x);
    env.check(env.ctrl[x].vif.rst, $sformatf("side %0d still in reset before release", x));

    // A register read at x and a forwarded write at y in their first cycles
    first_x = new();
    first_x.make_request(1'b0, BAR0 + off(int'(REG_ID)), 4, env_t::SHARED_RID, env.take_tag(x),
                         BAR_0);
    pred_x = expect_only(x, first_x);
    first_y = make_write(BAR2 + off(32'h7000), 256, BAR_2, 401 + x);
    expect_either(y, first_y, forwarded, dropped);
    say($sformatf("side %0d released, register read at side %0d and write at side %0d follow at once",
                  x, x, y));
    release_side(x, first_x, first_y);
    settle(y, 600);
    env.check(!waiting(pred_x), $sformatf("register read at side %0d in its first cycle is served",
                                          x));
    resolve_either(y, first_y, forwarded, dropped);
    say($sformatf("side %0d register read %s, side %0d write %s", x, taken_after(x, first_x), y,
                  taken_after(y, first_y)));
    env.model.side[x].in_reset = 1'b0;
    env.check(env.vector_count(y, VEC_LINK) > link_events, $sformatf(
              "side %0d raised its link vector when side %0d came back", y, x));

    say("clean traffic both ways after the restart");
    env.wait_quarantine();
    env.configure(x);
    env.drain();
    for (int k = 0; k < 12; k++) begin
      for (int s = 0; s < 2; s++) begin
        void'(env.write(s, BAR2 + off(512 * k), 512 - 64 * (k % 4), BAR_2, 500 + 16 * k + s));
        void'(env.read(s, seg_address(s, 1 + k % 3, 256 * k), 256, BAR_4));
      end
    end
    env.reg_write(y, REG_PEER_SPAD + 13'd8, 32'h7777_0000 + 32'(x));
    void'(env.reg_read(y, REG_PEER_SPAD + 13'd8));
    env.reg_write(x, REG_PEER_SPAD + 13'd20, 32'h7777_1000 + 32'(x));
    void'(env.reg_read(x, REG_PEER_SPAD + 13'd20));
    env.drain(20000);
    env.check(env.sb.pending() == 0, $sformatf("traffic after side %0d restarted is exact", x));
  endtask

  // Hold side x in reset with its clock stopped while side y sends toward it
  task stopped_phase(int x, bit powerup);
    int y;
    int unsigned edges;
    int unsigned link_events;
    y = 1 - x;
    edges = env.ctrl[x].cycle;
    link_events = env.vector_count(y, VEC_LINK);
    watch_ports(x);
    cycles(60, y);
    send_toward_reset(y);
    cycles(100, y);
    port_watch_on = 1'b0;
    env.check(env.ctrl[x].cycle == edges, $sformatf(
              "side %0d clock made no edge while stopped (%0d)", x, env.ctrl[x].cycle - edges));
    env.check(port_watch_high == 0 && port_watch_samples > 0, $sformatf(
              "side %0d readies, valids, permit and wake low in reset (%0d of %0d samples high)",
              x, port_watch_high, port_watch_samples));
    if (!powerup)
      env.check(env.vector_count(y, VEC_LINK) > link_events, $sformatf(
                "side %0d raised its link vector when side %0d went into reset", y, x));
  endtask

  // One side held in reset with its clock stopped, then restarted
  task test_stopped_clock();
    int x;
    int y;

    // Bring up side A alone, with side B's clock stopped from power-up
    if (!started) begin
      say("side B clock stopped from power-up, side A comes out of reset alone");
      env.ctrl[1].vif.clk_run = 1'b0;
      for (int s = 0; s < 2; s++) begin
        env.ctrl[s].drive_idle();
        env.ctrl[s].vif.rst_n = 1'b1;
      end
      #0.2;
      for (int s = 0; s < 2; s++) env.ctrl[s].vif.rst_n = 1'b0;
      env.set_cfg(0, 16'h0100);
      env.set_cfg(1, 16'h0200);
      cycles(8, 0);
      env.ctrl[0].vif.rst_n = 1'b1;
      while (env.ctrl[0].vif.rst) cycles(1, 0);
      cycles(4, 0);
      env.start();
      started = 1'b1;
      env.check(env.ctrl[1].vif.rst, "side B internal reset asserted with its clock stopped");
      env.model.side[1].in_reset = 1'b1;
      env.configure(0);
      settle(0, 2000);
      stopped_phase(1, 1'b1);
      restart_side(1);
    end else begin
      setup();
    end

    // Stop each side in turn while the other one sends, at once or two edges after the reset
    for (int round = 0; round < 4; round++) begin
      int unsigned edges;
      x = round < 2 ? 1 : 0;
      y = 1 - x;
      edges = round % 2 == 0 ? 0 : 2;
      setup();
      say($sformatf("side %0d reset, then its clock stops after %0d edges", x, edges));
      env.ctrl[x].vif.rst_n = 1'b0;
      env.ctrl[x].abort_rx();
      cycles(edges, x);
      env.ctrl[x].vif.clk_run = 1'b0;
      restart_credits(x);
      env.model.side[x].reset();
      env.model.side[x].in_reset = 1'b1;
      stopped_phase(x, 1'b0);
      restart_side(x);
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

  // Whether side s's completer has completions waiting to be sent
  function bit owes_cpl(int s);
    foreach (env.ctrl[s].rx_queue[i]) if (env.ctrl[s].rx_queue[i].cls() == CLS_CPL) return 1'b1;
    return 1'b0;
  endfunction

  // Access presented in the first cycle after a reset: 0 forwarded write, 1 read, 2 BAR0 read
  function bn_tlp first_access(int s, int kind, int round);
    case (kind)
      0: return make_write(BAR2 + off(32'h9000 + 512 * round), 512, BAR_2, 900 + 2 * round + s);
      1: return make_read(s, BAR2 + off(32'hA000 + 512 * round), 512, BAR_2);
      default: begin
        bn_tlp tlp;
        tlp = new();
        tlp.make_request(1'b0, BAR0 + off(int'(REG_SPAD) + 8), 4, env_t::SHARED_RID,
                         env.take_tag(s), BAR_0);
        return tlp;
      end
    endcase
  endfunction

  // Reset side A, side B or both under traffic, with an access right after the release
  task reset_round(int which, int kind, int round);
    bit reset_side[2];
    bn_tlp first[2];
    bn_pred pred[2];
    bn_pred forwarded;
    bn_pred dropped;
    bit dual;
    int y;
    int unsigned waited;
    int unsigned cpls_before[2];
    int unsigned expected_cpls[2];
    bn_tlp kept[$];
    bn_tlp late[2][$];
    bit stale[2][int unsigned];
    int unsigned stale_seen[2];
    bit peer_busy;
    string names[3] = '{"forwarded write", "read", "BAR0 read"};
    reset_side[0] = which != 1;
    reset_side[1] = which != 0;
    y = reset_side[0] && reset_side[1] ? -1 : (reset_side[0] ? 1 : 0);
    say($sformatf("round %0d: reset %s under traffic, then a %s in the first cycle", round,
                  which == 0 ? "side A" : which == 1 ? "side B" : "both sides", names[kind]));

    // Known scratchpad values, so a reset side reads its reset value
    for (int s = 0; s < 2; s++) env.reg_write(s, REG_SPAD + 13'd8, 32'h600d_0000 + 32'(16 * round + s));
    env.drain();

    // Multi-beat writes, reads and their completions in flight both ways, with the completers
    // slow enough that completions are still owed when the reset hits
    for (int s = 0; s < 2; s++) begin
      env.ctrl[s].tx_ready_pct = '{60, 60, 60};
      env.completer_latency[s] = 1000.0;
    end
    // The reads go first, because the controller model lets writes pass a read whose ready is low
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < 10; k++) void'(env.read(s, BAR4 + off(512 * k), 512, BAR_4));
    end
    for (int k = 0; k < 40; k++) begin
      for (int s = 0; s < 2; s++)
        void'(env.write(s, BAR2 + off(512 * (k % 32)), 512, BAR_2, 1000 + 64 * round + 2 * k + s));
    end
    waited = 0;
    while (!(env.ctrl[0].tx_in_tlp && env.ctrl[1].tx_in_tlp && owes_cpl(0) && owes_cpl(1))
           && waited < 3000) begin
      cycles(1, 0);
      waited++;
    end
    env.check(env.ctrl[0].tx_in_tlp && env.ctrl[1].tx_in_tlp,
              "both transmit ports are inside a multi-beat TLP as the reset hits");
    env.check(owes_cpl(0) && owes_cpl(1), "both completers owe completions as the reset hits");

    // Reset, and give up what the controllers still hold
    env.sb.lossy = '{1, 1};
    for (int s = 0; s < 2; s++) begin
      if (reset_side[s]) begin
        env.ctrl[s].vif.rst_n = 1'b0;
        env.ctrl[s].abort_rx();
      end
    end
    peer_busy = y >= 0 && env.ctrl[y].tx_in_tlp;

    // Completions the completers still owe are sent after the release. Those at the other
    // side end orphaned reads of the reset side, and those at a reset side arrive late for
    // tags that its reset quarantined. None of them may reach a transmit port.
    for (int s = 0; s < 2; s++) begin
      foreach (env.ctrl[s].rx_queue[i]) begin
        if (env.ctrl[s].rx_queue[i].cls() == CLS_CPL) begin
          if (reset_side[s]) late[s].push_back(env.ctrl[s].rx_queue[i]);
          else kept.push_back(env.ctrl[s].rx_queue[i]);
        end
      end
      env.ctrl[s].rx_queue.delete();
      foreach (env.sb.exp_cpl[s][key]) stale[s][key] = 1'b1;
      if (reset_side[s]) begin
        env.model.side[s].reset();
        env.model.side[s].in_reset = 1'b1;
        restart_credits(s);
      end
    end
    if (peer_busy) begin
      waited = 0;
      while (env.ctrl[y].tx_in_tlp && waited < 100) begin
        cycles(1, y);
        waited++;
      end
      env.check(!env.ctrl[y].tx_in_tlp, $sformatf(
                "side %0d transmit port finished the TLP it had started (%0d cycles)", y, waited));
    end
    cycles(12 + $urandom_range(7), 0);

    // Predict the first accesses while the model still sees the reset
    dual = 1'b0;
    for (int s = 0; s < 2; s++) begin
      first[s] = first_access(s, kind, round);
      if (!reset_side[s] && kind == 0) begin
        expect_either(s, first[s], forwarded, dropped);
        dual = 1'b1;
      end else begin
        pred[s] = expect_only(s, first[s]);
      end
      cpls_before[s] = env.ctrl[s].tx_first[CLS_CPL];
      expected_cpls[s] = kind == 0 ? 0 : 1;
    end

    // Release, with the accesses in the first cycles
    watch_cpls();
    if (y < 0) begin
      fork
        release_side(0, first[0], null);
        release_side(1, first[1], null);
      join
    end else begin
      release_side(1 - y, first[1-y], first[y]);
    end
    if (y >= 0) foreach (kept[i]) env.ctrl[y].rx_queue.push_back(kept[i]);
    for (int s = 0; s < 2; s++) foreach (late[s][i]) env.ctrl[s].rx_queue.push_back(late[s][i]);
    cycles(600, 0);
    cpl_watch_on = 1'b0;
    say($sformatf("%0d completions for orphaned reads and %0d late completions sent after the release",
                  kept.size(), late[0].size() + late[1].size()));

    // Check each first access and what reached the reset sides
    for (int s = 0; s < 2; s++) begin
      say($sformatf("side %0d %s %s", s, names[kind], taken_after(s, first[s])));
      if (dual && !reset_side[s]) resolve_either(s, first[s], forwarded, dropped);
      else
        env.check(!waiting(pred[s]), $sformatf("side %0d %s in the first cycle ends as specified",
                                               s, names[kind]));
      stale_seen[s] = 0;
      foreach (cpl_seen[s][i]) begin
        if (stale[s].exists(bn_scoreboard::cpl_key(cpl_seen[s][i].hdr))) begin
          say($sformatf("side %0d stale completion %s", s, cpl_seen[s][i].describe()));
          stale_seen[s]++;
        end
      end
      env.check(stale_seen[s] == 0, $sformatf(
                "no completion for a read from before the reset reached side %0d after the release (%0d did)",
                s, stale_seen[s]));
      if (reset_side[s])
        env.check(env.ctrl[s].tx_first[CLS_CPL] - cpls_before[s] == expected_cpls[s], $sformatf(
                  "side %0d received %0d completions after its reset, expected %0d", s,
                  env.ctrl[s].tx_first[CLS_CPL] - cpls_before[s], expected_cpls[s]));
    end

    // Forget what the reset lost, then check clean traffic both ways
    env.drain(3000);
    env.sb.flush(0);
    env.sb.flush(1);
    env.sb.lossy = '{0, 0};
    for (int s = 0; s < 2; s++) begin
      env.ctrl[s].tx_ready_pct = '{100, 100, 100};
      env.completer_latency[s] = 200.0;
      env.sb.delivered_p[s] = env.model.p_count[s];
      env.model.side[s].in_reset = 1'b0;
    end
    env.wait_quarantine();
    for (int s = 0; s < 2; s++) if (reset_side[s]) env.configure(s);
    env.drain();
    say("clean traffic after the reset");
    for (int k = 0; k < 10; k++) begin
      for (int s = 0; s < 2; s++) begin
        void'(env.write(s, BAR2 + off(512 * k), 512, BAR_2, 2000 + 64 * round + 2 * k + s));
        void'(env.read(s, BAR4 + off(512 * k), 256, BAR_4));
      end
    end
    void'(env.reg_read(0, REG_PEER_SPAD + 13'd8));
    void'(env.reg_read(1, REG_PEER_SPAD + 13'd8));
    env.drain(20000);
    env.check(env.sb.pending() == 0, $sformatf("traffic after round %0d is exact", round));
  endtask

  task test_reset_first_cycle();
    setup();
    for (int which = 0; which < 3; which++) begin
      for (int kind = 0; kind < 3; kind++) reset_round(which, kind, 3 * which + kind);
    end
  endtask

  // One-dword writes taken every cycle at side y across the held reset of the crossing
  // toward side x, its release and the quiet period, so one is taken in the last held cycle
  task test_reset_held_edge();
    localparam int unsigned WRITES = 240;
    int x;
    int y;
    int unsigned delivered_before;
    int unsigned delivered;
    int unsigned started_at;
    bn_pred pred;
    setup();
    for (int round = 0; round < 2; round++) begin
      x = 1 - round;
      y = round;
      say($sformatf("side %0d reset, side %0d streams one-dword writes through its release", x, y));
      env.reg_write(y, REG_CNT_PEER_DROP, 0);
      env.drain();
      env.ctrl[x].vif.rst_n = 1'b0;
      env.ctrl[x].abort_rx();
      restart_credits(x);
      env.model.side[x].reset();
      cycles(40, y);

      // Predict every write as forwarded, and let the scoreboard skip the ones dropped while held
      env.sb.lossy = '{1, 1};
      delivered_before = env.ctrl[x].tx_p_taken;
      started_at = env.ctrl[y].rx_taken;
      for (int k = 0; k < WRITES; k++) begin
        pred = env.write(y, BAR2 + off(32'hC000 + 4 * k), 4, BAR_2, 3000 + 256 * round + k);
        env.check(pred.route == ROUTE_FWD, "model forwards the write");
      end
      cycles(30, y);
      env.check(env.ctrl[y].rx_taken > started_at, $sformatf(
                "side %0d took %0d writes while side %0d was in reset", y,
                env.ctrl[y].rx_taken - started_at, x));
      @(posedge env.ctrl[x].vif.clk);
      #0.3;
      env.ctrl[x].vif.rst_n = 1'b1;
      env.drain(6000);
      delivered = env.ctrl[x].tx_p_taken - delivered_before;
      env.check(env.sb.exp_p[x].size() == 0, $sformatf(
                "the last write reached side %0d (%0d still expected)", x, env.sb.exp_p[x].size()));
      void'(env.reg_read_expect(y, REG_CNT_PEER_DROP, WRITES - delivered));
      env.drain();
      env.check(env.last_reg_value(y) + delivered == WRITES, $sformatf(
                "%0d writes delivered and %0d counted dropped, of %0d", delivered,
                env.last_reg_value(y), WRITES));
      env.sb.flush(0);
      env.sb.flush(1);
      env.sb.lossy = '{0, 0};
      env.wait_quarantine();
      env.configure(x);
      env.drain();
      for (int k = 0; k < 8; k++) begin
        void'(env.write(0, BAR2 + off(512 * k), 256, BAR_2));
        void'(env.write(1, BAR2 + off(512 * k), 256, BAR_2));
      end
      env.drain();
      env.check(env.sb.pending() == 0, $sformatf("traffic after reset of side %0d is exact", x));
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

  // One-dword reads of the upper dword of each register pair, with bit 31 set
  task test_reg_upper();
    setup(1'b0);
    for (int s = 0; s < 2; s++) begin
      say($sformatf("write upper dwords with bit 31 set on side %0d", s));
      env.reg_write(s, REG_BAR2_XLAT_HI, 32'h8000_0000 | 32'(s + 1));
      env.reg_write(s, REG_DB_MASK, 32'h8000_0001);
      for (int i = 1; i < 8; i += 2)
      env.reg_write(s, REG_SPAD + 13'(4 * i), 32'h8000_0000 | 32'(16 * s + i));
      for (int unsigned seg = 0; seg < env.model.num_segs; seg++)
      env.reg_write(s, REG_SEG_TABLE + 13'(8 * seg) + 13'd4, 32'h8000_0000 | 32'(seg));

      say("read them back one dword at a time");
      void'(env.reg_read(s, REG_BAR2_XLAT_HI));
      void'(env.reg_read(s, REG_DB_MASK));
      for (int i = 1; i < 8; i += 2) void'(env.reg_read(s, REG_SPAD + 13'(4 * i)));
      for (int unsigned seg = 0; seg < env.model.num_segs; seg++)
      void'(env.reg_read(s, REG_SEG_TABLE + 13'(8 * seg) + 13'd4));
      for (int unsigned r = 1; r < env.model.num_rids; r += 2)
      void'(env.reg_read(s, REG_RID_TABLE + 13'(4 * r)));
      env.drain();
    end

    say("read the peer scratchpads one dword at a time");
    for (int s = 0; s < 2; s++) begin
      for (int i = 1; i < 8; i += 2) void'(env.reg_read(s, REG_PEER_SPAD + 13'(4 * i)));
    end
    env.drain();

    say("restore the translation bases and the mask");
    for (int s = 0; s < 2; s++) begin
      env.reg_write(s, REG_BAR2_XLAT_HI, 32'h0);
      env.reg_write(s, REG_DB_MASK, 32'h0);
      for (int unsigned seg = 0; seg < env.model.num_segs; seg++)
      env.set_seg(s, seg, env.seg_base(s, seg), 1'b1);
    end
    env.drain();
    env.check(env.sb.pending() == 0, "every register read completed");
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
  `include "bn_random.svh"
endclass

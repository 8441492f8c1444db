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

  `include "bn_random.svh"
endclass

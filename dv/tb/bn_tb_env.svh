// Testbench environment of both sides

class bn_env #(
    parameter int unsigned DATA_W = 512
);
  // Host address map, the same on both sides
  localparam logic [63:0] BAR0_BASE = 64'h0000_0000_F000_0000;
  localparam logic [63:0] BAR2_BASE = 64'h0000_0000_8000_0000;
  localparam logic [63:0] BAR4_BASE = 64'h0000_0000_9000_0000;
  localparam logic [15:0] SHARED_RID = 16'h1234;

  bn_ctrl_model #(DATA_W) ctrl[2];
  bn_ref_model model;
  bn_scoreboard sb;
  bn_owed_mon #(DATA_W) owed;
  bn_forgot_mon #(DATA_W) forgot;
  string test_name;
  int unsigned check_failures;
  int unsigned checks_passed;

  // Completer model of each side
  bit completer_on[2];
  realtime completer_latency[2];
  int unsigned completer_split[2];
  realtime completer_gap[2];
  realtime completer_next[2];
  logic [15:0] completer_id[2];
  int unsigned cpl_bytes_out[2];
  bn_tlp held_reads[2][$];

  // Requester tags of each side
  int unsigned next_tag[2];

  // Non-posted slots per direction, from the build's parameters
  int unsigned np_depth;

  function new(virtual bn_tb_side_if #(DATA_W) vif_a, virtual bn_tb_side_if #(DATA_W) vif_b,
               int unsigned segs, int unsigned rids, int unsigned tags, string name,
               logic [23:0] timeout_reset);
    ctrl[0] = new("side A", 0, vif_a);
    ctrl[1] = new("side B", 1, vif_b);
    model = new(segs, rids, tags, timeout_reset);
    sb = new(model);
    owed = new(vif_a, vif_b);
    forgot = new(vif_a, vif_b);
    test_name = name;
    check_failures = 0;
    checks_passed = 0;
    for (int s = 0; s < 2; s++) begin
      completer_on[s] = 1'b1;
      completer_latency[s] = 200.0;
      completer_split[s] = 64;
      completer_gap[s] = 0.0;
      completer_next[s] = 0.0;
      completer_id[s] = 16'h0900 + 16'(s);
      cpl_bytes_out[s] = 0;
      next_tag[s] = 0;
    end
    np_depth = 8;
  endfunction

  function void check(bit condition, string text);
    if (condition) begin
      checks_passed++;
      $display("[%0t] check passed: %s", $time, text);
    end else begin
      check_failures++;
      $display("[%0t] CHECK FAILED: %s", $time, text);
    end
  endfunction

  // Controller configuration inputs
  function void set_cfg(int s, logic [15:0] func_id);
    bn_ctrl_cfg_t cfg;
    cfg.func_id = func_id;
    cfg.bus_master_en = 1'b1;
    cfg.max_payload = 3'd2;
    cfg.max_read_req = 3'd5;
    cfg.ro_en = 1'b1;
    cfg.ido_en = 1'b1;
    cfg.tag10_en = 1'b1;
    model.side[s].cfg = cfg;
    drive_cfg(s);
  endfunction

  function void drive_cfg(int s);
    ctrl[s].vif.func_id = model.side[s].cfg.func_id;
    ctrl[s].vif.bus_master_en = model.side[s].cfg.bus_master_en;
    ctrl[s].vif.max_payload = model.side[s].cfg.max_payload;
    ctrl[s].vif.max_read_req = model.side[s].cfg.max_read_req;
    ctrl[s].vif.ro_en = model.side[s].cfg.ro_en;
    ctrl[s].vif.ido_en = model.side[s].cfg.ido_en;
    ctrl[s].vif.tag10_en = model.side[s].cfg.tag10_en;
  endfunction

  function logic [15:0] host_rid(int s, int unsigned index);
    if (index == 0) return SHARED_RID;
    return 16'h0800 | 16'(s << 7) | 16'(index);
  endfunction

  function logic [9:0] take_tag(int s);
    logic [9:0] tag;
    tag = 10'(next_tag[s]);
    next_tag[s] = (next_tag[s] + 1) % 256;
    return tag;
  endfunction

  // Predict a request of side s, with both outcomes where the quarantine may just have ended
  function bn_pred predict(int s, bn_tlp tlp);
    bn_pred pred;
    bn_pred alt;
    model.update_quarantine();
    pred = model.predict(s, tlp);
    if (model.quarantine_state(s) == QUARANTINE_EITHER && tlp.cls() == CLS_NP) begin
      model.side[s].quarantine = 1'b0;
      alt = model.predict(s, tlp);
      model.side[s].quarantine = 1'b1;
      if (alt.route != pred.route) begin
        pred.optional = 1'b1;
        alt.optional = 1'b1;
        sb.add(alt);
        sb.add_pair(alt, pred);
      end
    end
    return pred;
  endfunction

  // Hand a TLP to a side's controller after predicting its outcome
  function bn_pred send(int s, bn_tlp tlp);
    bn_pred pred;
    if (tlp.cls() == CLS_CPL) pred = model.predict_cpl(s, tlp);
    else pred = predict(s, tlp);
    sb.add(pred);
    ctrl[s].send(tlp);
    return pred;
  endfunction

  function bn_pred write(int s, logic [63:0] address, int unsigned size, logic [2:0] bar,
                         int unsigned seed = 0, logic [15:0] req_id = SHARED_RID);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b1, address, size, req_id, 10'(seed & 8'hff), bar);
    tlp.fill(seed == 0 ? tlp.serial : seed);
    return send(s, tlp);
  endfunction

  function bn_pred read(int s, logic [63:0] address, int unsigned size, logic [2:0] bar,
                        logic [15:0] req_id = SHARED_RID);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b0, address, size, req_id, take_tag(s), bar);
    return send(s, tlp);
  endfunction

  function void reg_write(int s, logic [12:0] offset, logic [31:0] data);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b1, BAR0_BASE + 64'(offset), 4, SHARED_RID, 10'd0, BAR_0);
    for (int b = 0; b < 4; b++) tlp.payload.push_back(data[8*b+:8]);
    void'(send(s, tlp));
  endfunction

  function bn_pred reg_read(int s, logic [12:0] offset, int unsigned dwords = 1);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b0, BAR0_BASE + 64'(offset), 4 * dwords, SHARED_RID, take_tag(s), BAR_0);
    return send(s, tlp);
  endfunction

  function logic [63:0] seg_base(int s, int unsigned seg);
    if (seg[0]) return 64'h0000_0002_0000_0000 + 64'(s) * 64'h1000_0000 + 64'(seg) * 64'h10_0000;
    return 64'h0000_0000_6000_0000 + 64'(s) * 64'h0800_0000 + 64'(seg) * 64'h10_0000;
  endfunction

  function void set_seg(int s, int unsigned seg, logic [63:0] base, bit enable);
    reg_write(s, REG_SEG_TABLE + 13'(8 * seg) + 13'd4, base[63:32]);
    reg_write(s, REG_SEG_TABLE + 13'(8 * seg), {base[31:12], 11'd0, enable});
  endfunction

  // Windows, segments and requester IDs used by most tests
  function void configure(int s);
    reg_write(s, REG_BAR2_XLAT_LO, 32'h4000_0000 + 32'(s) * 32'h1000_0000);
    reg_write(s, REG_BAR2_XLAT_HI, 32'h0);
    reg_write(s, REG_BAR2_LIMIT, 32'h0010_0000);
    for (int unsigned seg = 0; seg < model.num_segs; seg++) set_seg(s, seg, seg_base(s, seg), 1'b1);
    for (int unsigned r = 0; r < model.num_rids; r++)
    reg_write(s, REG_RID_TABLE + 13'(4 * r), {16'h8000, host_rid(s, r)});
    reg_write(s, REG_CPL_TIMEOUT, 32'(CPL_TIMEOUT_RESET_DEFAULT));
    reg_write(s, REG_CTRL, 32'h17);
  endfunction

  // Note the release of a side's internal reset on the third clock edge after its reset
  // input rises, which starts the quarantine of that side's tags
  bit release_watch_on = 1'b0;

  task watch_release(int s);
    forever begin
      @(posedge ctrl[s].vif.rst_n);
      repeat (3) @(posedge ctrl[s].vif.clk);
      if (ctrl[s].vif.rst_n === 1'b1) model.side[s].release_time = $realtime;
    end
  endtask

  task reset_all();
    for (int s = 0; s < 2; s++) model.side[s].period_ns = ctrl[s].period_ns;
    if (!release_watch_on) begin
      release_watch_on = 1'b1;
      fork
        watch_release(0);
        watch_release(1);
      join_none
    end

    // Make a falling edge, because the reset synchronizer asserts on it
    for (int s = 0; s < 2; s++) begin
      ctrl[s].drive_idle();
      ctrl[s].vif.rst_n = 1'b1;
    end
    #0.2;
    for (int s = 0; s < 2; s++) ctrl[s].vif.rst_n = 1'b0;
    set_cfg(0, 16'h0100);
    set_cfg(1, 16'h0200);
    repeat (8) @(posedge ctrl[0].vif.clk);
    for (int s = 0; s < 2; s++) ctrl[s].vif.rst_n = 1'b1;
    while (ctrl[0].vif.rst || ctrl[1].vif.rst) @(posedge ctrl[0].vif.clk);
    repeat (4) @(posedge ctrl[0].vif.clk);
  endtask

  task start();
    ctrl[0].run();
    ctrl[1].run();
    owed.run();
    forgot.run();
    for (int s = 0; s < 2; s++) begin
      fork
        automatic int side = s;
        monitor(side);
        completer(side);
        error_monitor(side);
      join_none
    end
  endtask

  task monitor(int s);
    bn_tlp got;
    forever begin
      ctrl[s].tx_mbx.get(got);
      if (got.is_cpl()) cpl_bytes_out[s] += got.payload.size();
      sb.observe(s, got);
    end
  endtask

  task error_monitor(int s);
    bn_err_rpt_t report;
    forever begin
      ctrl[s].err_mbx.get(report);
      sb.observe_err(s, report);
    end
  endtask

  static function byte unsigned memory_byte(logic [63:0] address);
    return 8'(address[7:0] ^ address[15:8] ^ address[23:16] ^ address[35:28] ^ 8'h5a);
  endfunction

  // Completions for a read as it left at side s, split at the completion boundary
  function void completion_parts(int s, bn_tlp request, ref bn_tlp parts[$]);
    bn_tlp cpl;
    logic [63:0] address;
    int unsigned remaining;
    int unsigned chunk;
    int unsigned first_dw;
    int unsigned dwords;
    remaining = int'(read_byte_count(hdr_len_dw(request.hdr), hdr_first_be(request.hdr),
                                     hdr_last_be(request.hdr)));
    address = request.addr();
    if (hdr_first_be(request.hdr) != 0) begin
      address += 64'(hdr_first_be(request.hdr) [0] ? 0 :
                     hdr_first_be(request.hdr) [1] ? 1 : hdr_first_be(request.hdr) [2] ? 2 : 3);
    end
    do begin
      chunk = completer_split[s] - (int'(address[31:0]) & (completer_split[s] - 1));
      if (chunk > remaining) chunk = remaining;
      if (hdr_first_be(request.hdr) == 0) chunk = 1;
      first_dw = int'(address[1:0]);
      dwords = (first_dw + chunk + 3) / 4;
      cpl = new();
      cpl.hdr = cpl_make(
          1'b1,
          CPL_SC,
          completer_id[s],
          12'(remaining),
          hdr_req_id(
              request.hdr
          ),
          hdr_req_tag(
              request.hdr
          ),
          address[6:0],
          10'(dwords),
          hdr_tc(
              request.hdr
          ),
          {
            hdr_ido(request.hdr), request.hdr[13:12]
          }
      );
      for (int unsigned i = 0; i < dwords * 4; i++)
      cpl.payload.push_back(memory_byte({address[63:2], 2'b00} + 64'(i)));
      parts.push_back(cpl);
      address += 64'(chunk);
      remaining = (chunk >= remaining) ? 0 : remaining - chunk;
    end while (remaining > 0);
  endfunction

  // Answer reads that leave at side s, or hold them while the completer is off
  task completer(int s);
    bn_tlp request;
    bn_tlp parts[$];
    realtime due;
    forever begin
      sb.reads_seen[s].get(request);
      if (!completer_on[s]) begin
        held_reads[s].push_back(request);
        continue;
      end
      parts.delete();
      completion_parts(s, request, parts);
      due = $realtime + completer_latency[s];
      foreach (parts[i]) begin
        if (completer_next[s] > due) due = completer_next[s];
        parts[i].t_release = due;
        completer_next[s]  = due + completer_gap[s] * real'(parts[i].payload_dw()) / 16.0;
        void'(send(s, parts[i]));
      end
      model.read_by_tag[s].delete(int'(hdr_req_tag(request.hdr)));
    end
  endtask

  // Header fields checked in a completion that the bridge owes for a lost read
  static function logic [HDR_W-1:0] owed_mask();
    logic [HDR_W-1:0] mask;
    mask = '0;
    mask[31:24] = '1;
    mask[63:32] = 32'hffff_efff;
    mask[95:72] = '1;
    mask[23] = 1'b1;
    mask[19] = 1'b1;
    return mask;
  endfunction

  // Expect a completion of the given status, made by the bridge, for a read from side x
  function void expect_owed(int x, bn_tlp request, logic [2:0] status);
    bn_pred pred;
    logic [31:0] no_data[$];
    pred = new();
    pred.ingress = x;
    pred.route = ROUTE_GEN_UR;
    pred.request = request;
    pred.out = model.completion_for(x, request, status, no_data);
    pred.hdr_mask = owed_mask();
    sb.add(pred);
  endfunction

  // Send a forwarded write that the egress side must drop without a report
  function void send_egress_drop(int s, bn_tlp tlp);
    bn_pred pred;
    int unsigned rid;
    bit had_last;
    int unsigned last;

    // Take the write out of the posted sequence, because the ports never see it sent
    rid = int'(hdr_req_id(tlp.hdr));
    had_last = model.p_last_of_rid[s].exists(rid);
    if (had_last) last = model.p_last_of_rid[s][rid];
    pred = model.predict(s, tlp);
    if (pred.route == ROUTE_FWD) begin
      model.p_count[s]--;
      if (had_last) model.p_last_of_rid[s][rid] = last;
      else model.p_last_of_rid[s].delete(rid);
    end
    pred.out = null;
    sb.add(pred);
    ctrl[s].send(tlp);
  endfunction

  // Send a forwarded read that the egress side must refuse with a UR completion
  function bn_pred send_egress_refused(int s, bn_tlp tlp);
    bn_pred pred;
    pred = predict(s, tlp);
    if (pred.route == ROUTE_FWD) expect_owed(s, tlp, CPL_UR);
    else sb.add(pred);
    ctrl[s].send(tlp);
    return pred;
  endfunction

  // Register read whose value the test states, for registers the model leaves out
  function bn_pred reg_read_expect(int s, logic [12:0] offset, logic [31:0] value);
    bn_pred pred;
    pred = reg_read(s, offset);
    for (int b = 0; b < 4; b++) pred.out.payload[b] = value[8*b+:8];
    return pred;
  endfunction

  // Last register read value returned to side s
  function logic [31:0] last_reg_value(int s);
    bn_tlp cpl;
    cpl = sb.last_cpl[s];
    if (cpl == null || cpl.payload.size() < 4) return 32'hdead_beef;
    return {cpl.payload[3], cpl.payload[2], cpl.payload[1], cpl.payload[0]};
  endfunction

  // Wait until the read quarantine that follows a reset has ended in the model, and check
  // that the bridge no longer holds it
  task wait_quarantine();
    int unsigned waited;
    waited = 0;
    while (model.quarantine_state(0) != QUARANTINE_OFF || model.quarantine_state(1) != QUARANTINE_OFF)
    begin
      @(posedge ctrl[0].vif.clk);
      waited++;
    end
    check(!ctrl[0].vif.quarantine && !ctrl[1].vif.quarantine, $sformatf(
          "read quarantine over %0d cycles of side A later, %0d ticks of %0d cycles after each reset",
          waited, bn_ref_model::QUARANTINE_TICKS, model.side[0].cpl_timeout_reset));
    repeat (2) @(posedge ctrl[0].vif.clk);
  endtask

  // Wait until every expectation is met or a cycle budget ends
  task drain(int unsigned max_cycles = 20000);
    int unsigned waited;
    int unsigned quiet;
    waited = 0;
    quiet  = 0;
    while (quiet < 20 && waited < max_cycles) begin
      @(posedge ctrl[0].vif.clk);
      waited++;
      if (sb.pending() == 0 && ctrl[0].rx_idle() && ctrl[1].rx_idle()) quiet++;
      else quiet = 0;
    end
    repeat (30) @(posedge ctrl[0].vif.clk);
  endtask

  function int unsigned vector_count(int s, logic [MSIX_VEC_W-1:0] vector);
    int unsigned count;
    count = 0;
    foreach (ctrl[s].msix_log[i]) if (ctrl[s].msix_log[i].vector == vector) count++;
    return count;
  endfunction

  // Counters at the start of the current test
  int unsigned base_mismatches;
  int unsigned base_matched;
  int unsigned base_violations;
  int unsigned base_checks_passed;
  int unsigned base_check_failures;
  int unsigned base_first[2];

  function int unsigned violations();
    return ctrl[0].violations + ctrl[1].violations;
  endfunction

  function void begin_test(string name);
    test_name = name;
    base_mismatches = sb.mismatches;
    base_matched = sb.matched;
    base_violations = violations();
    base_checks_passed = checks_passed;
    base_check_failures = check_failures;
    base_first = '{ctrl[0].tx_first_checked, ctrl[1].tx_first_checked};
    owed.begin_test();
    forgot.begin_test();
    $display("[%0t] %s: start", $time, name);
  endfunction

  // Print the verdict of the test, then forget what it left behind
  function bit verdict();
    bit passed;
    int unsigned errors;
    int unsigned failures;
    int unsigned protocol;
    sb.settle_pairs();
    sb.report_pending();
    errors   = sb.mismatches - base_mismatches;
    failures = check_failures - base_check_failures + owed.report(test_name)
        + forgot.report(test_name);
    protocol = violations() - base_violations;
    passed   = errors == 0 && failures == 0 && protocol == 0;
    for (int s = 0; s < 2; s++) begin
      $display(
          "%s: side %s took %0d TLPs at receive, %0d posted out, %0d still queued, receive readies P %0b NP %0b Cpl %0b",
          test_name, s == 0 ? "A" : "B", ctrl[s].rx_taken, ctrl[s].tx_p_taken,
          ctrl[s].rx_queue.size(), ctrl[s].vif.rx_p_ready, ctrl[s].vif.rx_np_ready,
          ctrl[s].vif.rx_cpl_ready);
    end
    $display("%s: %0d waiting first beats at A and %0d at B checked to stay on the port",
             test_name, ctrl[0].tx_first_checked - base_first[0],
             ctrl[1].tx_first_checked - base_first[1]);
    $display("%s: %0d TLPs and reports matched, %0d checks passed, %0d lost to resets", test_name,
             sb.matched - base_matched, checks_passed - base_checks_passed, sb.lost);
    $display("%s: %0d scoreboard errors, %0d check failures, %0d protocol violations", test_name,
             errors, failures, protocol);
    $display("%s %s", passed ? "PASSED" : "FAILED", test_name);
    sb.flush(0);
    sb.flush(1);
    sb.lost  = 0;
    sb.lossy = '{0, 0};
    return passed;
  endfunction
endclass

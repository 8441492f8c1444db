// Top-level tests: attributes, sizes, error reports, read order, register bytes, tags, containment
// Included in the body of class bn_tests.

  typedef struct {
    int unsigned cycle;
    logic [HDR_W-1:0] hdr;
  } gap_beat_t;

  // Error reports and first beats seen at the ports, each with its cycle
  bn_err_rpt_t gap_reports[2][$];
  gap_beat_t gap_first[2][3][$];
  int unsigned gap_unstable[2];
  int unsigned gap_msix_unstable[2];
  int unsigned gap_generation = 0;

  // Log the error reports of side s and count every cycle in which a report or an MSI-X
  // request held by a low ready changed or was withdrawn
  task gap_watch_errors(int s, int unsigned generation);
    bit held;
    bit msix_held;
    logic [2:0] kind;
    logic [HDR_W-1:0] hdr;
    logic [MSIX_VEC_W-1:0] vector;
    bn_err_rpt_t report;
    held = 1'b0;
    msix_held = 1'b0;
    kind = '0;
    hdr = '0;
    vector = '0;
    while (generation == gap_generation) begin
      @(posedge env.ctrl[s].vif.clk);
      if (msix_held && (!env.ctrl[s].vif.msix_valid || env.ctrl[s].vif.msix_vector != vector))
        gap_msix_unstable[s]++;
      msix_held = env.ctrl[s].vif.msix_valid && !env.ctrl[s].vif.msix_ready && !env.ctrl[s].vif.rst;
      vector = env.ctrl[s].vif.msix_vector;
      if (held && (!env.ctrl[s].vif.err_valid || env.ctrl[s].vif.err_type != kind
                   || env.ctrl[s].vif.err_hdr != hdr))
        gap_unstable[s]++;
      if (env.ctrl[s].vif.err_valid && env.ctrl[s].vif.err_ready) begin
        report.cycle = env.ctrl[s].cycle;
        report.kind = bn_err_e'(env.ctrl[s].vif.err_type);
        report.hdr = env.ctrl[s].vif.err_hdr;
        gap_reports[s].push_back(report);
      end
      held = env.ctrl[s].vif.err_valid && !env.ctrl[s].vif.err_ready;
      kind = env.ctrl[s].vif.err_type;
      hdr = env.ctrl[s].vif.err_hdr;
    end
  endtask

  // Log the first beats taken on every transmit channel of side s
  task gap_watch_first(int s, int unsigned generation);
    logic [2:0] taken;
    gap_beat_t beat;
    while (generation == gap_generation) begin
      @(posedge env.ctrl[s].vif.clk);
      taken = {env.ctrl[s].vif.tx_cpl_valid && env.ctrl[s].vif.tx_cpl_ready,
               env.ctrl[s].vif.tx_np_valid && env.ctrl[s].vif.tx_np_ready,
               env.ctrl[s].vif.tx_p_valid && env.ctrl[s].vif.tx_p_ready};
      if (env.ctrl[s].vif.tx_sop && taken != 0 && !env.ctrl[s].vif.rst) begin
        beat.cycle = env.ctrl[s].cycle;
        beat.hdr = env.ctrl[s].vif.tx_hdr;
        gap_first[s][taken[0] ? 0 : taken[1] ? 1 : 2].push_back(beat);
      end
    end
  endtask

  // Start the port logs of both sides afresh
  task gap_watch_start();
    int unsigned generation;
    gap_generation++;
    generation = gap_generation;
    for (int s = 0; s < 2; s++) begin
      gap_reports[s].delete();
      for (int c = 0; c < 3; c++) gap_first[s][c].delete();
      gap_unstable[s] = 0;
      gap_msix_unstable[s] = 0;
      fork
        automatic int side = s;
        gap_watch_errors(side, generation);
        gap_watch_first(side, generation);
      join_none
    end
    cycles(1);
  endtask

  function void gap_watch_stop();
    gap_generation++;
  endfunction

  // Wait until side s has taken its queue and every completion owed to it has left
  task gap_settle(int s, int unsigned max_cycles = 4000);
    int unsigned waited;
    waited = 0;
    while ((!env.ctrl[s].rx_idle() || env.sb.exp_cpl[s].size() > 0) && waited < max_cycles) begin
      cycles(1, s);
      waited++;
    end
    cycles(20, s);
  endtask

  // Write of the given dwords with byte enables of the test's choice
  function bn_pred gap_write_be(int s, logic [12:0] offset, logic [31:0] data[$], logic [3:0] first_be,
                                logic [3:0] last_be);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b1, BAR0 + 64'(offset), 4 * data.size(), env_t::SHARED_RID, 10'd0, BAR_0);
    tlp.hdr[35:32] = first_be;
    tlp.hdr[39:36] = last_be;
    foreach (data[i]) for (int b = 0; b < 4; b++) tlp.payload.push_back(data[i][8*b+:8]);
    return env.send(s, tlp);
  endfunction

  static function logic [31:0] gap_merge(logic [31:0] old, logic [31:0] data, logic [3:0] enables);
    logic [31:0] result;
    result = old;
    for (int b = 0; b < 4; b++) if (enables[b]) result[8*b+:8] = data[8*b+:8];
    return result;
  endfunction

  static function logic [31:0] gap_byte_mask(logic [3:0] enables);
    return {{8{enables[3]}}, {8{enables[2]}}, {8{enables[1]}}, {8{enables[0]}}};
  endfunction

  // Configuration inputs of the controllers: RO and IDO enables, the max payload and read
  // request sizes, and the non-posted data credits that the bridge ignores
  task test_cfg_ports();
    setup();
    gap_attr_round();
    gap_size_round();
  endtask

  // Forwarded requests lose RO and IDO where the egress side has them disabled, completions
  // keep them, and neither the non-posted data credits nor a max payload size code above
  // 512 bytes stops traffic
  task gap_attr_round();
    bn_tlp tlp;
    bn_tlp request;
    bn_tlp parts[$];
    int unsigned reads_out;
    int unsigned cpls_out;
    gap_watch_start();

    // Turn off RO and IDO on both sides and give side B no non-posted data credits
    say("RO and IDO disabled at both sides, side B's NPD limit 0 and not infinite");
    for (int s = 0; s < 2; s++) begin
      env.model.side[s].cfg.ro_en = 1'b0;
      env.model.side[s].cfg.ido_en = 1'b0;
      env.drive_cfg(s);
    end
    env.ctrl[1].cred_inf[3] = 1'b0;
    env.ctrl[1].cred_adv[3] = 0;
    cycles(20);

    // Send writes and reads with every RO and IDO combination through both windows
    say("writes and reads from side A with every combination of RO and IDO");
    reads_out = env.ctrl[1].tx_first[CLS_NP];
    for (int k = 0; k < 8; k++) begin
      tlp = new();
      if (k < 4)
        tlp.make_request(k % 2 == 0, BAR2 + off(32'h6000 + 256 * k), 64, env_t::SHARED_RID,
                         k % 2 == 0 ? 10'd0 : env.take_tag(0), BAR_2);
      else
        tlp.make_request(k % 2 == 0, seg_address(0, 2, 256 * k), 64, env_t::SHARED_RID,
                         k % 2 == 0 ? 10'd0 : env.take_tag(0), BAR_4);
      tlp.set_attr(k[1], k[2]);
      if (k % 2 == 0) tlp.fill(k + 1);
      void'(env.send(0, tlp));
    end
    env.drain();
    env.check(env.ctrl[1].tx_first[CLS_NP] == reads_out + 4, $sformatf(
              "4 reads left side B with its NPD limit at 0 (%0d)",
              env.ctrl[1].tx_first[CLS_NP] - reads_out));
    for (int c = 0; c < 2; c++) begin
      foreach (gap_first[1][c][i])
      env.check(!hdr_ro(gap_first[1][c][i].hdr) && !hdr_ido(gap_first[1][c][i].hdr), $sformatf(
                "side B sent channel %0d header %032x with RO and IDO clear", c,
                gap_first[1][c][i].hdr));
    end

    // Answer reads with RO and IDO set, which the completions must keep
    say("side B's link partner answers with RO and IDO set, side A keeps them");
    env.completer_on[1] = 1'b0;
    reads_out = env.ctrl[1].tx_first[CLS_NP];
    cpls_out = env.ctrl[0].tx_first[CLS_CPL];
    for (int k = 0; k < 4; k++) void'(env.read(0, BAR2 + off(32'h7000 + 128 * k), 128, BAR_2));
    wait_tx(1, CLS_NP, reads_out + 4);
    cycles(20, 1);
    env.check(env.held_reads[1].size() == 4, $sformatf("4 reads held at side B (%0d)",
                                                        env.held_reads[1].size()));
    while (env.held_reads[1].size() > 0) begin
      request = env.held_reads[1].pop_front();
      parts.delete();
      env.completion_parts(1, request, parts);
      foreach (parts[i]) begin
        parts[i].set_attr(1'b1, 1'b1);
        void'(env.send(1, parts[i]));
      end
      env.model.read_by_tag[1].delete(int'(hdr_req_tag(request.hdr)));
    end
    env.completer_on[1] = 1'b1;
    env.drain();
    env.check(env.ctrl[0].tx_first[CLS_CPL] == cpls_out + 8, $sformatf(
              "8 completion parts reached side A (%0d)", env.ctrl[0].tx_first[CLS_CPL] - cpls_out));

    // Completions made by the bridge copy the attributes of their request
    say("UR and register read completions at side A copy RO and IDO of their request");
    env.set_seg(0, 5, env.seg_base(0, 5), 1'b0);
    for (int k = 0; k < 2; k++) begin
      tlp = new();
      if (k == 0)
        tlp.make_request(1'b0, seg_address(0, 5, 32'h40), 16, env_t::SHARED_RID, env.take_tag(0),
                         BAR_4);
      else
        tlp.make_request(1'b0, BAR0 + off(int'(REG_SPAD)), 4, env_t::SHARED_RID, env.take_tag(0),
                         BAR_0);
      tlp.set_attr(1'b1, 1'b1);
      void'(env.send(0, tlp));
    end
    env.drain();
    env.set_seg(0, 5, env.seg_base(0, 5), 1'b1);

    // Raise the max payload code to 4096 bytes, which the bridge takes as 512
    say("max payload size code 5 (4096 bytes) at both sides, 512-byte writes both ways");
    for (int s = 0; s < 2; s++) begin
      env.model.side[s].cfg.max_payload = 3'd5;
      env.drive_cfg(s);
    end
    cycles(20);
    for (int k = 0; k < 6; k++) begin
      void'(env.write(0, BAR2 + off(32'h8000 + 512 * k), 512, BAR_2, 60 + k));
      void'(env.write(1, BAR2 + off(32'h8000 + 512 * k), 512, BAR_2, 70 + k));
    end
    env.drain();

    // Put the controllers back as the other tests expect them
    for (int s = 0; s < 2; s++) begin
      env.model.side[s].cfg.ro_en = 1'b1;
      env.model.side[s].cfg.ido_en = 1'b1;
      env.model.side[s].cfg.max_payload = 3'd2;
      env.drive_cfg(s);
    end
    env.ctrl[1].cred_inf[3] = 1'b0;
    env.ctrl[1].cred_adv[3] = 64;
    cycles(20);
    gap_watch_stop();
    env.check(env.sb.pending() == 0, "every TLP of the attribute and size rounds matched the model");
  endtask

  // Writes past the other side's max payload size and reads past its max read request size
  // are unsupported, counted and reported, and requests within them pass
  task gap_size_round();
    bn_tlp tlp;
    bn_pred pred;
    int unsigned refused[2];
    int unsigned write_sizes[6] = '{4, 128, 129, 125, 126, 256};
    int unsigned write_pads[6] = '{0, 0, 0, 3, 3, 0};
    int unsigned read_sizes[7] = '{0, 256, 257, 253, 254, 1024, 4096};
    int unsigned read_pads[7] = '{0, 0, 0, 3, 3, 0, 0};
    for (int s = 0; s < 2; s++) env.reg_write(s, REG_CNT_UR, 0);
    env.drain();

    // Set a small max payload size at both sides and different read request sizes
    say("max payload 128 bytes at both sides, max read request 256 bytes at B and 512 at A");
    for (int s = 0; s < 2; s++) begin
      env.model.side[s].cfg.max_payload = 3'd0;
      env.model.side[s].cfg.max_read_req = s == 0 ? 3'd2 : 3'd1;
      env.drive_cfg(s);
    end
    cycles(20);
    refused = '{0, 0};

    // Send writes around the limit through both windows, both ways
    say("writes of 4 to 256 bytes, 125 and 126 of them at byte offset 3");
    for (int s = 0; s < 2; s++) begin
      foreach (write_sizes[k]) begin
        tlp = new();
        if (k % 2 == 0)
          tlp.make_request(1'b1, BAR2 + off(32'h1_0000 + 512 * k + write_pads[k]), write_sizes[k],
                           env_t::SHARED_RID, 10'd0, BAR_2);
        else
          tlp.make_request(1'b1, seg_address(s, 3, 512 * k + write_pads[k]), write_sizes[k],
                           env_t::SHARED_RID, 10'd0, BAR_4);
        tlp.fill(80 + k);
        pred = env.send(s, tlp);
        if (pred.err_valid && pred.err_kind == ERR_UR) refused[s]++;
      end
    end

    // Send reads around each side's read limit
    say("reads of 0 to 4096 bytes, 253 and 254 of them at byte offset 3");
    for (int s = 0; s < 2; s++) begin
      foreach (read_sizes[k]) begin
        pred = env.read(s, BAR2 + off(32'h2_0000 + 8192 * k + read_pads[k]), read_sizes[k], BAR_2);
        if (pred.err_valid && pred.err_kind == ERR_UR) refused[s]++;
      end
      pred = env.read(s, BAR2 + off(32'h3_0000), s == 0 ? 260 : 516, BAR_2);
      if (pred.err_valid && pred.err_kind == ERR_UR) refused[s]++;
      pred = env.read(s, BAR2 + off(32'h3_1000), s == 0 ? 512 : 256, BAR_2);
      if (pred.err_valid && pred.err_kind == ERR_UR) refused[s]++;
    end
    env.drain(20000);
    say($sformatf("%0d requests refused at side A and %0d at side B", refused[0], refused[1]));
    env.check(refused[0] == 9 && refused[1] == 6, $sformatf(
              "the model refuses 9 requests at A and 6 at B (%0d, %0d)", refused[0], refused[1]));

    // Read the counters of both sides
    for (int s = 0; s < 2; s++) void'(env.reg_read_expect(s, REG_CNT_UR, refused[s]));
    env.drain();

    // Put the sizes back
    for (int s = 0; s < 2; s++) begin
      env.model.side[s].cfg.max_payload = 3'd2;
      env.model.side[s].cfg.max_read_req = 3'd5;
      env.drive_cfg(s);
    end
    cycles(20);
    env.check(env.sb.pending() == 0, "every request around the size limits matched the model");
  endtask

  // Unsupported write to BAR 1 at side s, one of a numbered set
  function bn_pred gap_bad_write(int s, int unsigned number);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b1, BAR2 + off(32'h9000 + 64 * number), 4, env_t::SHARED_RID, 10'(number),
                     BAR_1);
    tlp.fill(number + 1);
    return env.send(s, tlp);
  endfunction

  // The error report queue holds four reports, an event that finds it full sets
  // ERR_STATUS.OVERFLOW and still counts and raises the error vector, and the status and
  // counter registers clear only as their access types allow
  task test_err_overflow();
    bn_pred preds[$];
    bn_tlp tlp;
    int unsigned vectors_before;
    int unsigned vectors;
    int unsigned requests;
    int unsigned doorbells;
    int unsigned messages;
    int unsigned waited;
    setup(1'b0);
    for (int i = 0; i < 6; i++) env.reg_write(0, REG_CNT_UR + 13'(4 * i), 0);
    env.reg_write(0, REG_ERR_STATUS, 32'h1);
    env.reg_write(0, REG_COALESCE, 0);
    env.drain();
    gap_watch_start();

    // Hold the error and MSI-X readies low, fill the queue and add a doorbell and a message
    say("side A's error and MSI-X readies held low, four unsupported writes fill its report queue");
    say("side B rings doorbell 6 and sends message 1 to side A meanwhile");
    env.ctrl[0].err_ready_pct = 0;
    env.ctrl[0].msix_ready_pct = 0;
    cycles(4, 0);
    vectors_before = env.vector_count(0, VEC_ERR);
    doorbells = env.vector_count(0, 6);
    messages = env.vector_count(0, VEC_MSG);
    requests = env.ctrl[0].msix_log.size();
    for (int k = 0; k < 4; k++) begin
      preds.push_back(gap_bad_write(0, k));
      if (k == 1) env.reg_write(1, REG_PEER_DB_SET, 32'h0000_0040);
      if (k == 2) env.reg_write(1, REG_PEER_MSG + 13'd4, 32'h0dd0_0001);
    end
    gap_settle(0);
    gap_settle(1);
    cycles(100, 0);
    env.check(gap_reports[0].size() == 0 && env.ctrl[0].msix_log.size() == requests, $sformatf(
              "no report and no MSI-X request taken while the readies are low (%0d, %0d)",
              gap_reports[0].size(), env.ctrl[0].msix_log.size() - requests));

    // Take the MSI-X requests
    say("MSI-X ready high again, the three pending vectors are requested");
    env.ctrl[0].msix_ready_pct = 100;
    cycles(100, 0);
    vectors = env.vector_count(0, VEC_ERR);
    doorbells = env.vector_count(0, 6) - doorbells;
    messages = env.vector_count(0, VEC_MSG) - messages;
    env.check(vectors > vectors_before && doorbells > 0 && messages > 0, $sformatf(
              "error, doorbell and message vectors requested (%0d, %0d, %0d requests)",
              vectors - vectors_before, doorbells, messages));
    env.check(gap_msix_unstable[0] == 0, $sformatf(
              "an MSI-X request held by a low ready stayed unchanged (%0d cycles changed)",
              gap_msix_unstable[0]));

    // One more event finds the queue full
    say("a fifth unsupported write finds the queue full");
    preds.push_back(gap_bad_write(0, 4));
    gap_settle(0);
    cycles(100, 0);
    env.check(env.vector_count(0, VEC_ERR) > vectors, $sformatf(
              "the unreported fifth event requested the error vector (%0d requests before, %0d after)",
              vectors, env.vector_count(0, VEC_ERR)));
    void'(env.reg_read_expect(0, REG_ERR_STATUS, 32'h1));
    void'(env.reg_read_expect(0, REG_CNT_UR, 5));
    gap_settle(0);

    // Give the ready back and take the four queued reports in order
    say("error ready high again, the queued reports leave in event order");
    env.ctrl[0].err_ready_pct = 100;
    cycles(100, 0);
    env.check(gap_reports[0].size() == 4, $sformatf(
              "exactly the 4 queued reports were taken (%0d)", gap_reports[0].size()));
    foreach (gap_reports[0][i]) begin
      if (i < 5)
        env.check(gap_reports[0][i].kind == ERR_UR && gap_reports[0][i].hdr == preds[i].request.hdr,
                  $sformatf("report %0d is ERR_UR of write %0d as received (type %0d, %032x)", i, i,
                            gap_reports[0][i].kind, gap_reports[0][i].hdr));
    end
    env.check(gap_unstable[0] == 0, $sformatf(
              "a report held by a low ready stayed unchanged (%0d cycles changed)", gap_unstable[0]));
    env.sb.withdraw(preds[4]);

    // A new event after the overflow is reported again
    say("a sixth unsupported write with the queue empty is reported");
    preds.push_back(gap_bad_write(0, 5));
    gap_settle(0);
    cycles(50, 0);
    env.check(gap_reports[0].size() == 5 && gap_reports[0][gap_reports[0].size() - 1].hdr
              == preds[5].request.hdr, $sformatf("the sixth write was reported (%0d reports)",
                                                 gap_reports[0].size()));

    // Check the register access types of ERR_STATUS and the counters
    say("ERR_STATUS keeps OVERFLOW on a write of 0 and on reads, and clears it on a write of 1");
    env.reg_write(0, REG_ERR_STATUS, 32'h0);
    void'(env.reg_read_expect(0, REG_ERR_STATUS, 32'h1));
    void'(env.reg_read_expect(0, REG_ERR_STATUS, 32'h1));
    env.reg_write(0, REG_ERR_STATUS, 32'h1);
    void'(env.reg_read_expect(0, REG_ERR_STATUS, 32'h0));
    say("CNT_UR keeps its count on reads and on a write without byte enables, and clears on one enabled byte");
    void'(env.reg_read_expect(0, REG_CNT_UR, 6));
    void'(env.reg_read_expect(0, REG_CNT_UR, 6));
    tlp = new();
    tlp.make_request(1'b1, BAR0 + off(int'(REG_CNT_UR)), 0, env_t::SHARED_RID, 10'd0, BAR_0);
    tlp.fill(7);
    void'(env.send(0, tlp));
    void'(env.reg_read_expect(0, REG_CNT_UR, 6));
    void'(gap_write_be(0, REG_CNT_UR, '{32'hffff_ffff}, 4'b0100, 4'b0000));
    void'(env.reg_read_expect(0, REG_CNT_UR, 0));
    env.reg_write(0, REG_DB_STATUS, 32'h0000_0040);
    env.reg_write(0, REG_MSG_STATUS, 32'h0000_0002);
    gap_settle(0);
    waited = 0;
    while (env.sb.pending() > 0 && waited < 2000) begin
      cycles(1, 0);
      waited++;
    end
    gap_watch_stop();
    env.check(env.sb.pending() == 0, "every report and register read of the overflow test matched");
  endtask

  // Reads leave in arrival order: an IDO read or completion of another requester passes
  // posted writes held at the port, but an IDO read never passes an earlier plain read
  task test_np_order();
    logic [15:0] writer;
    logic [15:0] other;
    logic [19:0] expected[3];
    logic [19:0] seen;
    bn_tlp tlp;
    int unsigned reads_out;
    int unsigned cpls_out;
    int unsigned posted_out;
    int unsigned first;
    setup();
    writer = env.host_rid(0, 5);
    other = env.host_rid(0, 3);
    gap_watch_start();

    // Hold two writes of one requester at side B's posted ready
    say("two writes of one requester held at side B's posted ready");
    env.ctrl[1].tx_ready_pct[0] = 0;
    cycles(4, 1);
    reads_out = env.ctrl[1].tx_first[CLS_NP];
    cpls_out = env.ctrl[1].tx_first[CLS_CPL];
    posted_out = env.ctrl[1].tx_p_taken;
    first = gap_first[1][1].size();
    for (int k = 0; k < 2; k++)
    void'(env.write(0, BAR2 + off(32'ha000 + 512 * k), 512, BAR_2, 40 + k, writer));
    cycles(100, 1);

    // An IDO read of another requester passes them
    say("an IDO read of another requester passes the held writes");
    void'(ido_read(0, BAR2 + off(32'hb000), 64, other));
    wait_tx(1, CLS_NP, reads_out + 1, 400);
    env.check(env.ctrl[1].tx_first[CLS_NP] == reads_out + 1 && env.ctrl[1].tx_p_taken == posted_out,
              "the IDO read left side B while the writes were held");

    // An IDO completion of another completer ID passes them too
    say("an IDO completion toward side B with another completer ID passes the held writes");
    env.completer_id[0] = other;
    tlp = new();
    tlp.make_request(1'b0, BAR2 + off(32'hb800), 64, env_t::SHARED_RID, env.take_tag(1), BAR_2);
    tlp.set_attr(1'b1, 1'b0);
    void'(env.send(1, tlp));
    wait_tx(1, CLS_CPL, cpls_out + 1, 1000);
    env.check(env.ctrl[1].tx_first[CLS_CPL] == cpls_out + 1 && env.ctrl[1].tx_p_taken == posted_out,
              "the IDO completion left side B while the writes were held");

    // A plain read waits for the writes, and a later IDO read waits behind it
    say("a plain read, then an IDO read of the same other requester");
    void'(env.read(0, BAR2 + off(32'hc000), 64, BAR_2, other));
    cycles(20, 0);
    void'(ido_read(0, BAR2 + off(32'hc800), 64, other));
    cycles(400, 1);
    env.check(env.ctrl[1].tx_first[CLS_NP] == reads_out + 1, $sformatf(
              "neither read left while the writes were held (%0d left)",
              env.ctrl[1].tx_first[CLS_NP] - reads_out - 1));

    // Give the ready back and check the order of the reads
    say("posted ready back, the reads leave in arrival order");
    env.ctrl[1].tx_ready_pct[0] = 100;
    env.drain();
    expected = '{20'hb000, 20'hc000, 20'hc800};
    env.check(gap_first[1][1].size() == first + 3, $sformatf(
              "3 reads left side B (%0d)", gap_first[1][1].size() - first));
    for (int k = 0; k < 3 && first + k < gap_first[1][1].size(); k++) begin
      seen = hdr_addr(gap_first[1][1][first+k].hdr) [19:0];
      env.check(seen == expected[k], $sformatf("read %0d at side B is at offset 0x%05x (0x%05x)",
                                               k, expected[k], seen));
    end
    env.completer_id[0] = 16'h0900;
    gap_watch_stop();
  endtask

  // Byte enables of register writes, reserved bits, unmapped and read-only offsets, write-only
  // peer registers and reads without side effects
  task test_reg_bytes();
    logic [31:0] old;
    logic [31:0] peer_db;
    logic [12:0] offsets[$];
    setup(1'b0);
    for (int s = 0; s < 2; s++) begin
      say($sformatf("side %s: byte-enabled scratchpad writes", s == 0 ? "A" : "B"));
      env.reg_write(s, REG_SPAD, 32'h1122_3344);
      env.reg_write(s, REG_SPAD + 13'd8, 32'h0102_0304);
      env.reg_write(s, REG_SPAD + 13'd12, 32'h0506_0708);
      void'(gap_write_be(s, REG_SPAD, '{32'haabb_ccdd}, 4'b0010, 4'b0000));
      env.model.side[s].spad[0] = 32'h1122_cc44;
      void'(gap_write_be(s, REG_SPAD, '{32'h5566_7788}, 4'b1001, 4'b0000));
      env.model.side[s].spad[0] = 32'h5522_cc88;
      void'(gap_write_be(s, REG_SPAD + 13'd8, '{32'hdead_beef, 32'hfeed_f00d}, 4'b1110, 4'b0001));
      env.model.side[s].spad[2] = 32'hdead_be04;
      env.model.side[s].spad[3] = 32'h0506_070d;
      void'(env.reg_read(s, REG_SPAD));
      void'(env.reg_read(s, REG_SPAD + 13'd8, 2));
      env.drain();

      // CTRL keeps its bits on a write that enables only reserved bytes or none
      say("CTRL written with only its reserved byte 1 enabled, and with no byte enabled");
      old = env.model.side[s].ctrl;
      void'(gap_write_be(s, REG_CTRL, '{32'hffff_ff00}, 4'b0010, 4'b0000));
      void'(gap_write_be(s, REG_CTRL, '{32'h0000_0000}, 4'b0000, 4'b0000));
      env.model.side[s].ctrl = old;
      void'(env.reg_read(s, REG_CTRL));
      void'(env.write(s, BAR2 + off(32'h5000), 64, BAR_2, 90 + s));
      env.drain();

      // Reserved bits read 0
      say("reserved bits of the translation, timing, vector and table registers read 0");
      env.reg_write(s, REG_BAR2_XLAT_LO, 32'hffff_ffff);
      env.reg_write(s, REG_BAR_SIZE, 32'hc0c0_1414);
      env.reg_write(s, REG_CPL_TIMEOUT, 32'hff00_0000 | 32'(CPL_TIMEOUT_RESET_DEFAULT));
      env.reg_write(s, REG_L1_HYST, 32'hffff_ff20);
      env.reg_write(s, REG_COALESCE, 32'hffff_0000);
      env.reg_write(s, REG_VEC_MAP + 13'd20, 32'hffff_f805);
      env.reg_write(s, REG_SEG_TABLE + 13'd24, 32'habcd_efff);
      env.reg_write(s, REG_RID_TABLE + 13'd8, 32'hffff_0000 | 32'(env.host_rid(s, 2)));
      offsets = '{REG_BAR2_XLAT_LO, REG_BAR_SIZE, REG_CPL_TIMEOUT, REG_L1_HYST, REG_COALESCE,
                  REG_VEC_MAP + 13'd20, REG_SEG_TABLE + 13'd24, REG_RID_TABLE + 13'd8};
      foreach (offsets[i]) void'(env.reg_read(s, offsets[i]));
      env.drain();
      env.reg_write(s, REG_BAR2_XLAT_LO, 32'h4000_0000 + 32'(s) * 32'h1000_0000);
      env.reg_write(s, REG_VEC_MAP + 13'd20, 32'd5);
      env.set_seg(s, 3, env.seg_base(s, 3), 1'b1);
      env.drain();

      // Unmapped and read-only offsets keep reading their values after writes
      say("writes to unmapped offsets, table entries past the tables and read-only registers");
      offsets = '{13'h030, 13'h03c, 13'h058, 13'h07c, 13'h094, 13'h0fc, 13'h180, 13'h1fc, 13'h220,
                  13'h250, 13'h3fc, 13'h800, 13'hffc, REG_ID, REG_CAP, REG_STATUS};
      if (env.model.num_segs < MAX_SEGS) begin
        offsets.push_back(REG_SEG_TABLE + 13'(8 * env.model.num_segs));
        offsets.push_back(REG_SEG_TABLE + 13'(8 * env.model.num_segs) + 13'd4);
      end
      if (env.model.num_rids < MAX_RIDS) offsets.push_back(REG_RID_TABLE + 13'(4 * env.model.num_rids));
      foreach (offsets[i]) env.reg_write(s, offsets[i], 32'h8000_0001);
      foreach (offsets[i]) void'(env.reg_read(s, offsets[i]));
      void'(env.reg_read(s, REG_SEG_TABLE, 2));
      void'(env.reg_read(s, REG_RID_TABLE));
      env.drain();

      // Segment 0 and the first requester still translate and pass the check
      say("segment 0 and requester-ID entry 0 still in use after the writes past the tables");
      void'(env.write(s, seg_address(s, 0, 32'h100), 128, BAR_4, 95 + s));
      void'(env.read(s, seg_address(s, 0, 32'h180), 32, BAR_4));
      env.drain();
    end

    // Write-only and unmapped peer registers
    say("reads of write-only peer registers return 0, writes to unmapped peer offsets do nothing");
    env.reg_write(1, REG_DB_STATUS, 32'hffff_ffff);
    env.reg_write(1, REG_MSG_STATUS, 32'hf);
    env.drain();
    peer_db = env.model.side[1].db_status;
    offsets = '{13'h1004, 13'h1100, 13'h11fc, 13'h1220, 13'h1250, 13'h1ffc};
    foreach (offsets[i]) env.reg_write(0, offsets[i], 32'hffff_ffff);
    env.drain();
    foreach (offsets[i]) void'(env.reg_read(0, offsets[i]));
    void'(env.reg_read(0, REG_PEER_DB_SET));
    void'(env.reg_read(0, REG_PEER_MSG));
    void'(env.reg_read(0, REG_PEER_MSG + 13'd12));
    void'(env.reg_read(1, REG_DB_STATUS));
    void'(env.reg_read(1, REG_MSG_STATUS));
    for (int i = 0; i < NUM_SPADS; i++) void'(env.reg_read(1, REG_SPAD + 13'(4 * i)));
    env.drain();
    env.check(env.model.side[1].db_status == peer_db, "the model saw no doorbell either");

    // Byte enables of a write-1-to-clear register, and reads that leave it alone
    say("DB_STATUS cleared through one enabled byte, and read twice");
    env.reg_write(0, REG_PEER_DB_SET, 32'h0101_0101);
    env.reg_write(0, REG_PEER_MSG + 13'd8, 32'h600d_cafe);
    env.drain();
    old = env.model.side[1].db_status;
    void'(gap_write_be(1, REG_DB_STATUS, '{32'hffff_ffff}, 4'b0001, 4'b0000));
    env.model.side[1].db_status = old & ~gap_byte_mask(4'b0001);
    void'(env.reg_read(1, REG_DB_STATUS));
    void'(env.reg_read(1, REG_DB_STATUS));
    void'(env.reg_read(1, REG_MSG_IN + 13'd8));
    void'(env.reg_read(1, REG_MSG_STATUS));
    void'(env.reg_read(1, REG_MSG_STATUS));
    env.drain();
    env.reg_write(1, REG_DB_STATUS, 32'hffff_ffff);
    env.reg_write(1, REG_MSG_STATUS, 32'hf);
    env.drain();
    env.check(env.sb.pending() == 0, "every register access matched the model");
  endtask

  // Windows at their smallest sizes on one side and at 256 MB on the other: offsets, segment
  // selection, limits and translation follow BAR_SIZE
  task test_bar_sizes();
    int unsigned small_bar4;
    int unsigned big_seg;
    int unsigned offsets[$];
    int unsigned segs[$];
    setup();
    small_bar4 = 12 + $clog2(env.model.num_segs);
    big_seg = 1 << (28 - $clog2(env.model.num_segs));

    // Set the sizes and limits of both sides
    say($sformatf("side A with BAR2 of 4 KB and BAR4 of %0d KB, side B with both at 256 MB",
                  (1 << small_bar4) / 1024));
    env.reg_write(0, REG_BAR_SIZE, {18'h0, 6'(small_bar4), 2'b0, 6'd12});
    env.reg_write(0, REG_BAR2_LIMIT, 32'h0000_0c00);
    env.reg_write(1, REG_BAR_SIZE, {18'h0, 6'd28, 2'b0, 6'd28});
    env.reg_write(1, REG_BAR2_LIMIT, 32'h0800_0000);
    env.drain();

    // Send through side A's BAR2 at host addresses whose upper bits vary
    say("side A: BAR2 requests inside and past a 3 KB limit, host bits above the BAR ignored");
    for (int k = 0; k < 8; k++) begin
      void'(env.write(0, BAR2 + off(32'h1000 * (37 * k) + 32'h180 * k), 64, BAR_2, 100 + k));
      void'(env.read(0, BAR2 + off(32'h1000 * (11 * k) + 32'h180 * k + 32'h40), 60, BAR_2));
    end
    void'(env.write(0, BAR2 + off(32'h3bf0), 32, BAR_2, 110));
    void'(env.write(0, BAR2 + off(32'h5c00), 4, BAR_2, 111));
    void'(env.read(0, BAR2 + off(32'h2bfc), 8, BAR_2));
    void'(env.read(0, BAR2 + off(32'h2bf8), 8, BAR_2));
    env.drain();

    // Send through side A's 4 KB segments, also past a segment end
    say("side A: BAR4 requests to 4 KB segments, with host bits above the BAR set");
    segs = '{0, 1, 3, env.model.num_segs - 1};
    foreach (segs[i]) begin
      void'(env.write(0, seg_address(0, segs[i], 32'h2a0) + (off(i + 1) << small_bar4), 128, BAR_4,
                      120 + i));
      void'(env.read(0, seg_address(0, segs[i], 32'hf00) + (off(i + 2) << small_bar4), 256, BAR_4));
    end
    void'(env.write(0, seg_address(0, 2, 32'hfc0), 128, BAR_4, 125));
    void'(env.read(0, seg_address(0, 2, 32'hff0), 32, BAR_4));
    env.drain();

    // Send through side B's 256 MB windows
    say($sformatf("side B: BAR2 requests up to a 128 MB limit and BAR4 requests to %0d MB segments",
                  big_seg >> 20));
    offsets = '{32'h40, 32'h0123_4560, 32'h07ff_ff00, 32'h0800_0000, 32'h0fff_ff00};
    foreach (offsets[i]) begin
      void'(env.write(1, BAR2 + off(offsets[i]), 256, BAR_2, 130 + i));
      void'(env.read(1, BAR2 + off(offsets[i] + 32'h80), 128, BAR_2));
    end
    offsets = '{32'h100, big_seg / 2 + 32'h3400, big_seg - 32'h1000};
    segs = '{1, 2, env.model.num_segs - 1};
    foreach (segs[i]) begin
      foreach (offsets[j]) begin
        void'(env.write(1, seg_address(1, segs[i], offsets[j]), 200, BAR_4, 140 + 4 * i + j));
        void'(env.read(1, seg_address(1, segs[i], offsets[j] + 32'h400), 512, BAR_4));
      end
    end
    env.drain(20000);

    // Put the sizes and limits back
    for (int s = 0; s < 2; s++) begin
      env.reg_write(s, REG_BAR_SIZE, 32'h0000_1414);
      env.reg_write(s, REG_BAR2_LIMIT, 32'h0010_0000);
    end
    env.drain();
    env.check(env.sb.pending() == 0, "every request through the resized windows matched the model");
  endtask

  // Bridge tags stay below NUM_TAGS with bits 9:8 clear, are unique while in use, come back in
  // the order they were freed, and time out between 7 and 8 ticks after their reads left,
  // reported one per cycle with the lowest tag first in each tick
  task test_tag_order();
    localparam int unsigned TICK = 256;
    bit fresh;
    bit used[int unsigned];
    bn_tlp request;
    bn_tlp parts[$];
    int unsigned tags;
    int unsigned reads_out;
    int unsigned issued[$];
    int unsigned freed[$];
    int unsigned leave[int unsigned];
    int unsigned order[$];
    int unsigned tag;
    int unsigned first;
    int unsigned misplaced;
    int unsigned late;
    int unsigned early;
    int unsigned unsorted;
    int unsigned groups;
    fresh = !started;
    setup();
    tags = env.model.num_tags;
    env.reg_write(1, REG_CNT_TIMEOUT, 0);
    env.drain();
    gap_watch_start();

    // Every tag in use, none answered
    say($sformatf("%0d reads from side A held by side B's link partner", tags));
    env.completer_on[1] = 1'b0;
    reads_out = env.ctrl[1].tx_first[CLS_NP];
    for (int k = 0; k < tags; k++) void'(env.read(0, BAR2 + off(64 * k), 64, BAR_2));
    wait_tx(1, CLS_NP, reads_out + tags, 20000);
    cycles(20, 1);
    env.check(env.held_reads[1].size() == tags, $sformatf("%0d reads reached side B (%0d)", tags,
                                                          env.held_reads[1].size()));
    foreach (env.held_reads[1][i]) begin
      tag = int'(hdr_req_tag(env.held_reads[1][i].hdr));
      issued.push_back(tag);
      env.check(tag < tags && !used.exists(tag), $sformatf(
                "read %0d has bridge tag %0d, below %0d and not in use", i, tag, tags));
      used[tag] = 1'b1;
    end
    if (fresh) begin
      misplaced = 0;
      foreach (issued[i]) if (issued[i] != i) misplaced++;
      env.check(misplaced == 0, $sformatf(
                "after power-up the tags were issued in ascending order (%0d out of place)",
                misplaced));
    end

    // Answer the reads in a shuffled order, one completion each
    say("completions free the tags in a shuffled order");
    for (int i = 0; i < tags; i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      request = env.held_reads[1][order[i]];
      parts.delete();
      env.completion_parts(1, request, parts);
      foreach (parts[p]) void'(env.send(1, parts[p]));
      tag = int'(hdr_req_tag(request.hdr));
      freed.push_back(tag);
      env.model.read_by_tag[1].delete(tag);
    end
    env.held_reads[1].delete();
    env.drain(20000);

    // Issue as many reads again with a short completion tick at side B
    say($sformatf("%0d more reads take the tags in the order they were freed, tick %0d cycles",
                  tags, TICK));
    env.reg_write(1, REG_CPL_TIMEOUT, TICK);
    env.drain();
    first = gap_first[1][1].size();
    reads_out = env.ctrl[1].tx_first[CLS_NP];
    for (int k = 0; k < tags; k++) void'(env.read(0, BAR2 + off(32'h4_0000 + 64 * k), 64, BAR_2));
    wait_tx(1, CLS_NP, reads_out + tags, 20000);
    cycles(20, 1);
    env.check(env.held_reads[1].size() == tags, $sformatf("%0d reads reached side B (%0d)", tags,
                                                          env.held_reads[1].size()));
    unsorted = 0;
    foreach (env.held_reads[1][i]) begin
      tag = int'(hdr_req_tag(env.held_reads[1][i].hdr));
      if (i < freed.size() && tag != freed[i]) unsorted++;
      env.expect_owed(0, env.model.read_by_tag[1][tag], CPL_CA);
      env.model.read_by_tag[1].delete(tag);
    end
    env.check(unsorted == 0, $sformatf("the tags came back in the order they were freed (%0d differ)",
                                       unsorted));
    for (int i = first; i < gap_first[1][1].size(); i++)
    leave[int'(hdr_req_tag(gap_first[1][1][i].hdr))] = gap_first[1][1][i].cycle;

    // Let every read time out
    say("none is answered, so every read times out");
    env.sb.optional_err[1][ERR_CPL_TIMEOUT] = 1'b1;
    env.drain(12 * TICK);
    cycles(2 * TICK, 1);
    env.check(gap_reports[1].size() == tags, $sformatf("%0d timeout reports at side B (%0d)", tags,
                                                       gap_reports[1].size()));
    late = 0;
    early = 0;
    unsorted = 0;
    groups = 0;
    foreach (gap_reports[1][i]) begin
      tag = int'(cpl_tag(gap_reports[1][i].hdr));
      if (gap_reports[1][i].kind != ERR_CPL_TIMEOUT || cpl_status(gap_reports[1][i].hdr) != CPL_CA
          || cpl_req_id(gap_reports[1][i].hdr) != env.model.side[1].cfg.func_id
          || cpl_completer_id(gap_reports[1][i].hdr) != 16'h0 || !leave.exists(tag)) begin
        env.check(1'b0, $sformatf("report %0d is a timeout of a read that left: type %0d, %032x", i,
                                  gap_reports[1][i].kind, gap_reports[1][i].hdr));
        continue;
      end
      if (gap_reports[1][i].cycle < leave[tag] + 7 * TICK) early++;
      if (gap_reports[1][i].cycle > leave[tag] + 8 * TICK + tags + 16) late++;

      // Reports of one tick come one per cycle, so a gap starts the next tick's group
      if (i == 0 || gap_reports[1][i].cycle > gap_reports[1][i-1].cycle + 8) groups++;
      else if (tag < int'(cpl_tag(gap_reports[1][i-1].hdr))) unsorted++;
    end
    say($sformatf("timeout reports in %0d groups", groups));
    env.check(early == 0 && late == 0, $sformatf(
              "every timeout reported 7 to 8 ticks after its read left (%0d early, %0d late)",
              early, late));
    env.check(unsorted == 0, $sformatf(
              "reports of one tick come lowest tag first (%0d out of order)", unsorted));
    void'(env.reg_read_expect(1, REG_CNT_TIMEOUT, tags));
    env.drain();
    env.held_reads[1].delete();
    env.sb.optional_err[1].delete();

    // Wait out the quarantine, then check that reads complete again
    say("quarantine over, reads complete again");
    cycles(9 * TICK, 1);
    env.completer_on[1] = 1'b1;
    env.reg_write(1, REG_CPL_TIMEOUT, 32'(CPL_TIMEOUT_RESET_DEFAULT));
    for (int k = 0; k < 8; k++) void'(env.read(0, BAR2 + off(32'h6_0000 + 256 * k), 256, BAR_2));
    env.drain();
    gap_watch_stop();
    env.check(env.sb.pending() == 0, "every completion of the tag test matched the model");
  endtask

  // A write that side y admitted just before side x's link goes down, with its beats sent 30
  // cycles apart by y's controller, against the local containment bound of side x
  task test_drain_gapped();
    bn_tlp tlp;
    int y;
    int unsigned taken;
    int unsigned waited;
    setup(1'b0);
    for (int x = 0; x < 2; x++) env.reg_write(x, REG_CNT_PEER_DROP, 0);
    env.drain();
    for (int x = 0; x < 2; x++) begin
      y = 1 - x;

      // Start a 512-byte write at y with idle cycles between its beats
      say($sformatf("side %s sends a 512-byte write toward side %s, 30 idle cycles between beats",
                    y == 0 ? "A" : "B", x == 0 ? "A" : "B"));
      env.ctrl[y].rx_beat_gap_min = 30;
      env.ctrl[y].rx_beat_gap_max = 30;
      taken = env.ctrl[y].rx_first[CLS_P];
      tlp = new();
      tlp.make_request(1'b1, BAR2 + off(32'h2000), 512, env_t::SHARED_RID, 10'd0, BAR_2);
      tlp.fill(150 + x);
      env.send_egress_drop(y, tlp);
      waited = 0;
      while (env.ctrl[y].rx_first[CLS_P] == taken && waited < 1000) begin
        cycles(1, y);
        waited++;
      end
      env.check(env.ctrl[y].rx_first[CLS_P] == taken + 1, "the first beat of the write was taken");

      // Take x's link down two cycles later and keep it down until the write has arrived
      cycles(2, y);
      say($sformatf("side %s's link goes down two cycles after the first beat was taken",
                    x == 0 ? "A" : "B"));
      env.model.side[x].link = LINK_DOWN;
      env.ctrl[x].set_link(LINK_DOWN);
      cycles(400, x);
      env.check(env.ctrl[y].rx_idle(), $sformatf("side %s sent the last beat while the link was down",
                                                 y == 0 ? "A" : "B"));
      env.model.side[x].link = LINK_L0;
      env.ctrl[x].set_link(LINK_L0);
      env.ctrl[y].rx_beat_gap_min = 0;
      env.ctrl[y].rx_beat_gap_max = 0;
      cycles(200, x);

      // The write is counted as dropped at x's egress, and traffic flows again
      void'(env.reg_read_expect(x, REG_CNT_PEER_DROP, 1));
      void'(env.write(y, BAR2 + off(32'h3000), 512, BAR_2, 160 + x));
      env.drain();
    end
    env.check(env.sb.pending() == 0, "nothing of the gapped writes reached the down side");
  endtask

  // The same gapped write, with x's link back after the shortest down allowed while y still
  // sends its beats. The write must reach x whole or be dropped whole.
  task test_drain_gapped_short();
    bn_tlp tlp;
    bn_pred pred;
    int y;
    int unsigned taken;
    int unsigned waited;
    int unsigned bound;
    int unsigned first_out;
    int unsigned p_count;
    int unsigned rid;
    int unsigned last;
    bit had_last;
    bit delivered;

    // Local containment bound at the default queue depths
    bound = 2 * (MAX_PAYLOAD_BYTES * 8 / DATA_W + 8) + 8 + 8 + env.np_depth + 16;
    setup(1'b0);
    for (int x = 0; x < 2; x++) env.reg_write(x, REG_CNT_PEER_DROP, 0);
    env.drain();
    for (int x = 0; x < 2; x++) begin
      y = 1 - x;

      // Expect the write at x, and keep the model's posted count to take it back if dropped
      say($sformatf("side %s sends a 512-byte write toward side %s, 30 idle cycles between beats",
                    y == 0 ? "A" : "B", x == 0 ? "A" : "B"));
      env.ctrl[y].rx_beat_gap_min = 30;
      env.ctrl[y].rx_beat_gap_max = 30;
      taken = env.ctrl[y].rx_first[CLS_P];
      first_out = env.ctrl[x].tx_first[CLS_P];
      tlp = new();
      tlp.make_request(1'b1, BAR2 + off(32'h2800), 512, env_t::SHARED_RID, 10'd0, BAR_2);
      tlp.fill(170 + x);
      rid = int'(hdr_req_id(tlp.hdr));
      p_count = env.model.p_count[y];
      had_last = env.model.p_last_of_rid[y].exists(rid);
      if (had_last) last = env.model.p_last_of_rid[y][rid];
      pred = env.send(y, tlp);
      waited = 0;
      while (env.ctrl[y].rx_first[CLS_P] == taken && waited < 1000) begin
        cycles(1, y);
        waited++;
      end
      env.check(env.ctrl[y].rx_first[CLS_P] == taken + 1, "the first beat of the write was taken");

      // Take x's link down two cycles later for the local containment bound only
      cycles(2, y);
      say($sformatf("side %s's link goes down for %0d cycles, two cycles after the first beat",
                    x == 0 ? "A" : "B", bound));
      env.model.side[x].link = LINK_DOWN;
      env.ctrl[x].set_link(LINK_DOWN);
      cycles(bound, x);
      env.check(!env.ctrl[y].rx_idle(), $sformatf("side %s still sends the write as the link returns",
                                                  y == 0 ? "A" : "B"));
      env.model.side[x].link = LINK_L0;
      env.ctrl[x].set_link(LINK_L0);

      // Let the last beat arrive and the write leave or be dropped
      waited = 0;
      while (!env.ctrl[y].rx_idle() && waited < 4000) begin
        cycles(1, y);
        waited++;
      end
      env.check(env.ctrl[y].rx_idle(), "the last beat of the write was taken");
      env.ctrl[y].rx_beat_gap_min = 0;
      env.ctrl[y].rx_beat_gap_max = 0;
      cycles(300, x);

      // Take back the expectation of a dropped write, then match the outcome at x's port
      delivered = 1'b1;
      foreach (env.sb.exp_p[x][i]) if (env.sb.exp_p[x][i] == pred) delivered = 1'b0;
      if (!delivered) begin
        env.sb.withdraw(pred);
        env.model.p_count[y] = p_count;
        if (had_last) env.model.p_last_of_rid[y][rid] = last;
        else env.model.p_last_of_rid[y].delete(rid);
      end
      say($sformatf("the write was %s", delivered ? "delivered" : "dropped"));
      env.check(env.ctrl[x].tx_first[CLS_P] == first_out + (delivered ? 1 : 0), $sformatf(
                "side %s's port took %0d posted first beats for one write %s",
                x == 0 ? "A" : "B", env.ctrl[x].tx_first[CLS_P] - first_out,
                delivered ? "delivered" : "dropped"));
      void'(env.reg_read_expect(x, REG_CNT_PEER_DROP, delivered ? 0 : 1));
      env.reg_write(x, REG_CNT_PEER_DROP, 0);

      // Later traffic is exact
      void'(env.write(y, BAR2 + off(32'h3800), 512, BAR_2, 180 + x));
      void'(env.read(x, BAR2 + off(32'h3800), 512, BAR_2));
      env.drain();
    end
    env.check(env.sb.pending() == 0, "every write and read after the short downs matched the model");
  endtask

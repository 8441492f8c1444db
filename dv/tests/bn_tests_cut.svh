// Top-level tests: a forwarded write cut by a link down

  localparam int unsigned CUT_PULSE = 4;
  localparam int unsigned CUT_BEAT_BYTES = DATA_W / 8;
  localparam int unsigned CUT_AFTER = 3;
  localparam int unsigned CUT_SHORT = 4;

  // Port log of side x for one round
  bit cut_watch_on;
  int unsigned cut_down_cycles;
  int unsigned cut_continued;
  int unsigned cut_restarted;
  int unsigned cut_first_cycle;

  // Count the cycles in which side x's link shows down, then every posted beat presented after
  // the return that continues a TLP not started since, or starts the cut write again
  task cut_watch(int x, logic [HDR_W-1:0] cut_hdr);
    bit open_tlp;
    open_tlp = 1'b0;
    cut_down_cycles = 0;
    cut_continued = 0;
    cut_restarted = 0;
    cut_first_cycle = 0;
    while (cut_watch_on) begin
      @(posedge env.ctrl[x].vif.clk);
      if (env.ctrl[x].vif.link_state == LINK_DOWN) begin
        cut_down_cycles++;
        continue;
      end
      if (cut_down_cycles == 0) continue;
      if (!env.ctrl[x].vif.tx_p_valid || env.ctrl[x].vif.rst) continue;
      if (!open_tlp && !env.ctrl[x].vif.tx_sop) begin
        cut_continued++;
        if (cut_first_cycle == 0) cut_first_cycle = env.ctrl[x].cycle;
        say($sformatf("%s presents a posted beat outside a TLP after the return, dw_count %0d eop %0b",
                      env.ctrl[x].name, env.ctrl[x].vif.tx_dw_count, env.ctrl[x].vif.tx_eop));
      end
      if (env.ctrl[x].vif.tx_sop && env.ctrl[x].vif.tx_hdr == cut_hdr) begin
        cut_restarted++;
        if (cut_first_cycle == 0) cut_first_cycle = env.ctrl[x].cycle;
      end
      if (env.ctrl[x].vif.tx_p_ready) begin
        if (env.ctrl[x].vif.tx_sop) open_tlp = !env.ctrl[x].vif.tx_eop;
        else if (env.ctrl[x].vif.tx_eop) open_tlp = 1'b0;
      end
    end
  endtask

  // One round: side y's 512-byte write toward x has taken `beats` beats at x's port under a
  // pulsed posted ready, and x's link goes down `phase` cycles after the last of them for
  // `down` cycles. Three writes follow the return.
  task cut_round(int x, int unsigned beats, int unsigned phase, int unsigned down,
                 ref int unsigned round);
    bn_tlp tlp;
    int y;
    int unsigned waited;
    int unsigned cut_before;
    int unsigned first_before;
    logic [HDR_W-1:0] cut_hdr;
    string name;
    y = 1 - x;
    name = env.ctrl[x].name;
    say($sformatf("round %0d: %s's link down for %0d cycles, %0d cycles after beat %0d of a write",
                  round, name, down, phase, beats));

    // Pulse x's posted ready so that the write sits between beats
    env.ctrl[x].set_ready_pulse(0, CUT_PULSE);
    cut_before = env.ctrl[x].tx_cut;
    tlp = new();
    tlp.make_request(1'b1, BAR2 + off(32'h1_0000 + 32'h400 * (round % 64)), MAX_PAYLOAD_BYTES,
                     env_t::SHARED_RID, 10'd0, BAR_2);
    tlp.fill(300 + round);
    env.send_egress_drop(y, tlp);

    // Wait until the chosen number of beats has been taken at x
    waited = 0;
    do begin
      cycles(1, x);
      #0.1;
      waited++;
    end while (!(env.ctrl[x].tx_in_tlp && env.ctrl[x].tx_cls == CLS_P
                 && env.ctrl[x].tx_cur.payload.size() >= beats * CUT_BEAT_BYTES) && waited < 2000);
    env.check(env.ctrl[x].tx_in_tlp && env.ctrl[x].tx_cur.payload.size() == beats * CUT_BEAT_BYTES,
              $sformatf("%s took exactly %0d beats of the write before the down (%0d bytes)",
                        name, beats, env.ctrl[x].tx_in_tlp ? env.ctrl[x].tx_cur.payload.size() : 0));
    cut_hdr = env.ctrl[x].tx_first_hdr[CLS_P];
    cut_watch_on = 1'b1;
    fork
      cut_watch(x, cut_hdr);
    join_none

    // Take the link down between beats and bring it back after the given time
    if (phase > 1) begin
      cycles(phase - 1, x);
      #0.1;
    end
    env.model.side[x].link = LINK_DOWN;
    env.ctrl[x].set_link(LINK_DOWN);
    cycles(down, x);
    #0.1;
    env.model.side[x].link = LINK_L0;
    env.ctrl[x].set_link(LINK_L0);
    env.ctrl[x].set_ready_pulse(0, 0);
    cycles(2, x);
    env.check(env.ctrl[x].tx_cut == cut_before + 1, $sformatf(
              "%s's controller discarded the partial write at the down (%0d cut)", name,
              env.ctrl[x].tx_cut - cut_before));
    env.check(cut_down_cycles == down, $sformatf("%s's link showed down for %0d cycles (%0d)",
                                                 name, down, cut_down_cycles));

    // Send three writes once y has seen the return, with the port watched all along
    cycles(40, x);
    first_before = env.ctrl[x].tx_first[CLS_P];
    void'(env.write(y, BAR2 + off(32'h2_0000 + 32'h400 * (round % 64)), MAX_PAYLOAD_BYTES, BAR_2,
                    400 + round));
    void'(env.write(y, BAR2 + off(32'h3_0000 + 32'h40 * (round % 64)), 64, BAR_2, 500 + round));
    void'(env.write(y, BAR2 + off(32'h4_0000 + 32'h100 * (round % 64)), 256, BAR_2, 600 + round));
    env.drain(4000);
    cut_watch_on = 1'b0;
    env.check(cut_continued == 0 && cut_restarted == 0, $sformatf(
              "%s presented nothing of the cut write after the return (%0d continuation and %0d first beats, first at cycle %0d)",
              name, cut_continued, cut_restarted, cut_first_cycle));
    env.check(env.ctrl[x].tx_first[CLS_P] - first_before == 3, $sformatf(
              "%s took the three writes sent after the return (%0d posted first beats by cycle %0d)",
              name, env.ctrl[x].tx_first[CLS_P] - first_before, env.ctrl[x].cycle));
    env.check(env.sb.pending() == 0, $sformatf(
              "round %0d: the writes after the return arrived whole and in order by cycle %0d of %s",
              round, env.ctrl[x].cycle, name));

    // The cut write was dropped at x's egress
    void'(env.reg_read_expect(x, REG_CNT_PEER_DROP, 1));
    void'(env.reg_read_expect(y, REG_CNT_PEER_DROP, 0));
    env.reg_write(x, REG_CNT_PEER_DROP, 0);
    env.drain(4000);
    round++;
  endtask

  // Side x's link goes down in the middle of a forwarded write toward x, after each beat of the
  // write but the last. The down lasts the local containment bound, a few cycles more, or 4
  // cycles. The short down is below the controller's minimum but still flushes, and it can end
  // before the rest of the write has been dropped.
  task test_down_cut_posted();
    int unsigned bound;
    int unsigned round;
    int unsigned last_beat;
    setup(1'b0);
    bound = orphan_bound();
    last_beat = MAX_PAYLOAD_BYTES / CUT_BEAT_BYTES - 1;
    say($sformatf("local containment bound %0d cycles, %0d-beat writes, posted ready one cycle in %0d",
                  bound, last_beat + 1, CUT_PULSE));
    for (int s = 0; s < 2; s++) env.reg_write(s, REG_CNT_PEER_DROP, 0);
    env.drain();
    round = 0;
    for (int x = 0; x < 2; x++) begin
      for (int unsigned beats = 1; beats <= last_beat; beats++) begin
        cut_round(x, beats, 1 + (beats + x) % (CUT_PULSE - 1), bound, round);
        cut_round(x, beats, 1 + (beats + x + 1) % (CUT_PULSE - 1), bound + CUT_AFTER, round);
        cut_round(x, beats, 1 + (beats + x + 2) % (CUT_PULSE - 1), CUT_SHORT, round);
      end
    end
    env.check(env.sb.pending() == 0, $sformatf("every write after the %0d cut writes matched the model",
                                               round));
  endtask

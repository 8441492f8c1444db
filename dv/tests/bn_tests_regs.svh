// Top-level tests: Registers, peer operations and MSI-X
// Included in the body of class bn_tests.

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

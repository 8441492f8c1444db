// Top-level tests: reads of a side whose link goes down and returns
// Included in the body of class bn_tests.

  // Side A's link down for a legal time, then one read taken d cycles after its first L0 cycle.
  // Every such read must be served as usual.
  task test_down_return_first();
    int unsigned np_before;
    setup();
    for (int d = 0; d <= 3; d++) begin
      say($sformatf("side A link down for 300 cycles, a read taken %0d cycles after it returns", d));
      env.model.side[0].link = LINK_DOWN;
      env.ctrl[0].set_link(LINK_DOWN);
      cycles(300, 0);
      np_before = env.ctrl[1].tx_first[CLS_NP];

      // Step past the controller's own edge, so the link and the read are driven at the next one
      #0.1;
      env.model.side[0].link = LINK_L0;
      env.ctrl[0].set_link(LINK_L0);
      if (d > 0) begin
        cycles(d, 0);
        #0.1;
      end
      void'(env.read(0, BAR2 + off(32'h6000 + 256 * d), 64, BAR_2));
      env.drain(4000);
      env.check(env.ctrl[1].tx_first[CLS_NP] - np_before == 1, $sformatf(
                "the read taken %0d cycles after the return left side B (%0d did)", d,
                env.ctrl[1].tx_first[CLS_NP] - np_before));
      env.check(env.sb.pending() == 0, $sformatf(
                "the read taken %0d cycles after the return completed at side A", d));
    end
  endtask

  // A read that side A takes one cycle before its link goes down is still in A's receive and
  // translation stages at the down. Side B's clock stops k of its cycles after A's first down
  // cycle and restarts after A's link has returned. The read must not leave side B, and no
  // completion may reach side A for it.
  task test_down_peer_stopped();
    bn_tlp tlp;
    bn_pred pred;
    int unsigned np_before;
    int unsigned cpl_before;
    int unsigned leaked;
    setup();
    leaked = 0;
    for (int k = 0; k <= 12; k++) begin
      env.sb.lossy = '{1, 1};
      np_before  = env.ctrl[1].tx_first[CLS_NP];
      cpl_before = env.ctrl[0].tx_first[CLS_CPL];

      // Present the read at the next edge and take the link down one edge later. The read is
      // predicted as forwarded, so that side B's completer answers it if it leaks.
      tlp = make_read(0, BAR2 + off(32'h7000 + 256 * k), 64, BAR_2);
      cycles(1, 0);
      #0.1;
      pred = env.send(0, tlp);
      env.check(pred.route == ROUTE_FWD, "the read is forwarded at ingress");
      cycles(1, 0);
      #0.1;
      env.model.side[0].link = LINK_DOWN;
      env.ctrl[0].set_link(LINK_DOWN);

      // Wait for the edge at which A first samples down, then stop B after k of its edges
      cycles(2, 0);
      cycles(k, 1);
      #0.1;
      env.ctrl[1].vif.clk_run = 1'b0;
      cycles(300, 0);
      env.model.side[0].link = LINK_L0;
      env.ctrl[0].set_link(LINK_L0);
      cycles(50, 0);
      env.ctrl[1].vif.clk_run = 1'b1;
      cycles(2000, 0);
      env.sb.flush(0);
      env.sb.flush(1);
      env.sb.lossy = '{0, 0};

      say($sformatf("side B stopped %0d cycles into A's down: %0d reads left B, %0d completions reached A",
                    k, env.ctrl[1].tx_first[CLS_NP] - np_before,
                    env.ctrl[0].tx_first[CLS_CPL] - cpl_before));
      if (env.ctrl[1].tx_first[CLS_NP] != np_before || env.ctrl[0].tx_first[CLS_CPL] != cpl_before)
        leaked++;
      env.check(env.ctrl[1].tx_first[CLS_NP] == np_before, $sformatf(
                "the read taken before A's down did not leave side B (B stopped %0d cycles in)", k));
      env.check(env.ctrl[0].tx_first[CLS_CPL] == cpl_before, $sformatf(
                "no completion reached side A after its return (B stopped %0d cycles in)", k));
    end
    say($sformatf("%0d of 13 stop points let the read through", leaked));

    // Check that reads work again
    void'(env.read(0, BAR2 + off(32'h7f00), 16, BAR_2));
    env.drain(6000);
    env.check(env.sb.pending() == 0, "a read after the rounds completed");
  endtask

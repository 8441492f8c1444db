// Top-level testbench

module bn_tb_top
  import bn_pkg::*;
  import bn_tb_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned NUM_TAGS = 64,
    parameter int unsigned NUM_SEGS = 32,
    parameter int unsigned NUM_RIDS = 32,
    parameter int unsigned P_HDR_DEPTH = 8,
    parameter int unsigned P_DATA_BEATS = MAX_PAYLOAD_BYTES * 8 / DATA_W + 8,
    parameter int unsigned NP_DEPTH = 8,
    parameter int unsigned CPL_HDR_DEPTH = 8,
    parameter int unsigned CPL_DATA_BEATS = MAX_PAYLOAD_BYTES * 8 / DATA_W + 8,
    parameter logic [23:0] CPL_TIMEOUT_RESET = 24'h089544
);

  // Clocks with settable periods, each stopped low while its clk_run is low
  logic a_clk;
  logic b_clk;
  real  a_period_ns;
  real  b_period_ns;

  // The periods come from plusargs, so the delays are not known at build time
  /* verilator lint_off ZERODLY */
  initial begin
    if (!$value$plusargs("A_PERIOD_NS=%f", a_period_ns)) a_period_ns = 2.222;
    if (!$value$plusargs("B_PERIOD_NS=%f", b_period_ns)) b_period_ns = 2.222;
    a_clk = 1'b0;
    forever begin
      #(a_period_ns / 2.0);
      if (a_clk || side_a.clk_run) a_clk = ~a_clk;
    end
  end

  initial begin
    b_clk = 1'b0;
    #0.7;
    forever begin
      #(b_period_ns / 2.0);
      if (b_clk || side_b.clk_run) b_clk = ~b_clk;
    end
  end
  /* verilator lint_on ZERODLY */

  bn_tb_side_if #(.DATA_W(DATA_W)) side_a (.clk(a_clk));
  bn_tb_side_if #(.DATA_W(DATA_W)) side_b (.clk(b_clk));

  // Design under test
  bn_top #(
      .DATA_W(DATA_W),
      .NUM_TAGS(NUM_TAGS),
      .NUM_SEGS(NUM_SEGS),
      .NUM_RIDS(NUM_RIDS),
      .P_HDR_DEPTH(P_HDR_DEPTH),
      .P_DATA_BEATS(P_DATA_BEATS),
      .NP_DEPTH(NP_DEPTH),
      .CPL_HDR_DEPTH(CPL_HDR_DEPTH),
      .CPL_DATA_BEATS(CPL_DATA_BEATS),
      .CPL_TIMEOUT_RESET(CPL_TIMEOUT_RESET)
  ) u_top (
      .a_clk            (a_clk),
      .a_rst_n          (side_a.rst_n),
      .a_rx_hdr         (side_a.rx_hdr),
      .a_rx_data        (side_a.rx_data),
      .a_rx_sop         (side_a.rx_sop),
      .a_rx_eop         (side_a.rx_eop),
      .a_rx_dw_count    (side_a.rx_dw_count),
      .a_rx_bar         (side_a.rx_bar),
      .a_rx_p_valid     (side_a.rx_p_valid),
      .a_rx_p_ready     (side_a.rx_p_ready),
      .a_rx_np_valid    (side_a.rx_np_valid),
      .a_rx_np_ready    (side_a.rx_np_ready),
      .a_rx_cpl_valid   (side_a.rx_cpl_valid),
      .a_rx_cpl_ready   (side_a.rx_cpl_ready),
      .a_tx_hdr         (side_a.tx_hdr),
      .a_tx_data        (side_a.tx_data),
      .a_tx_sop         (side_a.tx_sop),
      .a_tx_eop         (side_a.tx_eop),
      .a_tx_dw_count    (side_a.tx_dw_count),
      .a_tx_p_valid     (side_a.tx_p_valid),
      .a_tx_p_ready     (side_a.tx_p_ready),
      .a_tx_np_valid    (side_a.tx_np_valid),
      .a_tx_np_ready    (side_a.tx_np_ready),
      .a_tx_cpl_valid   (side_a.tx_cpl_valid),
      .a_tx_cpl_ready   (side_a.tx_cpl_ready),
      .a_cred_ph_limit  (side_a.cred_ph_limit),
      .a_cred_pd_limit  (side_a.cred_pd_limit),
      .a_cred_nph_limit (side_a.cred_nph_limit),
      .a_cred_npd_limit (side_a.cred_npd_limit),
      .a_cred_cplh_limit(side_a.cred_cplh_limit),
      .a_cred_cpld_limit(side_a.cred_cpld_limit),
      .a_cred_ph_inf    (side_a.cred_ph_inf),
      .a_cred_pd_inf    (side_a.cred_pd_inf),
      .a_cred_nph_inf   (side_a.cred_nph_inf),
      .a_cred_npd_inf   (side_a.cred_npd_inf),
      .a_cred_cplh_inf  (side_a.cred_cplh_inf),
      .a_cred_cpld_inf  (side_a.cred_cpld_inf),
      .a_link_state     (side_a.link_state),
      .a_l1_permit      (side_a.l1_permit),
      .a_wake           (side_a.wake),
      .a_msix_valid     (side_a.msix_valid),
      .a_msix_vector    (side_a.msix_vector),
      .a_msix_ready     (side_a.msix_ready),
      .a_err_valid      (side_a.err_valid),
      .a_err_type       (side_a.err_type),
      .a_err_hdr        (side_a.err_hdr),
      .a_err_ready      (side_a.err_ready),
      .a_func_id        (side_a.func_id),
      .a_bus_master_en  (side_a.bus_master_en),
      .a_max_payload    (side_a.max_payload),
      .a_max_read_req   (side_a.max_read_req),
      .a_ro_en          (side_a.ro_en),
      .a_ido_en         (side_a.ido_en),
      .a_tag10_en       (side_a.tag10_en),
      .b_clk            (b_clk),
      .b_rst_n          (side_b.rst_n),
      .b_rx_hdr         (side_b.rx_hdr),
      .b_rx_data        (side_b.rx_data),
      .b_rx_sop         (side_b.rx_sop),
      .b_rx_eop         (side_b.rx_eop),
      .b_rx_dw_count    (side_b.rx_dw_count),
      .b_rx_bar         (side_b.rx_bar),
      .b_rx_p_valid     (side_b.rx_p_valid),
      .b_rx_p_ready     (side_b.rx_p_ready),
      .b_rx_np_valid    (side_b.rx_np_valid),
      .b_rx_np_ready    (side_b.rx_np_ready),
      .b_rx_cpl_valid   (side_b.rx_cpl_valid),
      .b_rx_cpl_ready   (side_b.rx_cpl_ready),
      .b_tx_hdr         (side_b.tx_hdr),
      .b_tx_data        (side_b.tx_data),
      .b_tx_sop         (side_b.tx_sop),
      .b_tx_eop         (side_b.tx_eop),
      .b_tx_dw_count    (side_b.tx_dw_count),
      .b_tx_p_valid     (side_b.tx_p_valid),
      .b_tx_p_ready     (side_b.tx_p_ready),
      .b_tx_np_valid    (side_b.tx_np_valid),
      .b_tx_np_ready    (side_b.tx_np_ready),
      .b_tx_cpl_valid   (side_b.tx_cpl_valid),
      .b_tx_cpl_ready   (side_b.tx_cpl_ready),
      .b_cred_ph_limit  (side_b.cred_ph_limit),
      .b_cred_pd_limit  (side_b.cred_pd_limit),
      .b_cred_nph_limit (side_b.cred_nph_limit),
      .b_cred_npd_limit (side_b.cred_npd_limit),
      .b_cred_cplh_limit(side_b.cred_cplh_limit),
      .b_cred_cpld_limit(side_b.cred_cpld_limit),
      .b_cred_ph_inf    (side_b.cred_ph_inf),
      .b_cred_pd_inf    (side_b.cred_pd_inf),
      .b_cred_nph_inf   (side_b.cred_nph_inf),
      .b_cred_npd_inf   (side_b.cred_npd_inf),
      .b_cred_cplh_inf  (side_b.cred_cplh_inf),
      .b_cred_cpld_inf  (side_b.cred_cpld_inf),
      .b_link_state     (side_b.link_state),
      .b_l1_permit      (side_b.l1_permit),
      .b_wake           (side_b.wake),
      .b_msix_valid     (side_b.msix_valid),
      .b_msix_vector    (side_b.msix_vector),
      .b_msix_ready     (side_b.msix_ready),
      .b_err_valid      (side_b.err_valid),
      .b_err_type       (side_b.err_type),
      .b_err_hdr        (side_b.err_hdr),
      .b_err_ready      (side_b.err_ready),
      .b_func_id        (side_b.func_id),
      .b_bus_master_en  (side_b.bus_master_en),
      .b_max_payload    (side_b.max_payload),
      .b_max_read_req   (side_b.max_read_req),
      .b_ro_en          (side_b.ro_en),
      .b_ido_en         (side_b.ido_en),
      .b_tag10_en       (side_b.tag10_en)
  );

  // Internal resets, clock enables and read quarantine of the top level
  assign side_a.rst = u_top.a_rst;
  assign side_b.rst = u_top.b_rst;
  assign side_a.ing_en = u_top.a_ing_en;
  assign side_a.egr_en = u_top.a_egr_en;
  assign side_b.ing_en = u_top.b_ing_en;
  assign side_b.egr_en = u_top.b_egr_en;
  assign side_a.quarantine = u_top.ab_quarantine_in_a;
  assign side_b.quarantine = u_top.ba_quarantine_in_b;

  // Run the test named on the command line
  bn_env #(DATA_W)   env;
  bn_tests #(DATA_W) tests;

  initial begin
    string name;
    int unsigned seed;
    int unsigned limit_us;
    string dump_file;
    string names[$];
    int start;
    int unsigned failed;
    int unsigned finished;
    if (!$value$plusargs("TEST=%s", name)) name = "posted";
    finished = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("LIMIT_US=%d", limit_us)) limit_us = 20000;
    void'($urandom(seed));
    if ($value$plusargs("DUMP=%s", dump_file)) begin
      $dumpfile(dump_file);
      $dumpvars(0, bn_tb_top);
    end
    $display(
        "running %s with seed %0d, NUM_SEGS %0d, NUM_RIDS %0d, CPL_TIMEOUT reset %0d, clocks %.3f and %.3f ns",
        name, seed, NUM_SEGS, NUM_RIDS, CPL_TIMEOUT_RESET, a_period_ns, b_period_ns);
    env = new(side_a, side_b, NUM_SEGS, NUM_RIDS, NUM_TAGS, name, CPL_TIMEOUT_RESET);
    env.ctrl[0].period_ns = a_period_ns;
    env.ctrl[1].period_ns = b_period_ns;
    env.np_depth = NP_DEPTH;
    env.ctrl[0].peer = env.ctrl[1];
    env.ctrl[1].peer = env.ctrl[0];
    tests = new(env);

    // Split the comma-separated list of tests
    start = 0;
    for (int i = 0; i <= name.len(); i++) begin
      if (i == name.len() || name[i] == ",") begin
        if (i > start) names.push_back(name.substr(start, i - 1));
        start = i + 1;
      end
    end

    // Run the tests in turn, each with its own verdict
    failed = 0;
    fork
      begin
        foreach (names[i]) begin
          env.begin_test(names[i]);
          tests.run(names[i]);
          if (!env.verdict()) failed++;
          finished++;
        end
      end
      begin
        // The limit comes from a plusarg
        /* verilator lint_off ZERODLY */
        #(1000.0 * limit_us);
        /* verilator lint_on ZERODLY */
        env.check(1'b0, $sformatf("tests finished within %0d us", limit_us));
        void'(env.verdict());
        if (finished < names.size()) $display("ABORTED %s", names[finished]);
        for (int i = finished + 1; i < names.size(); i++) $display("FAILED %s (not run)", names[i]);
        failed++;
      end
    join_any
    if (failed != 0) $fatal(1, "%0d of %0d tests failed", failed, names.size());
    $finish;
  end

endmodule

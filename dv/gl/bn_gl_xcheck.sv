// Gate-level reset X check

`timescale 1ns / 1ps

module bn_gl_xcheck #(
    parameter integer DATA_W = 128,
    parameter integer RESET_CYCLES = 16,
    parameter integer CHECK_CYCLES = 400
);

  localparam integer HDR_W = 128;
  localparam integer DW_CNT_W = $clog2(DATA_W / 32 + 1);
  localparam integer NUM_CONTROL = 12;
  localparam [15:0] FUNC_ID = 16'h0100;

  // Run the two clocks a little apart
  reg a_clk = 1'b0;
  reg b_clk = 1'b0;
  reg a_rst_n = 1'b0;
  reg b_rst_n = 1'b0;

  always #1.111 a_clk = ~a_clk;
  always #1.117 b_clk = ~b_clk;

  // Hold the side A inputs idle
  wire [HDR_W-1:0] a_rx_hdr = {HDR_W{1'b0}};
  wire [DATA_W-1:0] a_rx_data = {DATA_W{1'b0}};
  wire a_rx_sop = 1'b0;
  wire a_rx_eop = 1'b0;
  wire [DW_CNT_W-1:0] a_rx_dw_count = {DW_CNT_W{1'b0}};
  wire [2:0] a_rx_bar = 3'd0;
  wire a_rx_p_valid = 1'b0;
  wire a_rx_np_valid = 1'b0;
  wire a_rx_cpl_valid = 1'b0;
  wire a_tx_p_ready = 1'b1;
  wire a_tx_np_ready = 1'b1;
  wire a_tx_cpl_ready = 1'b1;
  wire [7:0] a_cred_ph_limit = 8'd0;
  wire [11:0] a_cred_pd_limit = 12'd0;
  wire [7:0] a_cred_nph_limit = 8'd0;
  wire [11:0] a_cred_npd_limit = 12'd0;
  wire [7:0] a_cred_cplh_limit = 8'd0;
  wire [11:0] a_cred_cpld_limit = 12'd0;
  wire a_cred_ph_inf = 1'b1;
  wire a_cred_pd_inf = 1'b1;
  wire a_cred_nph_inf = 1'b1;
  wire a_cred_npd_inf = 1'b1;
  wire a_cred_cplh_inf = 1'b1;
  wire a_cred_cpld_inf = 1'b1;
  wire [1:0] a_link_state = 2'd0;
  wire a_msix_ready = 1'b1;
  wire a_err_ready = 1'b1;
  wire [15:0] a_func_id = FUNC_ID;
  wire a_bus_master_en = 1'b1;
  wire [2:0] a_max_payload = 3'd1;
  wire [2:0] a_max_read_req = 3'd2;
  wire a_ro_en = 1'b0;
  wire a_ido_en = 1'b0;
  wire a_tag10_en = 1'b0;

  // Outputs of side A
  wire a_rx_p_ready;
  wire a_rx_np_ready;
  wire a_rx_cpl_ready;
  wire [HDR_W-1:0] a_tx_hdr;
  wire [DATA_W-1:0] a_tx_data;
  wire a_tx_sop;
  wire a_tx_eop;
  wire [DW_CNT_W-1:0] a_tx_dw_count;
  wire a_tx_p_valid;
  wire a_tx_np_valid;
  wire a_tx_cpl_valid;
  wire a_l1_permit;
  wire a_wake;
  wire a_msix_valid;
  wire [10:0] a_msix_vector;
  wire a_err_valid;
  wire [2:0] a_err_type;
  wire [HDR_W-1:0] a_err_hdr;

  // Hold the side B inputs idle
  wire [HDR_W-1:0] b_rx_hdr = {HDR_W{1'b0}};
  wire [DATA_W-1:0] b_rx_data = {DATA_W{1'b0}};
  wire b_rx_sop = 1'b0;
  wire b_rx_eop = 1'b0;
  wire [DW_CNT_W-1:0] b_rx_dw_count = {DW_CNT_W{1'b0}};
  wire [2:0] b_rx_bar = 3'd0;
  wire b_rx_p_valid = 1'b0;
  wire b_rx_np_valid = 1'b0;
  wire b_rx_cpl_valid = 1'b0;
  wire b_tx_p_ready = 1'b1;
  wire b_tx_np_ready = 1'b1;
  wire b_tx_cpl_ready = 1'b1;
  wire [7:0] b_cred_ph_limit = 8'd0;
  wire [11:0] b_cred_pd_limit = 12'd0;
  wire [7:0] b_cred_nph_limit = 8'd0;
  wire [11:0] b_cred_npd_limit = 12'd0;
  wire [7:0] b_cred_cplh_limit = 8'd0;
  wire [11:0] b_cred_cpld_limit = 12'd0;
  wire b_cred_ph_inf = 1'b1;
  wire b_cred_pd_inf = 1'b1;
  wire b_cred_nph_inf = 1'b1;
  wire b_cred_npd_inf = 1'b1;
  wire b_cred_cplh_inf = 1'b1;
  wire b_cred_cpld_inf = 1'b1;
  wire [1:0] b_link_state = 2'd0;
  wire b_msix_ready = 1'b1;
  wire b_err_ready = 1'b1;
  wire [15:0] b_func_id = FUNC_ID;
  wire b_bus_master_en = 1'b1;
  wire [2:0] b_max_payload = 3'd1;
  wire [2:0] b_max_read_req = 3'd2;
  wire b_ro_en = 1'b0;
  wire b_ido_en = 1'b0;
  wire b_tag10_en = 1'b0;

  // Outputs of side B
  wire b_rx_p_ready;
  wire b_rx_np_ready;
  wire b_rx_cpl_ready;
  wire [HDR_W-1:0] b_tx_hdr;
  wire [DATA_W-1:0] b_tx_data;
  wire b_tx_sop;
  wire b_tx_eop;
  wire [DW_CNT_W-1:0] b_tx_dw_count;
  wire b_tx_p_valid;
  wire b_tx_np_valid;
  wire b_tx_cpl_valid;
  wire b_l1_permit;
  wire b_wake;
  wire b_msix_valid;
  wire [10:0] b_msix_vector;
  wire b_err_valid;
  wire [2:0] b_err_type;
  wire [HDR_W-1:0] b_err_hdr;

  // Netlist under test
  bn_top u_top (
      .a_clk            (a_clk),
      .a_rst_n          (a_rst_n),
      .a_rx_hdr         (a_rx_hdr),
      .a_rx_data        (a_rx_data),
      .a_rx_sop         (a_rx_sop),
      .a_rx_eop         (a_rx_eop),
      .a_rx_dw_count    (a_rx_dw_count),
      .a_rx_bar         (a_rx_bar),
      .a_rx_p_valid     (a_rx_p_valid),
      .a_rx_p_ready     (a_rx_p_ready),
      .a_rx_np_valid    (a_rx_np_valid),
      .a_rx_np_ready    (a_rx_np_ready),
      .a_rx_cpl_valid   (a_rx_cpl_valid),
      .a_rx_cpl_ready   (a_rx_cpl_ready),
      .a_tx_hdr         (a_tx_hdr),
      .a_tx_data        (a_tx_data),
      .a_tx_sop         (a_tx_sop),
      .a_tx_eop         (a_tx_eop),
      .a_tx_dw_count    (a_tx_dw_count),
      .a_tx_p_valid     (a_tx_p_valid),
      .a_tx_p_ready     (a_tx_p_ready),
      .a_tx_np_valid    (a_tx_np_valid),
      .a_tx_np_ready    (a_tx_np_ready),
      .a_tx_cpl_valid   (a_tx_cpl_valid),
      .a_tx_cpl_ready   (a_tx_cpl_ready),
      .a_cred_ph_limit  (a_cred_ph_limit),
      .a_cred_pd_limit  (a_cred_pd_limit),
      .a_cred_nph_limit (a_cred_nph_limit),
      .a_cred_npd_limit (a_cred_npd_limit),
      .a_cred_cplh_limit(a_cred_cplh_limit),
      .a_cred_cpld_limit(a_cred_cpld_limit),
      .a_cred_ph_inf    (a_cred_ph_inf),
      .a_cred_pd_inf    (a_cred_pd_inf),
      .a_cred_nph_inf   (a_cred_nph_inf),
      .a_cred_npd_inf   (a_cred_npd_inf),
      .a_cred_cplh_inf  (a_cred_cplh_inf),
      .a_cred_cpld_inf  (a_cred_cpld_inf),
      .a_link_state     (a_link_state),
      .a_l1_permit      (a_l1_permit),
      .a_wake           (a_wake),
      .a_msix_valid     (a_msix_valid),
      .a_msix_vector    (a_msix_vector),
      .a_msix_ready     (a_msix_ready),
      .a_err_valid      (a_err_valid),
      .a_err_type       (a_err_type),
      .a_err_hdr        (a_err_hdr),
      .a_err_ready      (a_err_ready),
      .a_func_id        (a_func_id),
      .a_bus_master_en  (a_bus_master_en),
      .a_max_payload    (a_max_payload),
      .a_max_read_req   (a_max_read_req),
      .a_ro_en          (a_ro_en),
      .a_ido_en         (a_ido_en),
      .a_tag10_en       (a_tag10_en),
      .b_clk            (b_clk),
      .b_rst_n          (b_rst_n),
      .b_rx_hdr         (b_rx_hdr),
      .b_rx_data        (b_rx_data),
      .b_rx_sop         (b_rx_sop),
      .b_rx_eop         (b_rx_eop),
      .b_rx_dw_count    (b_rx_dw_count),
      .b_rx_bar         (b_rx_bar),
      .b_rx_p_valid     (b_rx_p_valid),
      .b_rx_p_ready     (b_rx_p_ready),
      .b_rx_np_valid    (b_rx_np_valid),
      .b_rx_np_ready    (b_rx_np_ready),
      .b_rx_cpl_valid   (b_rx_cpl_valid),
      .b_rx_cpl_ready   (b_rx_cpl_ready),
      .b_tx_hdr         (b_tx_hdr),
      .b_tx_data        (b_tx_data),
      .b_tx_sop         (b_tx_sop),
      .b_tx_eop         (b_tx_eop),
      .b_tx_dw_count    (b_tx_dw_count),
      .b_tx_p_valid     (b_tx_p_valid),
      .b_tx_p_ready     (b_tx_p_ready),
      .b_tx_np_valid    (b_tx_np_valid),
      .b_tx_np_ready    (b_tx_np_ready),
      .b_tx_cpl_valid   (b_tx_cpl_valid),
      .b_tx_cpl_ready   (b_tx_cpl_ready),
      .b_cred_ph_limit  (b_cred_ph_limit),
      .b_cred_pd_limit  (b_cred_pd_limit),
      .b_cred_nph_limit (b_cred_nph_limit),
      .b_cred_npd_limit (b_cred_npd_limit),
      .b_cred_cplh_limit(b_cred_cplh_limit),
      .b_cred_cpld_limit(b_cred_cpld_limit),
      .b_cred_ph_inf    (b_cred_ph_inf),
      .b_cred_pd_inf    (b_cred_pd_inf),
      .b_cred_nph_inf   (b_cred_nph_inf),
      .b_cred_npd_inf   (b_cred_npd_inf),
      .b_cred_cplh_inf  (b_cred_cplh_inf),
      .b_cred_cpld_inf  (b_cred_cpld_inf),
      .b_link_state     (b_link_state),
      .b_l1_permit      (b_l1_permit),
      .b_wake           (b_wake),
      .b_msix_valid     (b_msix_valid),
      .b_msix_vector    (b_msix_vector),
      .b_msix_ready     (b_msix_ready),
      .b_err_valid      (b_err_valid),
      .b_err_type       (b_err_type),
      .b_err_hdr        (b_err_hdr),
      .b_err_ready      (b_err_ready),
      .b_func_id        (b_func_id),
      .b_bus_master_en  (b_bus_master_en),
      .b_max_payload    (b_max_payload),
      .b_max_read_req   (b_max_read_req),
      .b_ro_en          (b_ro_en),
      .b_ido_en         (b_ido_en),
      .b_tag10_en       (b_tag10_en)
  );

  // Gather the control outputs of each side
  wire [NUM_CONTROL-1:0] a_control = {
    a_rx_p_ready, a_rx_np_ready, a_rx_cpl_ready, a_tx_p_valid, a_tx_np_valid, a_tx_cpl_valid,
    a_tx_sop, a_tx_eop, a_l1_permit, a_wake, a_msix_valid, a_err_valid
  };
  wire [NUM_CONTROL-1:0] b_control = {
    b_rx_p_ready, b_rx_np_ready, b_rx_cpl_ready, b_tx_p_valid, b_tx_np_valid, b_tx_cpl_valid,
    b_tx_sop, b_tx_eop, b_l1_permit, b_wake, b_msix_valid, b_err_valid
  };

  // Name a control output by its place in the vectors above
  function [8*16-1:0] control_name(input integer index);
    case (index)
      0: control_name = "err_valid";
      1: control_name = "msix_valid";
      2: control_name = "wake";
      3: control_name = "l1_permit";
      4: control_name = "tx_eop";
      5: control_name = "tx_sop";
      6: control_name = "tx_cpl_valid";
      7: control_name = "tx_np_valid";
      8: control_name = "tx_p_valid";
      9: control_name = "rx_cpl_ready";
      10: control_name = "rx_np_ready";
      11: control_name = "rx_p_ready";
      default: control_name = "?";
    endcase
  endfunction

  integer errors = 0;
  integer cycle;
  integer index;

  // Report every unknown control bit of one side
  task check_side(input [7:0] side, input [NUM_CONTROL-1:0] control);
    begin
      for (index = 0; index < NUM_CONTROL; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          errors = errors + 1;
          if (errors <= 20) begin
            $display("[%0t] gl_xcheck: %s_%0s is %b", $time, side, control_name(index),
                     control[index]);
          end
        end
      end
    end
  endtask

  initial begin
    // Require unknown data before the first edge, or the check would prove nothing
    #0.5;
    if (^{a_tx_data, b_tx_data} !== 1'bx) begin
      $display("FAILED gl_xcheck: transmit data known before the first clock edge");
      $finish;
    end
    $display("gl_xcheck: reset held for %0d cycles from an unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge a_clk);

    // Release both resets away from the clock edges
    @(negedge a_clk);
    a_rst_n = 1'b1;
    @(negedge b_clk);
    b_rst_n = 1'b1;
    $display("[%0t] gl_xcheck: reset released, checking %0d cycles", $time, CHECK_CYCLES);

    // Sample every control output before each rising edge of side A
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge a_clk);
      check_side("a", a_control);
      check_side("b", b_control);
      if (cycle % 100 == 99) begin
        $display("[%0t] gl_xcheck: %0d cycles checked, %0d unknown samples", $time, cycle + 1,
                 errors);
      end
    end

    if (errors == 0) begin
      $display("PASSED gl_xcheck");
    end else begin
      $display("FAILED gl_xcheck: %0d unknown control samples", errors);
    end
    $finish;
  end

endmodule

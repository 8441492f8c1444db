// Transmit stalls in_tlp a TLP

module bn_gl_stall_count (
    input logic clk,
    input logic rst_n,
    input logic tx_eop,
    input logic tx_p_valid,
    input logic tx_p_ready,
    input logic tx_np_valid,
    input logic tx_np_ready,
    input logic tx_cpl_valid,
    input logic tx_cpl_ready
);

  logic in_tlp;
  logic taken;
  int unsigned p_stalls = 0;
  int unsigned cpl_stalls = 0;
  bit trace;

  assign taken = (tx_p_valid && tx_p_ready) || (tx_np_valid && tx_np_ready)
      || (tx_cpl_valid && tx_cpl_ready);

  // Track whether a TLP has started, from reset on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_tlp <= 1'b0;
    end else if (taken) begin
      in_tlp <= !tx_eop;
    end
  end

  // Count the cycles a started TLP waits for ready, over every test of the run
  always @(posedge clk) begin
    if (rst_n && in_tlp && tx_p_valid && !tx_p_ready) p_stalls++;
    if (rst_n && in_tlp && tx_cpl_valid && !tx_cpl_ready) cpl_stalls++;
  end

  // Print every cycle with a transmit valid under +GL_TRACE, so that two runs can be compared
  initial trace = $test$plusargs("GL_TRACE");

  always @(posedge clk) begin
    if (trace && rst_n && (tx_p_valid || tx_np_valid || tx_cpl_valid)) begin
      $display("gl_trace: %m %0t valid %b%b%b ready %b%b%b eop %b", $time, tx_p_valid, tx_np_valid,
               tx_cpl_valid, tx_p_ready, tx_np_ready, tx_cpl_ready, tx_eop);
    end
  end

  final begin
    $display("gl_stall: %m posted %0d completion %0d", p_stalls, cpl_stalls);
  end

endmodule

bind bn_tb_side_if bn_gl_stall_count u_gl_stall (
    .clk         (clk),
    .rst_n       (rst_n),
    .tx_eop      (tx_eop),
    .tx_p_valid  (tx_p_valid),
    .tx_p_ready  (tx_p_ready),
    .tx_np_valid (tx_np_valid),
    .tx_np_ready (tx_np_ready),
    .tx_cpl_valid(tx_cpl_valid),
    .tx_cpl_ready(tx_cpl_ready)
);

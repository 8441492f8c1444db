// Transmit work against L1 permit and wake

module bn_tx_pm_chk
  import bn_pkg::*;
(
    input logic     clk,
    input logic     rst,
    input bn_link_e link,
    input logic     held,
    input logic     l1_permit,
    input logic     wake
);

  // Withhold the permit while a TLP waits in the transmit unit
  a_held_no_permit :
  assert property (@(posedge clk) disable iff (rst) held |=> !l1_permit)
  else $error("bn_tx_pm_chk: L1 permit while a TLP is held for the port");

  // Wake the link for a TLP held in L1
  a_held_wake :
  assert property (@(posedge clk) disable iff (rst) (held && (link == LINK_L1)) |=> wake)
  else $error("bn_tx_pm_chk: TLP held in L1 without wake");

  c_held_in_l1 :
  cover property (@(posedge clk) disable iff (rst) held && (link == LINK_L1));

endmodule

bind bn_top bn_tx_pm_chk u_tx_pm_chk_a (
    .clk      (a_clk),
    .rst      (a_rst),
    .link     (a_link),
    .held     (u_tx_a.held),
    .l1_permit(a_l1_permit),
    .wake     (a_wake)
);

bind bn_top bn_tx_pm_chk u_tx_pm_chk_b (
    .clk      (b_clk),
    .rst      (b_rst),
    .link     (b_link),
    .held     (u_tx_b.held),
    .l1_permit(b_l1_permit),
    .wake     (b_wake)
);

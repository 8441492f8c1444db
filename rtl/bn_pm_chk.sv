// Power management checker

module bn_pm_chk
  import bn_pkg::*;
#(
    parameter int unsigned NUM_ING_REQ = 3,
    parameter int unsigned NUM_EGR_REQ = 5
) (
    input logic                          clk,
    input logic                          rst,
    input bn_link_e                      link,
    input bn_pm_busy_t                   busy,
    input logic        [NUM_ING_REQ-1:0] ing_req,
    input logic        [NUM_EGR_REQ-1:0] egr_req,
    input logic        [            7:0] hyst_cycles,
    input logic                          l1_permit,
    input logic                          wake,
    input logic                          contain,
    input logic                          ing_en,
    input logic                          egr_en
);

  localparam int unsigned RUN_W = 9;

  logic             link_up;
  logic             pending;
  logic             idle_now;
  logic [RUN_W-1:0] idle_run_q;
  logic             rst_q;
  logic             busy_q;
  logic             req_q;
  logic             usable_q;
  logic             hyst_met_q;
  logic             granted_q;
  logic             l1_work_q;
  logic             l0_q;
  logic             wake_q;

  // Find idle cycles
  assign link_up  = (link == LINK_L0) || (link == LINK_L1);
  assign pending  = (busy != '0) || (ing_req != '0) || (egr_req != '0);
  assign idle_now = link_up && !contain && !pending;

  // Count idle cycles apart from the design
  always_ff @(posedge clk) begin
    if (rst) begin
      idle_run_q <= '0;
    end else if (!idle_now) begin
      idle_run_q <= '0;
    end else if (idle_run_q != '1) begin
      idle_run_q <= idle_run_q + 1'b1;
    end
  end

  // Keep the conditions of the cycle before
  always_ff @(posedge clk) begin
    rst_q <= rst;
    busy_q <= (busy != '0);
    req_q <= (ing_req != '0) || (egr_req != '0);
    usable_q <= link_up && !contain;
    hyst_met_q <= ({1'b0, hyst_cycles} <= idle_run_q);
    granted_q <= idle_now && ({1'b0, hyst_cycles} <= idle_run_q);
    l1_work_q <= (link == LINK_L1) && pending;
    l0_q <= (link == LINK_L0);
    wake_q <= wake;
  end

  // Check the clock enables
  a_ing_en_req :
  assert property (@(posedge clk) (ing_req != '0) |-> ing_en)
  else $error("bn_pm: ingress request without enable");

  a_egr_en_req :
  assert property (@(posedge clk) (egr_req != '0) |-> egr_en)
  else $error("bn_pm: egress request without enable");

  a_en_in_reset :
  assert property (@(posedge clk) rst |-> (ing_en && egr_en))
  else $error("bn_pm: enable low during reset");

  a_ing_en_idle :
  assert property (@(posedge clk) disable iff (rst) (ing_req == '0) |-> !ing_en)
  else $error("bn_pm: ingress enable high without a request");

  a_egr_en_idle :
  assert property (@(posedge clk) disable iff (rst) (egr_req == '0) |-> !egr_en)
  else $error("bn_pm: egress enable high without a request");

  // Check the outputs in reset
  a_permit_reset :
  assert property (@(posedge clk) rst |-> !l1_permit)
  else $error("bn_pm: L1 permit during reset");

  a_wake_reset :
  assert property (@(posedge clk) rst |-> !wake)
  else $error("bn_pm: wake during reset");

  // Check the L1 permit, registered on the conditions of the cycle before
  a_permit_busy :
  assert property (@(posedge clk) disable iff (rst) l1_permit |-> !busy_q)
  else $error("bn_pm: L1 permit with a busy bit set");

  a_permit_req :
  assert property (@(posedge clk) disable iff (rst) l1_permit |-> !req_q)
  else $error("bn_pm: L1 permit with an enable request set");

  a_permit_link :
  assert property (@(posedge clk) disable iff (rst) l1_permit |-> usable_q)
  else $error("bn_pm: L1 permit while the link is down or contained");

  a_permit_hyst :
  assert property (@(posedge clk) disable iff (rst) l1_permit |-> hyst_met_q)
  else $error("bn_pm: L1 permit before the hysteresis elapsed");

  a_permit_granted :
  assert property (@(posedge clk) disable iff (rst) (!rst_q && granted_q) |-> l1_permit)
  else $error("bn_pm: L1 permit withheld from an idle side");

  // Check wake, registered like the permit
  a_wake_pending :
  assert property (@(posedge clk) disable iff (rst) (!rst_q && l1_work_q) |-> wake)
  else $error("bn_pm: work pending in L1 without wake");

  a_wake_held :
  assert property (@(posedge clk) disable iff (rst) (wake_q && !l0_q) |-> wake)
  else $error("bn_pm: wake dropped before the link reached L0");

  a_wake_l0 :
  assert property (@(posedge clk) disable iff (rst) wake |-> !l0_q)
  else $error("bn_pm: wake high after the link reported L0");

  a_wake_cause :
  assert property (@(posedge clk) disable iff (rst) (wake && !wake_q) |-> l1_work_q)
  else $error("bn_pm: wake raised without pending work in L1");

  // Check containment
  a_contain_set :
  assert property (@(posedge clk) disable iff (rst) (link == LINK_DOWN) |=> contain)
  else $error("bn_pm: link down without containment");

  a_contain_clear :
  assert property (@(posedge clk) disable iff (rst) (link == LINK_L0) |=> !contain)
  else $error("bn_pm: containment held in L0");

  a_contain_hold :
  assert property (@(posedge clk) disable iff (rst)
      ((link != LINK_L0) && (link != LINK_DOWN)) |=> (contain == $past(
      contain
  )))
  else $error("bn_pm: containment changed without a link event");

  // Cover the main events
  c_permit :
  cover property (@(posedge clk) disable iff (rst) l1_permit);

  c_wake_in_l1 :
  cover property (@(posedge clk) disable iff (rst) (link == LINK_L1) && $rose(wake));

  c_contain :
  cover property (@(posedge clk) disable iff (rst) $fell(contain));

endmodule

bind bn_pm bn_pm_chk #(
    .NUM_ING_REQ(NUM_ING_REQ),
    .NUM_EGR_REQ(NUM_EGR_REQ)
) u_pm_chk (
    .clk        (clk),
    .rst        (rst),
    .link       (link),
    .busy       (busy),
    .ing_req    (ing_req),
    .egr_req    (egr_req),
    .hyst_cycles(hyst_cycles),
    .l1_permit  (l1_permit),
    .wake       (wake),
    .contain    (contain),
    .ing_en     (ing_en),
    .egr_en     (egr_en)
);

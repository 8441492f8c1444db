// Power management of one side

module bn_pm
  import bn_pkg::*;
#(
    parameter int unsigned NUM_ING_REQ = 3,
    parameter int unsigned NUM_EGR_REQ = 5
) (
    input logic clk,
    input logic rst,

    input bn_link_e      link,
          bn_cfg_if.user regs_cfg,
    input bn_pm_busy_t   busy,

    input logic [NUM_ING_REQ-1:0] ing_req,
    input logic [NUM_EGR_REQ-1:0] egr_req,

    output logic l1_permit,
    output logic wake,
    output logic contain,

    output logic ing_en,
    output logic egr_en,
    output logic clk_ing,
    output logic clk_egr
);

  localparam int unsigned HYST_W = 8;

  logic              link_up;
  logic              any_busy;
  logic              any_req;
  logic              pending;
  logic [HYST_W-1:0] hyst_cycles;
  logic [HYST_W-1:0] idle_count_q;
  logic              idle_run;
  logic              hyst_met;
  logic              contain_q;
  logic              wake_q;
  logic              permit_q;

  // Gate the datapath clocks
  // Both enables stay on through reset so that every gated register sees the reset edge.
  assign ing_en = (|ing_req) | rst;
  assign egr_en = (|egr_req) | rst;

  bn_clk_gate u_gate_ing (
      .clk    (clk),
      .en     (ing_en),
      .test_en(1'b0),
      .gclk   (clk_ing)
  );

  bn_clk_gate u_gate_egr (
      .clk    (clk),
      .en     (egr_en),
      .test_en(1'b0),
      .gclk   (clk_egr)
  );

  // Collect work toward this side
  assign link_up = (link == LINK_L0) || (link == LINK_L1);
  assign any_busy = |busy;
  assign any_req = (|ing_req) | (|egr_req);
  assign pending = any_busy | any_req;

  // Count idle cycles
  assign hyst_cycles = regs_cfg.l1_hyst;
  assign idle_run = link_up && !contain_q && !pending;

  always_ff @(posedge clk) begin
    if (rst) begin
      idle_count_q <= '0;
    end else if (!idle_run) begin
      idle_count_q <= '0;
    end else if (idle_count_q != '1) begin
      idle_count_q <= idle_count_q + 1'b1;
    end
  end

  assign hyst_met = idle_count_q >= hyst_cycles;

  // Grant L1
  // The permit is registered to keep the busy logic off the port, so it falls in the cycle
  // after work appears, without waiting for the counter. Work that the controller misses in that
  // cycle is covered by wake once the link reaches L1.
  always_ff @(posedge clk) begin
    if (rst) begin
      permit_q <= 1'b0;
    end else begin
      permit_q <= idle_run && hyst_met;
    end
  end

  // Gate the outputs by the reset itself, because a side whose clock has not run holds no reset
  // state.
  assign l1_permit = !rst && permit_q;

  // Request wake
  // Work that arrives while the controller is still entering L1 reads as L0 here, so the
  // request is raised as soon as the link reaches L1 and held until it is back in L0.
  always_ff @(posedge clk) begin
    if (rst) begin
      wake_q <= 1'b0;
    end else if (link == LINK_L0) begin
      wake_q <= 1'b0;
    end else if ((link == LINK_L1) && pending) begin
      wake_q <= 1'b1;
    end
  end

  // Drive wake from the hold register alone, so it rises in the cycle after work meets L1 and
  // falls in the cycle after the link reports L0.
  assign wake = !rst && wake_q;

  // Contain a link down
  always_ff @(posedge clk) begin
    if (rst) begin
      contain_q <= 1'b0;
    end else if (link == LINK_DOWN) begin
      contain_q <= 1'b1;
    end else if (link == LINK_L0) begin
      contain_q <= 1'b0;
    end
  end

  assign contain = contain_q;

endmodule

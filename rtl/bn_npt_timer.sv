// Completion timeout prescaler

module bn_npt_timer #(
    parameter logic [23:0] RESET_PRESCALE = bn_pkg::CPL_TIMEOUT_RESET_DEFAULT,
    parameter int unsigned AGE_LIMIT = 8,
    localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1)
) (
    input  logic        clk,
    input  logic        rst,
    input  logic [23:0] prescale,
    output logic        tick,
    output logic        reset_quarantine
);

  logic [     23:0] count_q;
  logic [     23:0] limit;
  logic             tick_q;
  logic             reset_quar_q;
  logic [AGE_W-1:0] reset_ticks_q;

  // Use the reset value of the register until the post-reset interval ends
  assign limit = reset_quar_q ? RESET_PRESCALE : prescale;

  always_ff @(posedge clk) begin
    if (rst) begin
      count_q <= 24'd1;
      tick_q  <= 1'b0;
    end else if (count_q >= limit) begin
      count_q <= 24'd1;
      tick_q  <= 1'b1;
    end else begin
      count_q <= count_q + 24'd1;
      tick_q  <= 1'b0;
    end
  end

  // Count the ticks of the post-reset quarantine
  always_ff @(posedge clk) begin
    if (rst) begin
      reset_quar_q  <= 1'b1;
      reset_ticks_q <= '0;
    end else if (reset_quar_q && tick_q) begin
      reset_ticks_q <= reset_ticks_q + AGE_W'(1);
      if (reset_ticks_q == AGE_W'(AGE_LIMIT - 1)) begin
        reset_quar_q <= 1'b0;
      end
    end
  end

  assign tick = tick_q;
  assign reset_quarantine = reset_quar_q;

endmodule

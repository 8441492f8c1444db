// Clock gate

module bn_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

`ifdef SYNTHESIS
  // The ICG cells are on the platform's dont-use list, so one is placed by name
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  logic en_latch;

  always_latch begin
    if (!clk) begin
      en_latch = en | test_en;
    end
  end

  assign gclk = clk & en_latch;
`endif

endmodule

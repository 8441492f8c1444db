// Level synchronizer

module bn_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst,
    input  logic [WIDTH-1:0] din,
    output logic [WIDTH-1:0] dout
);

  // Each bit crosses alone, so a multi-bit value must be Gray coded or quasi-static
  logic [WIDTH-1:0] stage_q[STAGES];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int index = 0; index < STAGES; index++) begin
        stage_q[index] <= RESET_VALUE;
      end
    end else begin
      stage_q[0] <= din;
      for (int index = 1; index < STAGES; index++) begin
        stage_q[index] <= stage_q[index-1];
      end
    end
  end

  assign dout = stage_q[STAGES-1];

endmodule

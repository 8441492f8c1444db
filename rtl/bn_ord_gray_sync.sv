// Gray count receiver

module bn_ord_gray_sync #(
    parameter int unsigned WIDTH = 4
) (
    input  logic             clk,
    input  logic             rst,
    input  logic [WIDTH-1:0] gray,
    output logic [WIDTH-1:0] count
);

  logic [WIDTH-1:0] gray_sync;

  bn_sync #(
      .WIDTH (WIDTH),
      .STAGES(2)
  ) u_sync (
      .clk (clk),
      .rst (rst),
      .din (gray),
      .dout(gray_sync)
  );

  // Convert to binary
  always_comb begin
    count[WIDTH-1] = gray_sync[WIDTH-1];
    for (int bit_index = int'(WIDTH) - 2; bit_index >= 0; bit_index--) begin
      count[bit_index] = count[bit_index+1] ^ gray_sync[bit_index];
    end
  end

endmodule

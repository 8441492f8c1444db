// Dual-clock flop array

module bn_rf_2c #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 512,
    parameter int unsigned MAX_BITS = 4096
) (
    input  logic                     wclk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     rclk,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  // Slice the width so that no array exceeds MAX_BITS and none maps to a macro
  localparam int unsigned SLICE_W = (MAX_BITS / DEPTH < WIDTH) ? MAX_BITS / DEPTH : WIDTH;
  localparam int unsigned NUM_SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

  initial begin
    if (MAX_BITS / DEPTH == 0) $error("bn_rf_2c: DEPTH %0d exceeds MAX_BITS", DEPTH);
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    localparam int unsigned LO = slice * SLICE_W;
    localparam int unsigned W = (LO + SLICE_W > WIDTH) ? WIDTH - LO : SLICE_W;

    logic [W-1:0] mem[DEPTH];

    always_ff @(posedge wclk) begin
      if (we) begin
        mem[waddr] <= wdata[LO+:W];
      end
    end

    always_ff @(posedge rclk) begin
      if (re) begin
        rdata[LO+:W] <= mem[raddr];
      end
    end
  end

endmodule

// Dual-clock register file

module bn_rf_2c #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 512,
    parameter int unsigned MAX_BITS = 4096,
    parameter bit MACRO = 1'b0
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

  // Shape of fakeregfile_64x64
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);

  // Place macros under synthesis and in the macro test build only
`ifdef SYNTHESIS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif
  localparam bit USE_MACRO = MACRO_BUILD && MACRO && DEPTH <= MACRO_DEPTH && WIDTH % MACRO_W == 0;

  if (USE_MACRO) begin : g_macro
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;

    // Words past DEPTH stay idle
    assign macro_waddr = MACRO_ADDR_W'(waddr);
    assign macro_raddr = MACRO_ADDR_W'(raddr);

    // Place the macros side by side, each holding one 64-bit lane
    for (genvar lane = 0; lane < WIDTH / MACRO_W; lane++) begin : g_lane
      fakeregfile_64x64 u_rf (
          .wclk     (wclk),
          .wen_in   (we),
          .waddr_in (macro_waddr),
          .wdata_in (wdata[lane*MACRO_W+:MACRO_W]),
          .wmask_in ({MACRO_W{1'b1}}),
          .rclk     (rclk),
          .ren_in   (re),
          .raddr_in (macro_raddr),
          .rdata_out(rdata[lane*MACRO_W+:MACRO_W])
      );
    end
  end else begin : g_flops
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

      // Hold read data until the next read
      always_ff @(posedge rclk) begin
        if (re) begin
          rdata[LO+:W] <= mem[raddr];
        end
      end
    end
  end

endmodule

// One-port SRAM

module bn_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 512
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

`ifdef SYNTHESIS
  // Map onto ASAP7 fakeram macros placed side by side
  localparam int unsigned MACRO_W = (DEPTH == 256 && WIDTH % 256 == 0) ? 256 :
                                    (DEPTH == 64 && WIDTH % 256 == 0) ? 256 :
                                    (DEPTH == 256 && WIDTH % 32 == 0) ? 32 : 0;
  localparam int unsigned NUM_MACROS = (MACRO_W == 0) ? 1 : WIDTH / MACRO_W;

  initial begin
    if (MACRO_W == 0) $error("bn_ram_1p: no macro for %0d x %0d", DEPTH, WIDTH);
  end

  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_macro
    if (DEPTH == 256 && MACRO_W == 256) begin : g_256x256
      fakeram7_256x256 u_ram (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata[macro*MACRO_W+:MACRO_W]),
          .rd_out (rdata[macro*MACRO_W+:MACRO_W])
      );
    end else if (DEPTH == 64) begin : g_64x256
      fakeram7_64x256 u_ram (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata[macro*MACRO_W+:MACRO_W]),
          .rd_out (rdata[macro*MACRO_W+:MACRO_W])
      );
    end else begin : g_256x32
      fakeram7_256x32 u_ram (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata[macro*MACRO_W+:MACRO_W]),
          .rd_out (rdata[macro*MACRO_W+:MACRO_W])
      );
    end
  end
`else
  // Behavioral model of the macro: read data one cycle after a read, held otherwise
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end
`endif

endmodule

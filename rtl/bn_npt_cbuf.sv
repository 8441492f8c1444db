// Completion buffer banks

module bn_npt_cbuf #(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned NUM_LINES = 512,
    parameter int unsigned ENTRY_W = 128,
    localparam int unsigned LINE_IDX_W = $clog2(NUM_LINES),
    localparam int unsigned BANK_DEPTH = NUM_LINES / 2
) (
    input logic clk,
    input logic rst,

    // Data lines
    input  logic                  line_wr_valid,
    input  logic [LINE_IDX_W-1:0] line_wr_idx,
    input  logic [    DATA_W-1:0] line_wr_data,
    input  logic                  line_rd_valid,
    input  logic [LINE_IDX_W-1:0] line_rd_idx,
    output logic [    DATA_W-1:0] line_rd_data,
    output logic [           1:0] line_bank_free,

    // Header entries
    input  logic                  hdr_wr_valid,
    input  logic [LINE_IDX_W-1:0] hdr_wr_idx,
    input  logic [   ENTRY_W-1:0] hdr_wr_data,
    input  logic                  hdr_rd_valid,
    input  logic [LINE_IDX_W-1:0] hdr_rd_idx,
    output logic [   ENTRY_W-1:0] hdr_rd_data,
    output logic [           1:0] hdr_bank_free
);

  logic [DATA_W-1:0] line_bank_rdata[2];
  logic [ENTRY_W-1:0] hdr_bank_rdata[2];
  logic line_rd_bank_q;
  logic hdr_rd_bank_q;

  // Writes always take their bank, so a read waits for the other bank
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic line_we;
    logic line_re;
    logic hdr_we;
    logic hdr_re;

    assign line_we = line_wr_valid && (line_wr_idx[0] == 1'(bank));
    assign line_re = line_rd_valid && (line_rd_idx[0] == 1'(bank));
    assign hdr_we = hdr_wr_valid && (hdr_wr_idx[0] == 1'(bank));
    assign hdr_re = hdr_rd_valid && (hdr_rd_idx[0] == 1'(bank));
    assign line_bank_free[bank] = !line_we;
    assign hdr_bank_free[bank] = !hdr_we;

    bn_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(DATA_W)
    ) u_line_ram (
        .clk  (clk),
        .ce   (line_we || line_re),
        .we   (line_we),
        .addr (line_we ? line_wr_idx[LINE_IDX_W-1:1] : line_rd_idx[LINE_IDX_W-1:1]),
        .wdata(line_wr_data),
        .rdata(line_bank_rdata[bank])
    );

    bn_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_hdr_ram (
        .clk  (clk),
        .ce   (hdr_we || hdr_re),
        .we   (hdr_we),
        .addr (hdr_we ? hdr_wr_idx[LINE_IDX_W-1:1] : hdr_rd_idx[LINE_IDX_W-1:1]),
        .wdata(hdr_wr_data),
        .rdata(hdr_bank_rdata[bank])
    );
  end

  // Steer read data from the bank read last
  always_ff @(posedge clk) begin
    if (rst) begin
      line_rd_bank_q <= 1'b0;
      hdr_rd_bank_q  <= 1'b0;
    end else begin
      if (line_rd_valid) begin
        line_rd_bank_q <= line_rd_idx[0];
      end
      if (hdr_rd_valid) begin
        hdr_rd_bank_q <= hdr_rd_idx[0];
      end
    end
  end

  assign line_rd_data = line_rd_bank_q ? line_bank_rdata[1] : line_bank_rdata[0];
  assign hdr_rd_data  = hdr_rd_bank_q ? hdr_bank_rdata[1] : hdr_bank_rdata[0];

endmodule

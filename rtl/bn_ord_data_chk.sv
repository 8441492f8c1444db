// Data array read checker

module bn_ord_data_chk #(
    parameter  int unsigned DEPTH    = 16,
    parameter  int unsigned WIDTH    = 512,
    parameter  int unsigned DW_CNT_W = 5,
    localparam int unsigned ADDR_W   = $clog2(DEPTH)
) (
    // Write port
    input logic              wclk,
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic [ WIDTH-1:0] wdata,

    // Read port, rclk is the gated clock of the array
    input logic              clk,
    input logic              rst,
    input logic              rclk,
    input logic              re,
    input logic [ADDR_W-1:0] raddr,
    input logic [ WIDTH-1:0] rdata,

    // Output stage fed by the read register
    input logic                out_valid,
    input logic                out_ready,
    input logic                out_sop,
    input logic [DW_CNT_W-1:0] out_dw_count
);

  logic [WIDTH-1:0] shadow[DEPTH];
  int unsigned write_count[DEPTH];
  int unsigned read_mark[DEPTH];
  int unsigned read_edges;
  logic [WIDTH-1:0] expected_q;
  logic held_q;
  logic use_data;
  logic take_data;

  // Start every word unwritten and unread
  // The counts are never reset, because either half can be reset alone while the other
  // keeps its words.
  initial begin
    for (int i = 0; i < DEPTH; i++) begin
      write_count[i] = 0;
      read_mark[i]   = 0;
    end
    read_edges = 0;
  end

  // Shadow the writes on the array's own clock
  always @(posedge wclk) begin
    if (we) begin
      shadow[waddr] <= wdata;
      write_count[waddr] <= write_count[waddr] + 1;
    end
  end

  // Capture what each read must return
  always @(posedge rclk) begin
    if (re) begin
      expected_q <= shadow[raddr];
      read_mark[raddr] <= write_count[raddr];
      read_edges <= read_edges + 1;
    end
  end

  assign use_data  = out_valid && (out_dw_count != '0);
  assign take_data = use_data && out_ready;

  // Track a read whose beat has not left the output stage
  always_ff @(posedge clk) begin
    if (rst) begin
      held_q <= 1'b0;
    end else if (re) begin
      held_q <= 1'b1;
    end else if (take_data) begin
      held_q <= 1'b0;
    end
  end

  // Read only words written since their last read
  a_read_written :
  assert property (@(posedge clk) disable iff (rst) re |-> (write_count[raddr] != read_mark[raddr]));

  // Read only with the array clock running
  a_read_clocked :
  assert property (@(posedge clk) disable iff (rst) re |=> (read_edges == $past(read_edges) + 1));

  // Read again only as the held beat leaves
  a_read_after_take :
  assert property (@(posedge clk) disable iff (rst) re |-> (!held_q || take_data));

  // Present data only from a read, unchanged since that read
  a_use_after_read :
  assert property (@(posedge clk) disable iff (rst) use_data |-> held_q);
  a_use_read_data :
  assert property (@(posedge clk) disable iff (rst) use_data |-> (rdata == expected_q));

  // Beat held in the read register while TX is stalled inside a TLP
  c_held_inside_tlp :
  cover property (@(posedge clk) disable iff (rst) use_data && !out_ready && !out_sop);

endmodule

bind bn_ord bn_ord_data_chk #(
    .DEPTH   (P_DATA_BEATS),
    .WIDTH   (DATA_W),
    .DW_CNT_W(DW_CNT_W)
) u_p_data_chk (
    .wclk        (wr_clk_ing),
    .we          (p_data_we),
    .waddr       (p_data_waddr),
    .wdata       (ing.beat_data),
    .clk         (rd_clk),
    .rst         (rd_half_rst),
    .rclk        (rd_clk_egr),
    .re          (p_data_re),
    .raddr       (p_data_raddr),
    .rdata       (p_out.data),
    .out_valid   (p_out.valid),
    .out_ready   (p_out.ready),
    .out_sop     (p_out.sop),
    .out_dw_count(p_out.dw_count)
);

bind bn_ord bn_ord_data_chk #(
    .DEPTH   (CPL_DATA_BEATS),
    .WIDTH   (DATA_W),
    .DW_CNT_W(DW_CNT_W)
) u_cpl_data_chk (
    .wclk        (wr_clk_egr),
    .we          (cpl_data_we),
    .waddr       (cpl_data_waddr),
    .wdata       (u_cpl_data_array.wdata),
    .clk         (rd_clk),
    .rst         (rd_half_rst),
    .rclk        (rd_clk_egr),
    .re          (cpl_data_re),
    .raddr       (cpl_data_raddr),
    .rdata       (cpl_out.data),
    .out_valid   (cpl_out.valid),
    .out_ready   (cpl_out.ready),
    .out_sop     (cpl_out.sop),
    .out_dw_count(cpl_out.dw_count)
);

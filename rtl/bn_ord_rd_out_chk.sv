// bn_ord_rd_out assertions

module bn_ord_rd_out_chk
  import bn_pkg::*;
#(
    parameter  int unsigned DATA_W   = 512,
    localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1)
) (
    input logic clk,
    input logic rst,

    // Head side
    input logic load,
    input logic free,
    input logic head_first,
    input logic head_last,
    input logic head_no_data,

    // Stream side
    input logic                    out_valid,
    input logic                    out_ready,
    input logic     [   HDR_W-1:0] out_hdr,
    input bn_meta_t                out_meta,
    input logic                    out_sop,
    input logic                    out_eop,
    input logic     [DW_CNT_W-1:0] out_dw_count
);

  localparam int unsigned DW_PER_BEAT = DATA_W / DW_BITS;

  logic open_q;

  // Track an open TLP from the loads
  always_ff @(posedge clk) begin
    if (rst) begin
      open_q <= 1'b0;
    end else if (load) begin
      open_q <= !head_last;
    end
  end

  // Load only into a free stage
  a_load_free :
  assert property (@(posedge clk) disable iff (rst) load |-> free);

  // Start a TLP only after the last one ended
  a_load_order :
  assert property (@(posedge clk) disable iff (rst) load |-> (head_first == !open_q));
  a_no_data_single :
  assert property (@(posedge clk) disable iff (rst)
      (load && head_no_data) |-> (head_first && head_last));

  // Hold a beat until it is taken
  a_hold :
  assert property (@(posedge clk) disable iff (rst)
      (out_valid && !out_ready) |=> out_valid && $stable(
      out_hdr
  ) && $stable(
      out_meta
  ) && $stable(
      out_sop
  ) && $stable(
      out_eop
  ) && $stable(
      out_dw_count
  ));

  // Never more dwords than a beat holds
  a_dw_bound :
  assert property (@(posedge clk) disable iff (rst)
      out_valid |-> (out_dw_count <= DW_CNT_W'(DW_PER_BEAT)));

endmodule

bind bn_ord_rd_out bn_ord_rd_out_chk #(
    .DATA_W(DATA_W)
) u_bn_ord_rd_out_chk (
    .clk         (clk),
    .rst         (rst),
    .load        (load),
    .free        (free),
    .head_first  (head_first),
    .head_last   (head_last),
    .head_no_data(head_no_data),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_hdr     (out_hdr),
    .out_meta    (out_meta),
    .out_sop     (out_sop),
    .out_eop     (out_eop),
    .out_dw_count(out_dw_count)
);

// Read-half output stage

module bn_ord_rd_out
  import bn_pkg::*;
#(
    parameter  int unsigned DATA_W   = 512,
    localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1)
) (
    input logic clk,
    input logic rst,

    // Beat of the head entry
    input  logic                    load,
    output logic                    free,
    input  logic     [   HDR_W-1:0] head_hdr,
    input  bn_meta_t                head_meta,
    input  logic                    head_first,
    input  logic                    head_last,
    input  logic                    head_no_data,
    input  logic     [DW_CNT_W-1:0] head_last_dw,

    // Stream toward bn_tx, data comes from the array
    output logic                    out_valid,
    input  logic                    out_ready,
    output logic     [   HDR_W-1:0] out_hdr,
    output bn_meta_t                out_meta,
    output logic                    out_sop,
    output logic                    out_eop,
    output logic     [DW_CNT_W-1:0] out_dw_count
);

  localparam int unsigned DW_PER_BEAT = DATA_W / DW_BITS;

  logic out_valid_q;

  assign free = !out_valid_q || out_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= 1'b1;
    end else if (out_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  // Beat fields are not reset, out_valid qualifies them
  always_ff @(posedge clk) begin
    if (load) begin
      out_hdr <= head_hdr;
      out_meta <= head_meta;
      out_sop <= head_first;
      out_eop <= head_last;
      if (head_no_data) begin
        out_dw_count <= '0;
      end else if (head_last) begin
        out_dw_count <= head_last_dw;
      end else begin
        out_dw_count <= DW_CNT_W'(DW_PER_BEAT);
      end
    end
  end

  assign out_valid = out_valid_q;

endmodule

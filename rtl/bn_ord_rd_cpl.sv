// Completion read half

module bn_ord_rd_cpl
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned CPL_HDR_DEPTH = 8,
    parameter int unsigned CPL_DATA_BEATS = 16,
    localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1),
    localparam int unsigned BEAT_CNT_W = $clog2(MAX_PAYLOAD_BYTES * 8 / DATA_W + 1),
    localparam int unsigned META_W = $bits(bn_meta_t),
    localparam int unsigned CPL_ENTRY_W = HDR_W + META_W + BEAT_CNT_W + DW_CNT_W + DOWN_GEN_W,
    localparam int unsigned CH_IDX_W = $clog2(CPL_HDR_DEPTH),
    localparam int unsigned CD_IDX_W = $clog2(CPL_DATA_BEATS),
    localparam int unsigned CH_CW = $clog2(CPL_HDR_DEPTH) + 1
) (
    input logic clk,
    input logic rst,
    input logic stopping,

    // Queue
    input  logic [      CH_CW-1:0] published,
    input  logic [      CH_CW-1:0] arrived,
    output logic                   hdr_re,
    output logic [   CH_IDX_W-1:0] hdr_raddr,
    input  logic [CPL_ENTRY_W-1:0] hdr_rdata,
    output logic                   data_re,
    output logic [   CD_IDX_W-1:0] data_raddr,
    output logic [   CH_IDX_W-1:0] head_idx,
    input  logic                   head_cleared,
    output logic                   retire,

    // Completion stream toward bn_tx, data comes from the array
    output logic                    out_valid,
    input  logic                    out_ready,
    output logic     [   HDR_W-1:0] out_hdr,
    output bn_meta_t                out_meta,
    output logic                    out_sop,
    output logic                    out_eop,
    output logic     [DW_CNT_W-1:0] out_dw_count,

    // Egress state
    input logic [ CRED_HDR_W-1:0] cplh_avail,
    input logic [CRED_DATA_W-1:0] cpld_avail,
    input logic                   contain,
    input logic [ DOWN_GEN_W-1:0] requester_gen,

    // Returned space
    output logic                  hdr_release,
    output logic [BEAT_CNT_W-1:0] beat_release,
    output logic                  idle,
    output logic                  busy
);

  logic [CH_CW-1:0] fetched_q;
  logic [CH_CW-1:0] retired_q;
  logic [CH_IDX_W-1:0] fetch_idx_q;
  logic [CH_IDX_W-1:0] head_idx_q;
  logic [CD_IDX_W-1:0] data_idx_q;
  logic head_valid_q;
  logic [BEAT_CNT_W-1:0] beat_num_q;
  logic in_tlp_q;

  logic [HDR_W-1:0] head_hdr;
  bn_meta_t head_meta;
  logic [BEAT_CNT_W-1:0] head_beats;
  logic [DW_CNT_W-1:0] head_last_dw;
  logic [DOWN_GEN_W-1:0] head_gen;
  logic [BEAT_CNT_W-1:0] head_out_beats;
  logic [CRED_DATA_W-1:0] head_need;
  logic skip;
  logic first;
  logic last;
  logic credit_ok;
  logic out_free;
  logic load;

  assign {head_gen, head_last_dw, head_beats, head_meta, head_hdr} = hdr_rdata;
  assign head_out_beats = (head_beats == '0) ? BEAT_CNT_W'(1) : head_beats;
  assign head_need = (head_beats == '0) ? '0 : CRED_DATA_W'((hdr_len_dw(head_hdr) + 11'd3) >> 2);

  // Drop whole the completions toward a contained link, and those taken before the write half
  // had seen the requester's last link down
  assign skip = head_valid_q && (contain || head_gen != requester_gen) && (beat_num_q == '0);

  // Load one beat per cycle once the head may pass every earlier write
  assign first = (beat_num_q == '0);
  assign last = (beat_num_q == head_out_beats - 1'b1);
  assign credit_ok = (cplh_avail != '0) && (cpld_avail >= head_need);
  assign load = head_valid_q && !skip && out_free &&
      (!first || (head_cleared && credit_ok && !stopping));
  assign retire = skip || (load && last);

  assign data_re = load && (head_beats != '0);
  assign data_raddr = data_idx_q;

  // Fetch the next header as the head retires
  assign hdr_re = (!head_valid_q || retire) && (arrived != fetched_q);
  assign hdr_raddr = fetch_idx_q;
  assign head_idx = head_idx_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      fetched_q <= '0;
      retired_q <= '0;
      fetch_idx_q <= '0;
      head_idx_q <= '0;
      data_idx_q <= '0;
      head_valid_q <= 1'b0;
      beat_num_q <= '0;
      in_tlp_q <= 1'b0;
    end else begin
      retired_q <= retired_q + CH_CW'(retire);

      if (hdr_re) begin
        fetched_q <= fetched_q + 1'b1;
        fetch_idx_q <= (fetch_idx_q == CH_IDX_W'(CPL_HDR_DEPTH - 1)) ? '0 : fetch_idx_q + 1'b1;
        head_idx_q <= fetch_idx_q;
        head_valid_q <= 1'b1;
      end else if (retire) begin
        head_valid_q <= 1'b0;
      end

      if (retire) begin
        beat_num_q <= '0;
      end else if (load) begin
        beat_num_q <= beat_num_q + 1'b1;
      end

      // Advance the data pointer past read or skipped beats
      if (data_re) begin
        data_idx_q <= (data_idx_q == CD_IDX_W'(CPL_DATA_BEATS - 1)) ? '0 : data_idx_q + 1'b1;
      end else if (skip) begin
        if (32'(data_idx_q) + 32'(head_beats) >= CPL_DATA_BEATS) begin
          data_idx_q <= CD_IDX_W'(32'(data_idx_q) + 32'(head_beats) - CPL_DATA_BEATS);
        end else begin
          data_idx_q <= data_idx_q + CD_IDX_W'(head_beats);
        end
      end

      if (load) begin
        in_tlp_q <= !last;
      end
    end
  end

  // Output stage
  bn_ord_rd_out #(
      .DATA_W(DATA_W)
  ) u_out (
      .clk         (clk),
      .rst         (rst),
      .load        (load),
      .free        (out_free),
      .head_hdr    (head_hdr),
      .head_meta   (head_meta),
      .head_first  (first),
      .head_last   (last),
      .head_no_data(head_beats == '0),
      .head_last_dw(head_last_dw),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_hdr     (out_hdr),
      .out_meta    (out_meta),
      .out_sop     (out_sop),
      .out_eop     (out_eop),
      .out_dw_count(out_dw_count)
  );

  assign hdr_release = retire;
  assign beat_release = data_re ? BEAT_CNT_W'(1) : skip ? head_beats : '0;

  assign idle = !out_valid && !in_tlp_q;
  assign busy = (published != retired_q) || !idle;

endmodule

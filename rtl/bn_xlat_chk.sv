// Ingress address translation checker

module bn_xlat_chk
  import bn_pkg::*;
#(
    parameter int unsigned NUM_RIDS = 32
) (
    input logic clk,
    input logic rst,
    input logic in_valid,
    input logic [HDR_W-1:0] in_hdr,
    input bn_meta_t in_meta,
    input logic out_valid,
    input logic [HDR_W-1:0] out_hdr,
    input bn_meta_t out_meta,
    input logic [NUM_RIDS-1:0] rid_valid,
    input logic [NUM_RIDS-1:0][15:0] rid_value
);

  localparam int unsigned LATENCY = 3;

  // Delay the input to line it up with the output
  logic [LATENCY-1:0] live_q;
  logic in_valid_q[LATENCY];
  logic [HDR_W-1:0] in_hdr_q[LATENCY];
  bn_meta_t in_meta_q[LATENCY];

  always_ff @(posedge clk) begin
    if (rst) begin
      live_q <= '0;
      for (int stage = 0; stage < LATENCY; stage++) begin
        in_valid_q[stage] <= 1'b0;
      end
    end else begin
      live_q <= {live_q[LATENCY-2:0], 1'b1};
      in_valid_q[0] <= in_valid;
      for (int stage = 1; stage < LATENCY; stage++) begin
        in_valid_q[stage] <= in_valid_q[stage-1];
      end
    end
    in_hdr_q[0]  <= in_hdr;
    in_meta_q[0] <= in_meta;
    for (int stage = 1; stage < LATENCY; stage++) begin
      in_hdr_q[stage]  <= in_hdr_q[stage-1];
      in_meta_q[stage] <= in_meta_q[stage-1];
    end
  end

  logic [HDR_W-1:0] src_hdr;
  bn_meta_t src_meta;
  logic [63:0] src_addr;
  logic [63:0] out_addr;
  logic [15:0] req_id;

  assign src_hdr  = in_hdr_q[LATENCY-1];
  assign src_meta = in_meta_q[LATENCY-1];
  assign src_addr = hdr_addr(src_hdr);
  assign out_addr = hdr_addr(out_hdr);
  assign req_id   = hdr_req_id(src_hdr);

  // Fixed latency, no loss, and extra headers only to log a forwarded poisoned write
  logic main_out;
  logic log_out;
  logic prev_poisoned_q;
  logic [HDR_W-1:0] prev_src_hdr_q;

  assign main_out = out_valid && in_valid_q[LATENCY-1];
  assign log_out  = out_valid && !in_valid_q[LATENCY-1];

  always_ff @(posedge clk) begin
    if (rst) begin
      prev_poisoned_q <= 1'b0;
    end else begin
      prev_poisoned_q <= main_out && src_meta.err_valid && src_meta.err_kind == ERR_POISONED &&
          out_meta.route == ROUTE_FWD && out_meta.cls == CLS_P;
    end
    prev_src_hdr_q <= src_hdr;
  end

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (rst)
      live_q[LATENCY-1] && in_valid_q[LATENCY-1] |-> out_valid);

  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (rst) !live_q[LATENCY-1] |-> !out_valid);

  a_log_after_poisoned :
  assert property (@(posedge clk) disable iff (rst)
      log_out |-> prev_poisoned_q && out_meta.cls == CLS_CPL && out_meta.route == ROUTE_DROP &&
                  out_meta.err_valid && out_meta.err_kind == ERR_POISONED &&
                  out_hdr == prev_src_hdr_q);

  a_log_slot_free :
  assert property (@(posedge clk) disable iff (rst) prev_poisoned_q |-> log_out);

  a_poisoned_forward_silent :
  assert property (@(posedge clk) disable iff (rst)
      main_out && out_meta.route == ROUTE_FWD && out_meta.cls == CLS_P |-> !out_meta.err_valid);

  // Side fields pass through
  a_meta_kept :
  assert property (@(posedge clk) disable iff (rst)
      main_out |-> out_meta.cls == src_meta.cls && out_meta.bar == src_meta.bar &&
                    out_meta.reg_data == src_meta.reg_data);

  // A route only changes into an unsupported request
  a_route_only_to_ur :
  assert property (@(posedge clk) disable iff (rst)
      main_out && out_meta.route != src_meta.route |->
      out_meta.err_valid && out_meta.err_kind == ERR_UR &&
      out_meta.route == (out_meta.cls == CLS_NP ? ROUTE_GEN_UR : ROUTE_DROP) &&
      (src_meta.bar == BAR_2 || src_meta.bar == BAR_4));

  a_route_legal :
  assert property (@(posedge clk) disable iff (rst)
      out_valid |->
      (out_meta.cls == CLS_CPL ? (out_meta.route == ROUTE_DROP && out_meta.err_valid) :
       out_meta.cls == CLS_P ? (out_meta.route != ROUTE_GEN_UR) :
       (out_meta.cls == CLS_NP)));

  // Forwarded headers keep every field but the address, and the page offset
  a_header_fields_kept :
  assert property (@(posedge clk) disable iff (rst)
      main_out |-> out_hdr[28:0] == src_hdr[28:0] && out_hdr[31:30] == src_hdr[31:30] &&
                    out_hdr[63:32] == src_hdr[63:32] && out_addr[11:0] == src_addr[11:0]);

  a_untranslated_unchanged :
  assert property (@(posedge clk) disable iff (rst)
      main_out && !(out_meta.route == ROUTE_FWD && out_meta.cls != CLS_CPL) |->
      out_hdr == src_hdr);

  logic out_4dw;

  assign out_4dw = hdr_is_4dw(out_hdr);

  a_format_matches_address :
  assert property (@(posedge clk) disable iff (rst)
      main_out && out_meta.route == ROUTE_FWD && out_meta.cls != CLS_CPL |->
      out_4dw == (out_addr[63:32] != '0) && (out_4dw || out_hdr[127:96] == '0));

  // Requester-ID hit is the lowest matching entry
  logic table_hit;
  logic [$clog2(NUM_RIDS+1)-1:0] table_idx;

  always_comb begin
    table_hit = 1'b0;
    table_idx = '0;
    for (int rid_index = 0; rid_index < NUM_RIDS; rid_index++) begin
      if (!table_hit && rid_valid[rid_index] && rid_value[rid_index] == req_id) begin
        table_hit = 1'b1;
        table_idx = ($clog2(NUM_RIDS + 1))'(rid_index);
      end
    end
  end

  a_rid_lookup :
  assert property (@(posedge clk) disable iff (rst)
      main_out && out_meta.cls != CLS_CPL |->
      out_meta.rid_hit == table_hit &&
      (!table_hit || out_meta.rid_idx == RID_IDX_W'(table_idx)));

endmodule

bind bn_xlat bn_xlat_chk #(
    .NUM_RIDS(NUM_RIDS)
) u_xlat_chk (
    .clk      (clk),
    .rst      (rst),
    .in_valid (hdr_in.valid),
    .in_hdr   (hdr_in.hdr),
    .in_meta  (hdr_in.meta),
    .out_valid(hdr_out.valid),
    .out_hdr  (hdr_out.hdr),
    .out_meta (hdr_out.meta),
    .rid_valid(regs_cfg.rid_valid),
    .rid_value(regs_cfg.rid_value)
);

// Egress credit counters

module bn_credit
  import bn_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst,
    input  logic                             link_down,
    // Every non-posted request sent is a read without data, so the NPD limit is never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  bn_cred_limit_t                   limit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             take,
    input  bn_class_e                        take_class,
    input  logic           [CRED_DATA_W-1:0] take_data,
    output logic           [ CRED_HDR_W-1:0] ph_avail,
    output logic           [CRED_DATA_W-1:0] pd_avail,
    output logic           [ CRED_HDR_W-1:0] nph_avail,
    output logic           [ CRED_HDR_W-1:0] cplh_avail,
    output logic           [CRED_DATA_W-1:0] cpld_avail
);

  logic [CRED_HDR_W-1:0] ph_used_q;
  logic [CRED_DATA_W-1:0] pd_used_q;
  logic [CRED_HDR_W-1:0] nph_used_q;
  logic [CRED_HDR_W-1:0] cplh_used_q;
  logic [CRED_DATA_W-1:0] cpld_used_q;

  logic [CRED_HDR_W-1:0] ph_used_next;
  logic [CRED_DATA_W-1:0] pd_used_next;
  logic [CRED_HDR_W-1:0] nph_used_next;
  logic [CRED_HDR_W-1:0] cplh_used_next;
  logic [CRED_DATA_W-1:0] cpld_used_next;

  logic take_p;
  logic take_np;
  logic take_cpl;

  // Remaining credits. Up to half the counter range can be outstanding, so exactly
  // half is a full window and only a larger difference means the count ran ahead.
  function automatic logic [CRED_HDR_W-1:0] hdr_left(input logic [CRED_HDR_W-1:0] limit_value,
                                                     input logic [CRED_HDR_W-1:0] used,
                                                     input logic infinite);
    logic [CRED_HDR_W-1:0] diff;
    diff = limit_value - used;
    if (infinite) begin
      return '1;
    end else if (diff[CRED_HDR_W-1] && diff[CRED_HDR_W-2:0] != '0) begin
      return '0;
    end else begin
      return diff;
    end
  endfunction

  function automatic logic [CRED_DATA_W-1:0] data_left(input logic [CRED_DATA_W-1:0] limit_value,
                                                       input logic [CRED_DATA_W-1:0] used,
                                                       input logic infinite);
    logic [CRED_DATA_W-1:0] diff;
    diff = limit_value - used;
    if (infinite) begin
      return '1;
    end else if (diff[CRED_DATA_W-1] && diff[CRED_DATA_W-2:0] != '0) begin
      return '0;
    end else begin
      return diff;
    end
  endfunction

  // Consumption by class
  assign take_p = take && (take_class == CLS_P);
  assign take_np = take && (take_class == CLS_NP);
  assign take_cpl = take && (take_class == CLS_CPL);

  assign ph_used_next = ph_used_q + CRED_HDR_W'(take_p);
  assign pd_used_next = pd_used_q + (take_p ? take_data : '0);
  assign nph_used_next = nph_used_q + CRED_HDR_W'(take_np);
  assign cplh_used_next = cplh_used_q + CRED_HDR_W'(take_cpl);
  assign cpld_used_next = cpld_used_q + (take_cpl ? take_data : '0);

  // Consumed counters, held at zero while the link is down
  always_ff @(posedge clk) begin
    if (rst || link_down) begin
      ph_used_q   <= '0;
      pd_used_q   <= '0;
      nph_used_q  <= '0;
      cplh_used_q <= '0;
      cpld_used_q <= '0;
    end else begin
      ph_used_q   <= ph_used_next;
      pd_used_q   <= pd_used_next;
      nph_used_q  <= nph_used_next;
      cplh_used_q <= cplh_used_next;
      cpld_used_q <= cpld_used_next;
    end
  end

  // Registered remaining credits, a take is already counted in the next cycle
  always_ff @(posedge clk) begin
    if (rst || link_down) begin
      ph_avail   <= '0;
      pd_avail   <= '0;
      nph_avail  <= '0;
      cplh_avail <= '0;
      cpld_avail <= '0;
    end else begin
      ph_avail   <= hdr_left(limit.ph_limit, ph_used_next, limit.ph_inf);
      pd_avail   <= data_left(limit.pd_limit, pd_used_next, limit.pd_inf);
      nph_avail  <= hdr_left(limit.nph_limit, nph_used_next, limit.nph_inf);
      cplh_avail <= hdr_left(limit.cplh_limit, cplh_used_next, limit.cplh_inf);
      cpld_avail <= data_left(limit.cpld_limit, cpld_used_next, limit.cpld_inf);
    end
  end

endmodule

// Controller TLP stream

interface bn_tlp_if #(
    parameter int unsigned DATA_W = 512
);
  import bn_pkg::*;

  localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1);

  logic [HDR_W-1:0] hdr;
  logic [DATA_W-1:0] data;
  logic sop;
  logic eop;
  logic [DW_CNT_W-1:0] dw_count;
  bn_bar_e bar;
  logic p_valid;
  logic p_ready;
  logic np_valid;
  logic np_ready;
  logic cpl_valid;
  logic cpl_ready;

  modport src(
      output hdr,
      output data,
      output sop,
      output eop,
      output dw_count,
      output bar,
      output p_valid,
      output np_valid,
      output cpl_valid,
      input p_ready,
      input np_ready,
      input cpl_ready
  );

  modport dst(
      input hdr,
      input data,
      input sop,
      input eop,
      input dw_count,
      input bar,
      input p_valid,
      input np_valid,
      input cpl_valid,
      output p_ready,
      output np_ready,
      output cpl_ready
  );
endinterface

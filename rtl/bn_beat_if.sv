// Beat stream between units

interface bn_beat_if #(
    parameter int unsigned DATA_W = 512
);
  import bn_pkg::*;

  localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1);

  logic valid;
  logic ready;
  logic [HDR_W-1:0] hdr;
  bn_meta_t meta;
  logic [DATA_W-1:0] data;
  logic sop;
  logic eop;
  logic [DW_CNT_W-1:0] dw_count;

  modport src(
      output valid,
      output hdr,
      output meta,
      output data,
      output sop,
      output eop,
      output dw_count,
      input ready
  );

  modport dst(
      input valid,
      input hdr,
      input meta,
      input data,
      input sop,
      input eop,
      input dw_count,
      output ready
  );
endinterface

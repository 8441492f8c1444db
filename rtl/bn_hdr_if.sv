// Header bus without backpressure

interface bn_hdr_if;
  import bn_pkg::*;

  logic valid;
  logic [HDR_W-1:0] hdr;
  bn_meta_t meta;

  modport src(output valid, output hdr, output meta);

  modport dst(input valid, input hdr, input meta);
endinterface

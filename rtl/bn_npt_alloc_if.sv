// Tag and buffer grant for a non-posted request at egress

interface bn_npt_alloc_if;
  import bn_pkg::*;

  logic valid;
  logic ready;
  logic refuse;
  logic [HDR_W-1:0] hdr;
  logic [TAG_IDX_W-1:0] tag;
  logic refuse_done;

  modport ord(output valid, output refuse, output hdr, input ready, input tag, input refuse_done);

  modport npt(input valid, input refuse, input hdr, output ready, output tag, output refuse_done);
endinterface

// Tag and buffer grant for a non-posted request at egress

interface bn_npt_alloc_if;
  import bn_pkg::*;

  logic valid;
  logic ready;
  logic refuse;
  logic [HDR_W-1:0] hdr;
  logic [TAG_IDX_W-1:0] tag;
  logic refuse_done;

  // Tags still in use, and granted reads withdrawn before they left, by bn_ord or by bn_tx
  logic [MAX_TAGS-1:0] tag_live;
  logic cancel;
  logic [TAG_IDX_W-1:0] cancel_tag;
  logic tx_cancel;
  logic [TAG_IDX_W-1:0] tx_cancel_tag;

  // Read whose first beat the port takes in this cycle
  logic tx_sent;
  logic [TAG_IDX_W-1:0] tx_sent_tag;

  modport ord(
      output valid,
      output refuse,
      output hdr,
      input ready,
      input tag,
      input refuse_done,
      input tag_live,
      output cancel,
      output cancel_tag
  );

  modport npt(
      input valid,
      input refuse,
      input hdr,
      output ready,
      output tag,
      output refuse_done,
      output tag_live,
      input cancel,
      input cancel_tag,
      input tx_cancel,
      input tx_cancel_tag,
      input tx_sent,
      input tx_sent_tag
  );

  modport tx(
      input tag_live,
      output tx_cancel,
      output tx_cancel_tag,
      output tx_sent,
      output tx_sent_tag
  );
endinterface

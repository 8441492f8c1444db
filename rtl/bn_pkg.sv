// Bernina-NTB shared types

package bn_pkg;

  // Bus and header geometry
  localparam int unsigned HDR_W = 128;
  localparam int unsigned DW_BITS = 32;
  localparam int unsigned MAX_PAYLOAD_BYTES = 512;
  localparam int unsigned LINE_BYTES = 64;

  // Link-down count of a requester, carried by its queued requests and completions
  localparam int unsigned DOWN_GEN_W = 2;

  // Peer register read answers that a register file holds
  localparam int unsigned INT_RD_SLOTS = 2;

  // Upper bounds of the swept parameters, used for fixed-width fields
  localparam int unsigned MAX_TAGS = 128;
  localparam int unsigned MAX_SEGS = 64;
  localparam int unsigned MAX_RIDS = 64;
  localparam int unsigned TAG_IDX_W = $clog2(MAX_TAGS);
  localparam int unsigned SEG_IDX_W = $clog2(MAX_SEGS);
  localparam int unsigned RID_IDX_W = $clog2(MAX_RIDS);

  // Credit counter widths (PCIe flow-control field widths)
  localparam int unsigned CRED_HDR_W = 8;
  localparam int unsigned CRED_DATA_W = 12;

  localparam int unsigned MSIX_VEC_W = 11;
  localparam int unsigned LEN_W = 10;
  localparam int unsigned BCNT_W = 13;

  // Register access width carried with a header
  localparam int unsigned REG_DATA_W = 64;

  // Reset value of CPL_TIMEOUT, prescale cycles per age tick
  localparam logic [23:0] CPL_TIMEOUT_RESET_DEFAULT = 24'h089544;

  // Link state reported by the controller
  typedef enum logic [1:0] {
    LINK_L0   = 2'd0,
    LINK_L1   = 2'd1,
    LINK_DOWN = 2'd2
  } bn_link_e;

  // BAR hit reported by the controller
  typedef enum logic [2:0] {
    BAR_0 = 3'd0,
    BAR_1 = 3'd1,
    BAR_2 = 3'd2,
    BAR_3 = 3'd3,
    BAR_4 = 3'd4,
    BAR_5 = 3'd5,
    BAR_NONE = 3'd7
  } bn_bar_e;

  // TLP class of a queue or channel
  typedef enum logic [1:0] {
    CLS_P   = 2'd0,
    CLS_NP  = 2'd1,
    CLS_CPL = 2'd2
  } bn_class_e;

  // Where the end of the ingress header pipeline sends a TLP
  typedef enum logic [2:0] {
    ROUTE_FWD = 3'd0,
    ROUTE_INT = 3'd1,
    ROUTE_LOCAL = 3'd2,
    ROUTE_GEN_UR = 3'd3,
    ROUTE_DROP = 3'd4
  } bn_route_e;

  // Error report types on the sideband
  typedef enum logic [2:0] {
    ERR_UR = 3'd0,
    ERR_MALFORMED = 3'd1,
    ERR_POISONED = 3'd2,
    ERR_UNEXP_CPL = 3'd3,
    ERR_CPL_TIMEOUT = 3'd4,
    ERR_PEER_DROP = 3'd5
  } bn_err_e;

  // Completion status
  typedef enum logic [2:0] {
    CPL_SC  = 3'b000,
    CPL_UR  = 3'b001,
    CPL_CRS = 3'b010,
    CPL_CA  = 3'b100
  } bn_cpl_status_e;

  // Fmt field
  localparam logic [2:0] FMT_3DW_ND = 3'b000;
  localparam logic [2:0] FMT_4DW_ND = 3'b001;
  localparam logic [2:0] FMT_3DW_D = 3'b010;
  localparam logic [2:0] FMT_4DW_D = 3'b011;
  localparam logic [2:0] FMT_PREFIX = 3'b100;

  // Type field
  localparam logic [4:0] TYPE_MEM = 5'b00000;
  localparam logic [4:0] TYPE_MEM_LK = 5'b00001;
  localparam logic [4:0] TYPE_IO = 5'b00010;
  localparam logic [4:0] TYPE_CFG0 = 5'b00100;
  localparam logic [4:0] TYPE_CFG1 = 5'b00101;
  localparam logic [4:0] TYPE_CPL = 5'b01010;
  localparam logic [4:0] TYPE_CPL_LK = 5'b01011;
  localparam logic [4:0] TYPE_FETCH_ADD = 5'b01100;
  localparam logic [4:0] TYPE_SWAP = 5'b01101;
  localparam logic [4:0] TYPE_CAS = 5'b01110;
  localparam logic [1:0] TYPE_MSG_HI = 2'b10;

  // Header dword layout. Dword i sits at hdr[32*i +: 32] and the first byte
  // on the wire of each dword is in bits 31:24, as in the PCIe figures.
  function automatic logic [31:0] hdr_dw(input logic [HDR_W-1:0] hdr, input int unsigned index);
    return hdr[32*index+:32];
  endfunction

  function automatic logic [2:0] hdr_fmt(input logic [HDR_W-1:0] hdr);
    return hdr[31:29];
  endfunction

  function automatic logic [4:0] hdr_type(input logic [HDR_W-1:0] hdr);
    return hdr[28:24];
  endfunction

  function automatic logic hdr_is_4dw(input logic [HDR_W-1:0] hdr);
    return hdr[29];
  endfunction

  function automatic logic hdr_has_data(input logic [HDR_W-1:0] hdr);
    return hdr[30];
  endfunction

  function automatic logic [2:0] hdr_tc(input logic [HDR_W-1:0] hdr);
    return hdr[22:20];
  endfunction

  // Attr[2] is ID-based ordering, Attr[1] relaxed ordering, Attr[0] no snoop
  function automatic logic hdr_ido(input logic [HDR_W-1:0] hdr);
    return hdr[18];
  endfunction

  function automatic logic hdr_ro(input logic [HDR_W-1:0] hdr);
    return hdr[13];
  endfunction

  function automatic logic hdr_td(input logic [HDR_W-1:0] hdr);
    return hdr[15];
  endfunction

  function automatic logic hdr_ep(input logic [HDR_W-1:0] hdr);
    return hdr[14];
  endfunction

  // Length in dwords, 0 encodes 1024
  function automatic logic [LEN_W:0] hdr_len_dw(input logic [HDR_W-1:0] hdr);
    return (hdr[9:0] == '0) ? 11'd1024 : {1'b0, hdr[9:0]};
  endfunction

  // Request fields
  function automatic logic [15:0] hdr_req_id(input logic [HDR_W-1:0] hdr);
    return hdr[63:48];
  endfunction

  function automatic logic [9:0] hdr_req_tag(input logic [HDR_W-1:0] hdr);
    return {hdr[23], hdr[19], hdr[47:40]};
  endfunction

  function automatic logic [3:0] hdr_last_be(input logic [HDR_W-1:0] hdr);
    return hdr[39:36];
  endfunction

  function automatic logic [3:0] hdr_first_be(input logic [HDR_W-1:0] hdr);
    return hdr[35:32];
  endfunction

  function automatic logic [63:0] hdr_addr(input logic [HDR_W-1:0] hdr);
    return hdr[29] ? {hdr[95:64], hdr[127:98], 2'b00} : {32'd0, hdr[95:66], 2'b00};
  endfunction

  // Completion fields
  function automatic logic [15:0] cpl_completer_id(input logic [HDR_W-1:0] hdr);
    return hdr[63:48];
  endfunction

  function automatic logic [2:0] cpl_status(input logic [HDR_W-1:0] hdr);
    return hdr[47:45];
  endfunction

  function automatic logic [11:0] cpl_byte_count(input logic [HDR_W-1:0] hdr);
    return hdr[43:32];
  endfunction

  function automatic logic [15:0] cpl_req_id(input logic [HDR_W-1:0] hdr);
    return hdr[95:80];
  endfunction

  function automatic logic [9:0] cpl_tag(input logic [HDR_W-1:0] hdr);
    return {hdr[23], hdr[19], hdr[79:72]};
  endfunction

  function automatic logic [6:0] cpl_lower_addr(input logic [HDR_W-1:0] hdr);
    return hdr[70:64];
  endfunction

  // Field setters
  function automatic logic [HDR_W-1:0] hdr_with_req_id(input logic [HDR_W-1:0] hdr,
                                                       input logic [15:0] req_id);
    logic [HDR_W-1:0] result;
    result = hdr;
    result[63:48] = req_id;
    return result;
  endfunction

  function automatic logic [HDR_W-1:0] hdr_with_req_tag(input logic [HDR_W-1:0] hdr,
                                                        input logic [9:0] tag);
    logic [HDR_W-1:0] result;
    result = hdr;
    result[23] = tag[9];
    result[19] = tag[8];
    result[47:40] = tag[7:0];
    return result;
  endfunction

  function automatic logic [HDR_W-1:0] cpl_with_ids(
      input logic [HDR_W-1:0] hdr, input logic [15:0] completer_id, input logic [15:0] req_id,
      input logic [9:0] tag);
    logic [HDR_W-1:0] result;
    result = hdr;
    result[63:48] = completer_id;
    result[95:80] = req_id;
    result[23] = tag[9];
    result[19] = tag[8];
    result[79:72] = tag[7:0];
    return result;
  endfunction

  // Rewrite the address, choosing 3DW below 4 GB and 4DW at or above it
  function automatic logic [HDR_W-1:0] hdr_with_addr(input logic [HDR_W-1:0] hdr,
                                                     input logic [63:0] addr);
    logic [HDR_W-1:0] result;
    logic [1:0] processing_hint;
    processing_hint = hdr[29] ? hdr[97:96] : hdr[65:64];
    result = hdr;
    if (addr[63:32] != '0) begin
      result[29] = 1'b1;
      result[95:64] = addr[63:32];
      result[127:96] = {addr[31:2], processing_hint};
    end else begin
      result[29] = 1'b0;
      result[95:64] = {addr[31:2], processing_hint};
      result[127:96] = '0;
    end
    return result;
  endfunction

  // Build a completion header
  function automatic logic [HDR_W-1:0] cpl_make(
      input logic with_data, input logic [2:0] status, input logic [15:0] completer_id,
      input logic [11:0] byte_count, input logic [15:0] req_id, input logic [9:0] tag,
      input logic [6:0] lower_addr, input logic [9:0] length_dw, input logic [2:0] tc,
      input logic [2:0] attr);
    logic [HDR_W-1:0] result;
    result = '0;
    result[31:29] = with_data ? FMT_3DW_D : FMT_3DW_ND;
    result[28:24] = TYPE_CPL;
    result[23] = tag[9];
    result[22:20] = tc;
    result[19] = tag[8];
    result[18] = attr[2];
    result[13:12] = attr[1:0];
    result[9:0] = with_data ? length_dw : 10'd0;
    result[63:48] = completer_id;
    result[47:45] = status;
    result[43:32] = byte_count;
    result[95:80] = req_id;
    result[79:72] = tag[7:0];
    result[70:64] = lower_addr;
    return result;
  endfunction

  // Bytes a read asks for, from its length and byte enables
  function automatic logic [BCNT_W-1:0] read_byte_count(
      input logic [LEN_W:0] len_dw, input logic [3:0] first_be, input logic [3:0] last_be);
    logic [BCNT_W-1:0] total;
    logic [BCNT_W-1:0] first_skip;
    logic [BCNT_W-1:0] last_skip;
    logic [BCNT_W-1:0] top_skip;
    first_skip = first_be[0] ? 'd0 : first_be[1] ? 'd1 : first_be[2] ? 'd2 : 'd3;
    last_skip  = last_be[3] ? 'd0 : last_be[2] ? 'd1 : last_be[1] ? 'd2 : 'd3;
    top_skip   = first_be[3] ? 'd0 : first_be[2] ? 'd1 : first_be[1] ? 'd2 : 'd3;
    if (first_be == 4'd0) begin
      // A zero-length read returns a byte count of 1
      total = BCNT_W'(1);
    end else if (len_dw == 11'd1) begin
      total = BCNT_W'(4) - first_skip - top_skip;
    end else begin
      total = BCNT_W'({len_dw, 2'b00}) - first_skip - last_skip;
    end
    return total;
  endfunction

  // Payload byte count to beats on the data bus
  function automatic int unsigned beats_for_dw(input int unsigned len_dw,
                                               input int unsigned data_w);
    return (len_dw + data_w / DW_BITS - 1) / (data_w / DW_BITS);
  endfunction

  // Credit limits advertised by the controller for the bridge's transmit side
  typedef struct packed {
    logic [CRED_HDR_W-1:0] ph_limit;
    logic [CRED_DATA_W-1:0] pd_limit;
    logic [CRED_HDR_W-1:0] nph_limit;
    logic [CRED_DATA_W-1:0] npd_limit;
    logic [CRED_HDR_W-1:0] cplh_limit;
    logic [CRED_DATA_W-1:0] cpld_limit;
    logic ph_inf;
    logic pd_inf;
    logic nph_inf;
    logic npd_inf;
    logic cplh_inf;
    logic cpld_inf;
  } bn_cred_limit_t;

  // Configuration fields the controller owns and the bridge reads
  typedef struct packed {
    logic [15:0] func_id;
    logic bus_master_en;
    logic [2:0] max_payload;
    logic [2:0] max_read_req;
    logic ro_en;
    logic ido_en;
    logic tag10_en;
  } bn_ctrl_cfg_t;

  // Side information carried beside a header between units
  typedef struct packed {
    bn_class_e cls;
    bn_route_e route;
    bn_bar_e bar;
    logic err_valid;
    bn_err_e err_kind;
    logic rid_hit;
    logic [RID_IDX_W-1:0] rid_idx;
    logic [15:0] orig_req_id;
    logic [9:0] orig_tag;
    logic [TAG_IDX_W-1:0] bridge_tag;
    logic no_resv;
    logic [REG_DATA_W-1:0] reg_data;
  } bn_meta_t;

  // Error event toward the error report port of one side
  typedef struct packed {
    logic valid;
    bn_err_e kind;
    logic [HDR_W-1:0] hdr;
  } bn_err_evt_t;

  // Level status toward bn_pm of one side, every bit already in that side's clock
  typedef struct packed {
    logic queued_toward;
    logic gen_pending;
    logic msix_pending;
    logic reads_on_link;
    logic reads_of_hosts;
    logic held_at_port;
  } bn_pm_busy_t;

  // BAR0 register map of one side, byte offsets
  localparam int unsigned BAR0_BYTES = 8192;
  localparam int unsigned BAR0_ADDR_W = 13;

  localparam logic [12:0] REG_ID = 13'h0000;
  localparam logic [12:0] REG_CAP = 13'h0004;
  localparam logic [12:0] REG_CTRL = 13'h0008;
  localparam logic [12:0] REG_STATUS = 13'h000C;
  localparam logic [12:0] REG_BAR2_XLAT_LO = 13'h0010;
  localparam logic [12:0] REG_BAR2_XLAT_HI = 13'h0014;
  localparam logic [12:0] REG_BAR2_LIMIT = 13'h0018;
  localparam logic [12:0] REG_BAR_SIZE = 13'h001C;
  localparam logic [12:0] REG_CPL_TIMEOUT = 13'h0020;
  localparam logic [12:0] REG_L1_HYST = 13'h0024;
  localparam logic [12:0] REG_COALESCE = 13'h0028;
  localparam logic [12:0] REG_ERR_STATUS = 13'h002C;
  localparam logic [12:0] REG_CNT_UR = 13'h0040;
  localparam logic [12:0] REG_CNT_MALFORMED = 13'h0044;
  localparam logic [12:0] REG_CNT_POISONED = 13'h0048;
  localparam logic [12:0] REG_CNT_PEER_DROP = 13'h004C;
  localparam logic [12:0] REG_CNT_UNEXP_CPL = 13'h0050;
  localparam logic [12:0] REG_CNT_TIMEOUT = 13'h0054;
  localparam logic [12:0] REG_DB_STATUS = 13'h0080;
  localparam logic [12:0] REG_DB_MASK = 13'h0084;
  localparam logic [12:0] REG_DB_MASK_SET = 13'h0088;
  localparam logic [12:0] REG_DB_MASK_CLR = 13'h008C;
  localparam logic [12:0] REG_MSG_STATUS = 13'h0090;
  localparam logic [12:0] REG_VEC_MAP = 13'h0100;
  localparam logic [12:0] REG_SPAD = 13'h0200;
  localparam logic [12:0] REG_MSG_IN = 13'h0240;
  localparam logic [12:0] REG_SEG_TABLE = 13'h0400;
  localparam logic [12:0] REG_RID_TABLE = 13'h0600;
  localparam logic [12:0] REG_PEER_BASE = 13'h1000;
  localparam logic [12:0] REG_PEER_DB_SET = 13'h1000;
  localparam logic [12:0] REG_PEER_SPAD = 13'h1200;
  localparam logic [12:0] REG_PEER_MSG = 13'h1240;

  localparam int unsigned NUM_DOORBELLS = 32;
  localparam int unsigned NUM_SPADS = 8;
  localparam int unsigned NUM_MSGS = 4;

  // CTRL register bits
  localparam int unsigned CTRL_FWD_EN = 0;
  localparam int unsigned CTRL_BAR2_EN = 1;
  localparam int unsigned CTRL_BAR4_EN = 2;
  localparam int unsigned CTRL_POISON_DROP = 3;
  localparam int unsigned CTRL_RID_CHECK_EN = 4;

  // MSI-X vectors of the fixed events, doorbells use the vector map
  localparam logic [MSIX_VEC_W-1:0] VEC_MSG = 11'd32;
  localparam logic [MSIX_VEC_W-1:0] VEC_LINK = 11'd33;
  localparam logic [MSIX_VEC_W-1:0] VEC_ERR = 11'd34;

endpackage

// BAR0 register file of one side

module bn_regs
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned NUM_SEGS = 32,
    parameter int unsigned NUM_RIDS = 32,
    parameter int unsigned NUM_TAGS = 64,
    parameter logic [23:0] CPL_TIMEOUT_RESET = CPL_TIMEOUT_RESET_DEFAULT
) (
    input logic clk,
    input logic rst,
    // Only the function ID is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input bn_ctrl_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input bn_link_e link,
    input logic peer_down,

    // Tables and controls toward the datapath
    bn_cfg_if.regs regs_cfg,

    // Accesses
    bn_hdr_if.dst local_in,
    bn_hdr_if.dst int_in,
    bn_beat_if.src rsp_out,
    bn_beat_if.src int_cpl_out,
    bn_slot_if.giver int_rd_slot,

    // Events from the other units
    input bn_err_evt_t npt_err,
    input logic egress_drop,
    input logic egress_lost,

    // Sideband
    output logic                  msix_valid,
    output logic [MSIX_VEC_W-1:0] msix_vector,
    input  logic                  msix_ready,
    output logic                  err_valid,
    output logic [           2:0] err_type,
    output logic [     HDR_W-1:0] err_hdr,
    input  logic                  err_ready,
    output logic                  msix_pending,
    output logic                  egr_req
);

  localparam int unsigned NUM_COUNTERS = 6;
  localparam int unsigned QWORD_W = BAR0_ADDR_W - 3;
  localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1);
  localparam int unsigned SLOT_CNT_W = $clog2(INT_RD_SLOTS + 1);
  localparam logic [31:0] BLOCK_ID = 32'h424E_0100;

  // Quadword numbers of the register groups
  localparam logic [QWORD_W-1:0] QW_ID = QWORD_W'(REG_ID >> 3);
  localparam logic [QWORD_W-1:0] QW_CTRL = QWORD_W'(REG_CTRL >> 3);
  localparam logic [QWORD_W-1:0] QW_BAR2_XLAT = QWORD_W'(REG_BAR2_XLAT_LO >> 3);
  localparam logic [QWORD_W-1:0] QW_BAR2_LIMIT = QWORD_W'(REG_BAR2_LIMIT >> 3);
  localparam logic [QWORD_W-1:0] QW_CPL_TIMEOUT = QWORD_W'(REG_CPL_TIMEOUT >> 3);
  localparam logic [QWORD_W-1:0] QW_COALESCE = QWORD_W'(REG_COALESCE >> 3);
  localparam logic [QWORD_W-1:0] QW_CNT = QWORD_W'(REG_CNT_UR >> 3);
  localparam logic [QWORD_W-1:0] QW_DB = QWORD_W'(REG_DB_STATUS >> 3);
  localparam logic [QWORD_W-1:0] QW_DB_MASK_SET = QWORD_W'(REG_DB_MASK_SET >> 3);
  localparam logic [QWORD_W-1:0] QW_MSG_STATUS = QWORD_W'(REG_MSG_STATUS >> 3);
  localparam logic [QWORD_W-1:0] QW_VEC_MAP = QWORD_W'(REG_VEC_MAP >> 3);
  localparam logic [QWORD_W-1:0] QW_SPAD = QWORD_W'(REG_SPAD >> 3);
  localparam logic [QWORD_W-1:0] QW_MSG_IN = QWORD_W'(REG_MSG_IN >> 3);
  localparam logic [QWORD_W-1:0] QW_SEG = QWORD_W'(REG_SEG_TABLE >> 3);
  localparam logic [QWORD_W-1:0] QW_RID = QWORD_W'(REG_RID_TABLE >> 3);
  localparam logic [QWORD_W-1:0] QW_PEER_DB = QWORD_W'(REG_PEER_DB_SET >> 3);
  localparam logic [QWORD_W-1:0] QW_PEER_SPAD = QWORD_W'(REG_PEER_SPAD >> 3);
  localparam logic [QWORD_W-1:0] QW_PEER_MSG = QWORD_W'(REG_PEER_MSG >> 3);

  // One or two dwords placed in their quadword
  typedef struct packed {
    logic [QWORD_W-1:0] qword;
    logic upper;
    logic two_dw;
    logic [63:0] data;
    logic [63:0] mask;
    logic [BCNT_W-1:0] byte_count;
    logic [6:0] lower_addr;
    logic [15:0] req_id;
    logic [9:0] tag;
    logic [2:0] tc;
    logic [2:0] attr;
  } access_t;

  function automatic logic [31:0] byte_mask(input logic [3:0] enables);
    return {{8{enables[3]}}, {8{enables[2]}}, {8{enables[1]}}, {8{enables[0]}}};
  endfunction

  // The helpers below take whole headers and accesses and read only some fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic access_t decode_access(input logic [HDR_W-1:0] hdr,
                                            input logic [REG_DATA_W-1:0] reg_data);
    access_t result;
    logic [BAR0_ADDR_W-1:0] offset;
    logic [3:0] first_be;
    logic [3:0] last_be;
    logic [1:0] first_byte;
    offset = BAR0_ADDR_W'(hdr_addr(hdr));
    first_be = hdr_first_be(hdr);
    last_be = hdr_last_be(hdr);
    first_byte = first_be[0] ? 2'd0 : first_be[1] ? 2'd1 : first_be[2] ? 2'd2 : first_be[3] ? 2'd3 : 2'd0;
    result.qword = offset[BAR0_ADDR_W-1:3];
    result.upper = offset[2];
    result.two_dw = (hdr_len_dw(hdr) == 11'd2);
    if (result.two_dw) begin
      result.data = reg_data;
      result.mask = {byte_mask(last_be), byte_mask(first_be)};
    end else if (offset[2]) begin
      result.data = {reg_data[31:0], 32'd0};
      result.mask = {byte_mask(first_be), 32'd0};
    end else begin
      result.data = {32'd0, reg_data[31:0]};
      result.mask = {32'd0, byte_mask(first_be)};
    end
    result.byte_count = read_byte_count(hdr_len_dw(hdr), first_be, last_be);
    result.lower_addr = {offset[6:2], first_byte};
    result.req_id = hdr_req_id(hdr);
    result.tag = hdr_req_tag(hdr);
    result.tc = hdr_tc(hdr);
    result.attr = {hdr_ido(hdr), hdr[13:12]};
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // Accesses of this cycle
  access_t local_access;
  access_t peer_access;
  logic local_wr;
  logic local_rd;
  logic peer_wr;
  logic peer_rd;

  // Write strobes per register group
  logic [31:0] lane_data[2];
  logic [31:0] lane_mask[2];
  logic [31:0] peer_data[2];
  logic [31:0] peer_mask[2];

  // Registers
  logic [4:0] ctrl_q;
  logic [31:12] bar2_xlat_lo_q;
  logic [31:0] bar2_xlat_hi_q;
  logic [31:0] bar2_limit_q;
  logic [5:0] bar2_log2_q;
  logic [5:0] bar4_log2_q;
  logic [23:0] cpl_timeout_q;
  logic [7:0] l1_hyst_q;
  logic [15:0] coalesce_q;
  logic [NUM_DOORBELLS-1:0] db_status_q;
  logic [NUM_DOORBELLS-1:0] db_mask_q;
  logic [NUM_DOORBELLS-1:0] db_mask_prev_q;
  logic [NUM_DOORBELLS-1:0] db_ring_q;
  logic [NUM_DOORBELLS-1:0] db_set;
  logic [NUM_DOORBELLS-1:0] db_clear;
  logic [NUM_DOORBELLS-1:0] db_event;
  logic [NUM_MSGS-1:0] msg_status_q;
  logic [NUM_MSGS-1:0] msg_set;
  logic msg_event_q;
  logic [NUM_DOORBELLS-1:0][MSIX_VEC_W-1:0] vec_map_q;
  logic [NUM_SPADS-1:0][31:0] spad_q;
  logic [NUM_MSGS-1:0][31:0] msg_in_q;
  logic peer_down_q;
  logic link_event_q;

  // Tables padded to their largest size, entries past the configured size read 0
  logic [MAX_SEGS-1:0][31:0] seg_lo_view;
  logic [MAX_SEGS-1:0][31:0] seg_hi_view;
  logic [MAX_RIDS-1:0][31:0] rid_view;
  logic [NUM_RIDS-1:0] rid_we;

  // Error block
  logic [NUM_COUNTERS-1:0] count_clear;
  logic [NUM_COUNTERS-1:0][31:0] count;
  logic err_overflow;
  logic err_request;
  logic msix_request;
  logic err_logged;

  // Responses
  logic [63:0] read_qword;
  logic [63:0] peer_read_qword;
  logic rsp_valid_q;
  logic [HDR_W-1:0] rsp_hdr_q;
  logic [REG_DATA_W-1:0] rsp_data_q;
  logic [DW_CNT_W-1:0] rsp_dw_count_q;
  logic [15:0] rsp_req_id_q;
  logic [9:0] rsp_tag_q;
  logic tbl_commit_q;
  logic rid_wr_q;

  typedef struct packed {
    logic [HDR_W-1:0] hdr;
    logic [REG_DATA_W-1:0] data;
    logic [DW_CNT_W-1:0] dw_count;
    logic [15:0] req_id;
    logic [9:0] tag;
  } int_cpl_t;

  int_cpl_t int_cpl_mem[INT_RD_SLOTS];
  logic int_write_ptr;
  logic int_read_ptr;
  logic [SLOT_CNT_W-1:0] int_fill;
  logic [SLOT_CNT_W-1:0] int_slots_used;
  logic int_cpl_pop;

  // Decode both access ports
  assign local_access = decode_access(local_in.hdr, local_in.meta.reg_data);
  assign peer_access = decode_access(int_in.hdr, int_in.meta.reg_data);
  assign local_wr = local_in.valid && (local_in.meta.route == ROUTE_LOCAL) &&
      (local_in.meta.cls == CLS_P);
  assign local_rd = local_in.valid && (local_in.meta.route == ROUTE_LOCAL) &&
      (local_in.meta.cls == CLS_NP);
  assign peer_wr = int_in.valid && (int_in.meta.cls == CLS_P);
  assign peer_rd = int_in.valid && (int_in.meta.cls == CLS_NP);

  assign lane_data[0] = local_access.data[31:0];
  assign lane_data[1] = local_access.data[63:32];
  assign lane_mask[0] = local_access.mask[31:0];
  assign lane_mask[1] = local_access.mask[63:32];
  assign peer_data[0] = peer_access.data[31:0];
  assign peer_data[1] = peer_access.data[63:32];
  assign peer_mask[0] = peer_access.mask[31:0];
  assign peer_mask[1] = peer_access.mask[63:32];

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic local_hit(input logic write, input access_t access,
                                     input logic [QWORD_W-1:0] qword);
    return write && (access.qword == qword);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Write control and window registers
  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl_q <= 5'h10;
      bar2_xlat_lo_q <= '0;
      bar2_xlat_hi_q <= '0;
      bar2_limit_q <= '0;
      bar2_log2_q <= 6'd20;
      bar4_log2_q <= 6'd20;
      cpl_timeout_q <= CPL_TIMEOUT_RESET;
      l1_hyst_q <= 8'd32;
      coalesce_q <= '0;
    end else begin
      if (local_hit(local_wr, local_access, QW_CTRL)) begin
        ctrl_q <= 5'(merge({27'd0, ctrl_q}, lane_data[0], lane_mask[0]));
      end
      if (local_hit(local_wr, local_access, QW_BAR2_XLAT)) begin
        bar2_xlat_lo_q <= 20'(merge({bar2_xlat_lo_q, 12'd0}, lane_data[0], lane_mask[0]) >> 12);
        bar2_xlat_hi_q <= merge(bar2_xlat_hi_q, lane_data[1], lane_mask[1]);
      end
      if (local_hit(local_wr, local_access, QW_BAR2_LIMIT)) begin
        bar2_limit_q <= merge(bar2_limit_q, lane_data[0], lane_mask[0]);
        bar2_log2_q  <= 6'(merge({26'd0, bar2_log2_q}, lane_data[1], lane_mask[1]));
        bar4_log2_q  <= 6'(merge({18'd0, bar4_log2_q, 8'd0}, lane_data[1], lane_mask[1]) >> 8);
      end
      if (local_hit(local_wr, local_access, QW_CPL_TIMEOUT)) begin
        cpl_timeout_q <= 24'(merge({8'd0, cpl_timeout_q}, lane_data[0], lane_mask[0]));
        l1_hyst_q <= 8'(merge({24'd0, l1_hyst_q}, lane_data[1], lane_mask[1]));
      end
      if (local_hit(local_wr, local_access, QW_COALESCE)) begin
        coalesce_q <= 16'(merge({16'd0, coalesce_q}, lane_data[0], lane_mask[0]));
      end
    end
  end

  // Clear counters on any enabled byte
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_count_clear
    localparam int unsigned LANE = index % 2;
    assign count_clear[index] = local_hit(
        local_wr, local_access, QW_CNT + QWORD_W'(index / 2)
    ) && (lane_mask[LANE] != '0);
  end

  // Set doorbells from the peer and clear them locally, the set wins
  assign db_set   = peer_wr && (peer_access.qword == QW_PEER_DB) ? peer_data[0] & peer_mask[0] : '0;
  assign db_clear = local_hit(local_wr, local_access, QW_DB) ? lane_data[0] & lane_mask[0] : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      db_status_q <= '0;
      db_mask_q <= '0;
      db_mask_prev_q <= '0;
      db_ring_q <= '0;
    end else begin
      db_status_q <= (db_status_q & ~db_clear) | db_set;
      db_ring_q <= db_set;
      db_mask_prev_q <= db_mask_q;
      if (local_hit(local_wr, local_access, QW_DB)) begin
        db_mask_q <= merge(db_mask_q, lane_data[1], lane_mask[1]);
      end else if (local_hit(local_wr, local_access, QW_DB_MASK_SET)) begin
        db_mask_q <= (db_mask_q | (lane_data[0] & lane_mask[0])) & ~(lane_data[1] & lane_mask[1]);
      end
    end
  end

  // Raise a doorbell vector on a ring while unmasked, or on unmasking a set bit
  assign db_event = (db_ring_q & ~db_mask_q) | (db_mask_prev_q & ~db_mask_q & db_status_q);

  // Write the vector map
  for (genvar index = 0; index < NUM_DOORBELLS; index++) begin : g_vec_map
    localparam int unsigned LANE = index % 2;
    always_ff @(posedge clk) begin
      if (rst) begin
        vec_map_q[index] <= MSIX_VEC_W'(index);
      end else if (local_hit(local_wr, local_access, QW_VEC_MAP + QWORD_W'(index / 2))) begin
        vec_map_q[index] <=
            MSIX_VEC_W'(merge({21'd0, vec_map_q[index]}, lane_data[LANE], lane_mask[LANE]));
      end
    end
  end

  // Apply a peer scratchpad write after a local one, so the peer wins on a shared byte
  for (genvar index = 0; index < NUM_SPADS; index++) begin : g_spad
    localparam int unsigned LANE = index % 2;
    logic [31:0] after_local;
    assign after_local = local_hit(
        local_wr, local_access, QW_SPAD + QWORD_W'(index / 2)
    ) ? merge(
        spad_q[index], lane_data[LANE], lane_mask[LANE]
    ) : spad_q[index];

    always_ff @(posedge clk) begin
      if (rst) begin
        spad_q[index] <= '0;
      end else if (peer_wr && (peer_access.qword == QW_PEER_SPAD + QWORD_W'(index / 2))) begin
        spad_q[index] <= merge(after_local, peer_data[LANE], peer_mask[LANE]);
      end else begin
        spad_q[index] <= after_local;
      end
    end
  end

  // Store inbound messages
  for (genvar index = 0; index < NUM_MSGS; index++) begin : g_msg
    localparam int unsigned LANE = index % 2;
    logic hit;
    assign hit = peer_wr && (peer_access.qword == QW_PEER_MSG + QWORD_W'(index / 2)) &&
        (peer_mask[LANE] != '0);
    assign msg_set[index] = hit;

    always_ff @(posedge clk) begin
      if (rst) begin
        msg_in_q[index] <= '0;
      end else if (hit) begin
        msg_in_q[index] <= merge(msg_in_q[index], peer_data[LANE], peer_mask[LANE]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      msg_status_q <= '0;
      msg_event_q  <= 1'b0;
    end else begin
      msg_event_q <= |msg_set;
      if (local_hit(local_wr, local_access, QW_MSG_STATUS)) begin
        msg_status_q <= (msg_status_q & ~NUM_MSGS'(lane_data[0] & lane_mask[0])) | msg_set;
      end else begin
        msg_status_q <= msg_status_q | msg_set;
      end
    end
  end

  // Detect peer link changes
  always_ff @(posedge clk) begin
    if (rst) begin
      peer_down_q  <= 1'b1;
      link_event_q <= 1'b0;
    end else begin
      peer_down_q  <= peer_down;
      link_event_q <= (peer_down != peer_down_q);
    end
  end

  // Segment table
  for (genvar index = 0; index < MAX_SEGS; index++) begin : g_seg
    if (index < NUM_SEGS) begin : g_entry
      logic enable_q;
      logic [31:12] base_lo_q;
      logic [31:0] base_hi_q;

      always_ff @(posedge clk) begin
        if (rst) begin
          enable_q  <= 1'b0;
          base_lo_q <= '0;
          base_hi_q <= '0;
        end else if (local_hit(local_wr, local_access, QW_SEG + QWORD_W'(index))) begin
          enable_q  <= lane_mask[0][0] ? lane_data[0][0] : enable_q;
          base_lo_q <= 20'(merge({base_lo_q, 12'd0}, lane_data[0], lane_mask[0]) >> 12);
          base_hi_q <= merge(base_hi_q, lane_data[1], lane_mask[1]);
        end
      end

      assign seg_lo_view[index] = {base_lo_q, 11'd0, enable_q};
      assign seg_hi_view[index] = base_hi_q;
      assign regs_cfg.seg_en[index] = enable_q;
      assign regs_cfg.seg_base[index] = {base_hi_q, base_lo_q};
    end else begin : g_absent
      assign seg_lo_view[index] = '0;
      assign seg_hi_view[index] = '0;
    end
  end

  // Requester-ID table
  for (genvar index = 0; index < MAX_RIDS; index++) begin : g_rid
    if (index < NUM_RIDS) begin : g_entry
      localparam int unsigned LANE = index % 2;
      logic valid_q;
      logic [15:0] value_q;
      // Bits 30:16 of an entry are reserved
      /* verilator lint_off UNUSEDSIGNAL */
      logic [31:0] written;
      /* verilator lint_on UNUSEDSIGNAL */

      assign rid_we[index] = local_hit(
          local_wr, local_access, QW_RID + QWORD_W'(index / 2)
      ) && (lane_mask[LANE] != '0);
      assign written = merge({valid_q, 15'd0, value_q}, lane_data[LANE], lane_mask[LANE]);

      always_ff @(posedge clk) begin
        if (rst) begin
          valid_q <= 1'b0;
          value_q <= '0;
        end else if (rid_we[index]) begin
          valid_q <= written[31];
          value_q <= written[15:0];
        end
      end

      assign rid_view[index] = {valid_q, 15'd0, value_q};
      assign regs_cfg.rid_valid[index] = valid_q;
      assign regs_cfg.rid_value[index] = value_q;
    end else begin : g_absent
      assign rid_view[index] = '0;
    end
  end

  // Error counters and report queue
  bn_regs_err u_err (
      .clk(clk),
      .rst(rst),
      .local_valid(local_in.valid && local_in.meta.err_valid),
      .local_kind(local_in.meta.err_kind),
      .local_hdr(local_in.hdr),
      .npt_err(npt_err),
      .egress_drop(egress_drop),
      .egress_lost(egress_lost),
      .count_clear(count_clear),
      .overflow_clear(local_hit(
          local_wr, local_access, QW_COALESCE
      ) && lane_data[1][0] && lane_mask[1][0]),
      .count(count),
      .overflow(err_overflow),
      .logged(err_logged),
      .err_valid(err_request),
      .err_type(err_type),
      .err_hdr(err_hdr),
      .err_ready(err_ready)
  );

  // MSI-X requests
  bn_regs_irq u_irq (
      .clk         (clk),
      .rst         (rst),
      .db_event    (db_event),
      .db_mask     (db_mask_q),
      .msg_event   (msg_event_q),
      .link_event  (link_event_q),
      .err_event   (err_logged),
      .vec_map     (vec_map_q),
      .coalesce    (coalesce_q),
      .msix_valid  (msix_request),
      .msix_vector (msix_vector),
      .msix_ready  (msix_ready),
      .msix_pending(msix_pending)
  );

  // Select the local read quadword
  always_comb begin
    logic [5:0] table_index;
    logic [5:0] rid_index;
    table_index = local_access.qword[5:0];
    rid_index   = {local_access.qword[4:0], 1'b0};
    read_qword  = '0;
    case (local_access.qword)
      QW_ID: read_qword = {8'd0, 8'(NUM_TAGS - 1), 8'(NUM_RIDS), 8'(NUM_SEGS), BLOCK_ID};
      QW_CTRL: read_qword = {29'd0, peer_down, link, 27'd0, ctrl_q};
      QW_BAR2_XLAT: read_qword = {bar2_xlat_hi_q, bar2_xlat_lo_q, 12'd0};
      QW_BAR2_LIMIT: read_qword = {18'd0, bar4_log2_q, 2'd0, bar2_log2_q, bar2_limit_q};
      QW_CPL_TIMEOUT: read_qword = {24'd0, l1_hyst_q, 8'd0, cpl_timeout_q};
      QW_COALESCE: read_qword = {31'd0, err_overflow, 16'd0, coalesce_q};
      QW_CNT: read_qword = {count[1], count[0]};
      QW_CNT + QWORD_W'(1): read_qword = {count[3], count[2]};
      QW_CNT + QWORD_W'(2): read_qword = {count[5], count[4]};
      QW_DB: read_qword = {db_mask_q, db_status_q};
      QW_DB_MASK_SET: read_qword = {db_mask_q, db_mask_q};
      QW_MSG_STATUS: read_qword = {32'd0, 28'd0, msg_status_q};
      default: begin
        if ((local_access.qword & ~QWORD_W'(15)) == QW_VEC_MAP) begin
          read_qword = {
            21'd0,
            vec_map_q[{local_access.qword[3:0], 1'b1}],
            21'd0,
            vec_map_q[{local_access.qword[3:0], 1'b0}]
          };
        end else if ((local_access.qword & ~QWORD_W'(3)) == QW_SPAD) begin
          read_qword = {
            spad_q[{local_access.qword[1:0], 1'b1}], spad_q[{local_access.qword[1:0], 1'b0}]
          };
        end else if ((local_access.qword & ~QWORD_W'(1)) == QW_MSG_IN) begin
          read_qword = {
            msg_in_q[{local_access.qword[0], 1'b1}], msg_in_q[{local_access.qword[0], 1'b0}]
          };
        end else if ((local_access.qword & ~QWORD_W'(63)) == QW_SEG) begin
          read_qword = {seg_hi_view[table_index], seg_lo_view[table_index]};
        end else if ((local_access.qword & ~QWORD_W'(31)) == QW_RID) begin
          read_qword = {rid_view[rid_index|6'd1], rid_view[rid_index]};
        end
      end
    endcase
  end

  // Peer reads see only the scratchpads
  always_comb begin
    peer_read_qword = '0;
    if ((peer_access.qword & ~QWORD_W'(3)) == QW_PEER_SPAD) begin
      peer_read_qword = {
        spad_q[{peer_access.qword[1:0], 1'b1}], spad_q[{peer_access.qword[1:0], 1'b0}]
      };
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [REG_DATA_W-1:0] read_payload(input access_t access,
                                                         input logic [63:0] qword_value);
    if (access.two_dw) begin
      return qword_value;
    end
    return {32'd0, access.upper ? qword_value[63:32] : qword_value[31:0]};
  endfunction

  function automatic logic [HDR_W-1:0] read_completion(input access_t access,
                                                       input logic [15:0] completer_id);
    return cpl_make(
        1'b1,
        CPL_SC,
        completer_id,
        12'(access.byte_count),
        access.req_id,
        access.tag,
        access.lower_addr,
        access.two_dw ? 10'd2 : 10'd1,
        access.tc,
        access.attr
    );
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold the local read response. bn_tx takes every one, because each read holds a generated-completion slot.
  always_ff @(posedge clk) begin
    if (rst) begin
      rsp_valid_q <= 1'b0;
    end else if (local_rd) begin
      rsp_valid_q <= 1'b1;
    end else if (rsp_out.ready) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (local_rd) begin
      rsp_hdr_q <= read_completion(local_access, cfg.func_id);
      rsp_data_q <= read_payload(local_access, read_qword);
      rsp_dw_count_q <= local_access.two_dw ? DW_CNT_W'(2) : DW_CNT_W'(1);
      rsp_req_id_q <= local_access.req_id;
      rsp_tag_q <= local_access.tag;
    end
  end

  assign rsp_out.valid = rsp_valid_q && !rst;
  assign rsp_out.hdr = rsp_hdr_q;
  assign rsp_out.data = DATA_W'(rsp_data_q);
  assign rsp_out.sop = 1'b1;
  assign rsp_out.eop = 1'b1;
  assign rsp_out.dw_count = rsp_dw_count_q;
  assign rsp_out.meta = '{
          cls: CLS_CPL,
          route: ROUTE_LOCAL,
          bar: BAR_0,
          err_valid: 1'b0,
          err_kind: ERR_UR,
          rid_hit: 1'b0,
          rid_idx: '0,
          orig_req_id: rsp_req_id_q,
          orig_tag: rsp_tag_q,
          bridge_tag: '0,
          no_resv: 1'b0,
          reg_data: rsp_data_q
      };

  // Queue peer read answers in the response slots
  assign int_cpl_pop = int_cpl_out.valid && int_cpl_out.ready;

  always_ff @(posedge clk) begin
    if (peer_rd) begin
      int_cpl_mem[int_write_ptr] <= '{
          hdr: read_completion(peer_access, cfg.func_id),
          data: read_payload(peer_access, peer_read_qword),
          dw_count: peer_access.two_dw ? DW_CNT_W'(2) : DW_CNT_W'(1),
          req_id: peer_access.req_id,
          tag: peer_access.tag
      };
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      int_write_ptr <= 1'b0;
      int_read_ptr <= 1'b0;
      int_fill <= '0;
      int_slots_used <= '0;
    end else begin
      int_write_ptr <= int_write_ptr ^ peer_rd;
      int_read_ptr <= int_read_ptr ^ int_cpl_pop;
      int_fill <= int_fill + SLOT_CNT_W'(peer_rd) - SLOT_CNT_W'(int_cpl_pop);
      int_slots_used <= int_slots_used + SLOT_CNT_W'(int_rd_slot.take) - SLOT_CNT_W'(int_cpl_pop);
    end
  end

  assign int_rd_slot.avail = !rst && (int_slots_used != SLOT_CNT_W'(INT_RD_SLOTS));

  assign int_cpl_out.valid = (int_fill != '0) && !rst;
  assign int_cpl_out.hdr = int_cpl_mem[int_read_ptr].hdr;
  assign int_cpl_out.data = DATA_W'(int_cpl_mem[int_read_ptr].data);
  assign int_cpl_out.sop = 1'b1;
  assign int_cpl_out.eop = 1'b1;
  assign int_cpl_out.dw_count = int_cpl_mem[int_read_ptr].dw_count;
  assign int_cpl_out.meta = '{
          cls: CLS_CPL,
          route: ROUTE_FWD,
          bar: BAR_0,
          err_valid: 1'b0,
          err_kind: ERR_UR,
          rid_hit: 1'b0,
          rid_idx: '0,
          orig_req_id: int_cpl_mem[int_read_ptr].req_id,
          orig_tag: int_cpl_mem[int_read_ptr].tag,
          bridge_tag: '0,
          no_resv: 1'b0,
          reg_data: int_cpl_mem[int_read_ptr].data
      };

  // Pulse the commit of writes that admission and translation read
  always_ff @(posedge clk) begin
    if (rst) begin
      tbl_commit_q <= 1'b0;
      rid_wr_q <= 1'b0;
    end else begin
      tbl_commit_q <= local_wr && (
          ((local_access.qword == QW_CTRL) && (local_access.two_dw || !local_access.upper)) ||
          (local_access.qword == QW_BAR2_XLAT) || (local_access.qword == QW_BAR2_LIMIT) ||
          (local_access.qword[QWORD_W-1:QWORD_W-3] == 3'b001));
      rid_wr_q <= |rid_we;
    end
  end

  // Export controls to the datapath
  assign regs_cfg.fwd_en = ctrl_q[CTRL_FWD_EN];
  assign regs_cfg.bar2_en = ctrl_q[CTRL_BAR2_EN];
  assign regs_cfg.bar4_en = ctrl_q[CTRL_BAR4_EN];
  assign regs_cfg.poison_drop = ctrl_q[CTRL_POISON_DROP];
  assign regs_cfg.rid_check_en = ctrl_q[CTRL_RID_CHECK_EN];
  assign regs_cfg.bar2_xlat = {bar2_xlat_hi_q, bar2_xlat_lo_q};
  assign regs_cfg.bar2_limit = bar2_limit_q;
  assign regs_cfg.bar2_size_log2 = bar2_log2_q;
  assign regs_cfg.bar4_size_log2 = bar4_log2_q;
  assign regs_cfg.cpl_timeout_prescale = cpl_timeout_q;
  assign regs_cfg.l1_hyst = l1_hyst_q;
  assign regs_cfg.tbl_wr_commit = tbl_commit_q;
  assign regs_cfg.rid_tbl_wr = rid_wr_q;

  // Sideband requests stay low in reset
  assign msix_valid = msix_request && !rst;
  assign err_valid = err_request && !rst;

  // Request the egress clock while a response is held
  assign egr_req = rsp_valid_q || int_cpl_out.valid;

endmodule

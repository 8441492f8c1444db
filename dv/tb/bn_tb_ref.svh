// Transaction-level reference model of the bridge

// Values a register may hold while writes to it are in flight
class bn_value_hist;
  logic [31:0] values[$];
  int unsigned settled;
  bit loose;

  function new(logic [31:0] initial_value = 0);
    values.push_back(initial_value);
    settled = 0;
    loose = 1'b0;
  endfunction

  function void push(logic [31:0] value);
    values.push_back(value);
  endfunction

  // Forget every value but the last, once no write is in flight
  function void settle();
    settled = values.size() - 1;
    loose = 1'b0;
  endfunction

  function int unsigned last();
    return values.size() - 1;
  endfunction

  // Writes may have been lost, so any value since the last settled one is accepted
  function bit holds(logic [31:0] value, int unsigned floor);
    if (loose && floor > settled) floor = settled;
    for (int unsigned i = floor; i < values.size(); i++) if (values[i] == value) return 1'b1;
    return 1'b0;
  endfunction
endclass

// Outcome predicted for one TLP entering a side
class bn_pred;
  bn_route_e route;
  bit err_valid;
  bit err_kind_known;
  bn_err_e err_kind;
  bn_tlp out;
  bit tag_masked;
  logic [HDR_W-1:0] hdr_mask;
  int unsigned p_snapshot;
  int unsigned ido_snapshot;
  bit no_wait;
  bit ido;
  int ingress;
  realtime t_out;
  real latency;
  bn_tlp request;
  logic [HDR_W-1:0] err_mask;
  logic [HDR_W-1:0] err_strict_mask;
  bit data_any;
  bn_value_hist hist;
  int unsigned hist_floor;
  bit optional;
  bit lost;
  bit met;
  bit orphan;
  int unsigned taken_index;

  function new();
    route = ROUTE_DROP;
    err_valid = 1'b0;
    err_kind_known = 1'b1;
    err_kind = ERR_UR;
    out = null;
    tag_masked = 1'b0;
    hdr_mask = '1;
    p_snapshot = 0;
    ido_snapshot = 0;
    no_wait = 1'b0;
    ido = 1'b0;
    ingress = 0;
    request = null;
    err_mask = '1;
    err_strict_mask = '0;
    data_any = 1'b0;
    hist = null;
    hist_floor = 0;
    optional = 1'b0;
    lost = 1'b0;
    met = 1'b0;
    orphan = 1'b0;
    taken_index = 0;
  endfunction
endclass

// Register shadow of one side
class bn_ref_side;
  bn_ctrl_cfg_t cfg;
  bn_link_e link;
  bit in_reset;
  bit peer_held;
  bit quarantine;

  // Release of this side's internal reset, which starts the quarantine of its tags
  realtime release_time;
  real period_ns;

  logic [31:0] ctrl;
  logic [63:0] bar2_xlat;
  logic [31:0] bar2_limit;
  logic [31:0] bar_size;
  logic [31:0] cpl_timeout;
  logic [31:0] l1_hyst;
  logic [31:0] coalesce;
  logic [31:0] db_status;
  logic [31:0] db_mask;
  logic [31:0] vec_map[NUM_DOORBELLS];
  logic [31:0] spad[NUM_SPADS];
  logic [31:0] msg_in[NUM_MSGS];
  logic [31:0] msg_status;
  logic [31:0] seg_lo[MAX_SEGS];
  logic [31:0] seg_hi[MAX_SEGS];
  logic [31:0] rid[MAX_RIDS];
  logic [23:0] cpl_timeout_reset;

  function new(logic [23:0] timeout_reset);
    cpl_timeout_reset = timeout_reset;
    reset();
    cfg  = '0;
    link = LINK_L0;
    release_time = 0;
    period_ns = 2.222;
  endfunction

  function void reset();
    ctrl = 32'h10;
    bar2_xlat = '0;
    bar2_limit = '0;
    bar_size = 32'h1414;
    cpl_timeout = 32'(cpl_timeout_reset);
    l1_hyst = 32;
    coalesce = 0;
    db_status = 0;
    db_mask = 0;
    msg_status = 0;
    for (int i = 0; i < NUM_DOORBELLS; i++) vec_map[i] = i;
    for (int i = 0; i < NUM_SPADS; i++) spad[i] = 0;
    for (int i = 0; i < NUM_MSGS; i++) msg_in[i] = 0;
    for (int i = 0; i < MAX_SEGS; i++) begin
      seg_lo[i] = 0;
      seg_hi[i] = 0;
    end
    for (int i = 0; i < MAX_RIDS; i++) rid[i] = 0;
    in_reset   = 1'b0;
    peer_held  = 1'b0;
    quarantine = 1'b0;
  endfunction
endclass

typedef enum int {
  QUARANTINE_OFF,
  QUARANTINE_ON,
  QUARANTINE_EITHER
} bn_quarantine_e;

class bn_ref_model;
  // Ticks of the post-reset quarantine, and the cycles either side of its end in which both
  // outcomes are allowed: the tick and tag pipeline of the side that owns the tags, its
  // synchronizer into the requester's domain, and the requester's classification stages
  localparam int unsigned QUARANTINE_TICKS = 8;
  localparam int unsigned QUARANTINE_MARGIN = 16;

  int unsigned num_segs;
  int unsigned num_rids;
  int unsigned num_tags;
  bn_ref_side side[2];

  // Forwarded P counts per ingress side, for ordering snapshots
  int unsigned p_count[2];
  int unsigned p_last_of_rid[2][int unsigned];

  // Reads in flight: bridge tag at the egress side to the original request
  bn_tlp read_by_tag[2][int unsigned];

  // Bridge tags at the egress side whose requester went away
  bit orphaned[2][int unsigned];

  function new(int unsigned segs, int unsigned rids, int unsigned tags,
               logic [23:0] timeout_reset = CPL_TIMEOUT_RESET_DEFAULT);
    num_segs = segs;
    num_rids = rids;
    num_tags = tags;
    side[0] = new(timeout_reset);
    side[1] = new(timeout_reset);
    p_count[0] = 0;
    p_count[1] = 0;
  endfunction

  // Orphan every read of x's hosts outstanding on y's link at a down of x. Side y acts on
  // every down of x, also one that starts and ends while y's clock is stopped, once that
  // clock runs again.
  function void peer_down(int x);
    int y;
    y = 1 - x;
    foreach (read_by_tag[y][tag]) orphaned[y][tag] = 1'b1;
    read_by_tag[y].delete();
  endfunction

  // Quarantine of the tags of direction xy, which refuses BAR2 and BAR4 reads from x. It
  // lasts QUARANTINE_TICKS ticks of CPL_TIMEOUT_RESET cycles of y's clock from the release
  // of y's internal reset.
  function realtime quarantine_end(int x);
    int y;
    y = 1 - x;
    return side[y].release_time
        + real'(QUARANTINE_TICKS) * real'(side[y].cpl_timeout_reset) * side[y].period_ns;
  endfunction

  function bn_quarantine_e quarantine_state(int x);
    realtime margin;
    realtime finish;
    margin = real'(QUARANTINE_MARGIN) * (side[0].period_ns + side[1].period_ns);
    finish = quarantine_end(x);
    if ($realtime < finish - margin) return QUARANTINE_ON;
    if ($realtime > finish + margin) return QUARANTINE_OFF;
    return QUARANTINE_EITHER;
  endfunction

  // Take the quarantine of both directions at the present time, either way when undecided
  function void update_quarantine(bit either_on = 1'b1);
    for (int x = 0; x < 2; x++) begin
      case (quarantine_state(x))
        QUARANTINE_ON: side[x].quarantine = 1'b1;
        QUARANTINE_OFF: side[x].quarantine = 1'b0;
        default: side[x].quarantine = either_on;
      endcase
    end
  endfunction

  static function int unsigned payload_limit(logic [2:0] code);
    return (code > 3'd2) ? 512 : (128 << code);
  endfunction

  static function int unsigned read_limit(logic [2:0] code);
    return 128 << ((code > 3'd5) ? 5 : code);
  endfunction

  static function int unsigned slot(logic [12:0] offset, logic [12:0] base, int unsigned shift);
    return int'(13'(offset - base)) >> shift;
  endfunction

  static function logic [31:0] payload_dword(bn_tlp tlp, int unsigned index);
    return {
      tlp.payload[4*index+3], tlp.payload[4*index+2], tlp.payload[4*index+1], tlp.payload[4*index]
    };
  endfunction

  // Requester-ID table lookup, lowest index wins
  function bit rid_lookup(int x, logic [15:0] req_id, output int unsigned index);
    for (int unsigned r = 0; r < num_rids; r++) begin
      if (side[x].rid[r][31] && side[x].rid[r][15:0] == req_id) begin
        index = r;
        return 1'b1;
      end
    end
    index = 0;
    return 1'b0;
  endfunction

  function int unsigned seg_log2(int x);
    return int'(side[x].bar_size[13:8]) - $clog2(num_segs);
  endfunction

  // Window check and translation of a BAR2 or BAR4 request
  function bit window(int x, bn_tlp tlp, output logic [63:0] translated);
    logic [63:0] offset;
    logic [63:0] span;
    int unsigned seg;
    int unsigned seg_bits;
    span = 64'(tlp.len_dw() * 4);
    translated = '0;
    if (tlp.bar == BAR_2) begin
      offset = tlp.addr() & ((64'd1 << side[x].bar_size[5:0]) - 1);
      if (!side[x].ctrl[CTRL_BAR2_EN]) return 1'b0;
      if (offset + span > 64'(side[x].bar2_limit)) return 1'b0;
      translated = {side[x].bar2_xlat[63:12], 12'h0} + offset;
      return 1'b1;
    end
    offset = tlp.addr() & ((64'd1 << side[x].bar_size[13:8]) - 1);
    seg_bits = seg_log2(x);
    seg = int'(offset >> seg_bits);
    offset = offset & ((64'd1 << seg_bits) - 1);
    if (!side[x].ctrl[CTRL_BAR4_EN]) return 1'b0;
    if (!side[x].seg_lo[seg][0]) return 1'b0;
    if (offset + span > (64'd1 << seg_bits)) return 1'b0;
    translated = {side[x].seg_hi[seg], side[x].seg_lo[seg][31:12], 12'h0} + offset;
    return 1'b1;
  endfunction

  function bit malformed(bn_tlp tlp);
    if (hdr_fmt(tlp.hdr) == FMT_PREFIX) return 1'b1;
    if (hdr_type(tlp.hdr) != TYPE_MEM) return 1'b0;
    return mem_malformed(tlp.hdr, tlp.payload_dw());
  endfunction

  // Length, 4 KB and byte enable rules of a memory request
  static function bit mem_malformed(logic [HDR_W-1:0] hdr, int unsigned payload_dw);
    int unsigned length;
    length = int'(hdr_len_dw(hdr));
    if (hdr_has_data(hdr) && payload_dw != length) return 1'b1;
    if (int'(hdr_addr(hdr) & 64'hfff) + length * 4 > 4096) return 1'b1;
    if (length == 1 && hdr_last_be(hdr) != 0) return 1'b1;
    if (length > 1 && (hdr_first_be(hdr) == 0 || hdr_last_be(hdr) == 0)) return 1'b1;
    return 1'b0;
  endfunction

  function bit bar0_aligned(bn_tlp tlp);
    if (tlp.len_dw() == 1) return 1'b1;
    return tlp.len_dw() == 2 && tlp.addr() [2] == 1'b0;
  endfunction

  // Byte Count of a completion made for a request, from the PCIe completion rules. IO and
  // configuration completions carry 4 and AtomicOp completions the operand size, which is
  // half the payload of a CAS.
  static function logic [11:0] cpl_byte_count_for(bn_tlp request);
    case (hdr_type(request.hdr))
      TYPE_IO, TYPE_CFG0, TYPE_CFG1: return 12'd4;
      TYPE_FETCH_ADD, TYPE_SWAP: return 12'(request.len_dw() * 4);
      TYPE_CAS: return 12'(request.len_dw() * 2);
      default:
      return 12'(read_byte_count(
          hdr_len_dw(request.hdr), hdr_first_be(request.hdr), hdr_last_be(request.hdr)
      ));
    endcase
  endfunction

  // Completion for a request that ends at its own side
  function bn_tlp completion_for(int x, bn_tlp request, logic [2:0] status, logic [31:0] data[$]);
    bn_tlp cpl;
    logic [6:0] lower_addr;
    logic [3:0] first_be;

    // Memory reads, locked or not, give their address and register reads their first enabled
    // byte. Other requests give 0.
    lower_addr = request.addr() [6:0];
    first_be = hdr_first_be(request.hdr);
    if (!request.is_mem_read() && hdr_type(request.hdr) != TYPE_MEM_LK) lower_addr = 7'd0;
    else if (status == CPL_SC && first_be != 0)
      lower_addr[1:0] = first_be[0] ? 2'd0 : first_be[1] ? 2'd1 : first_be[2] ? 2'd2 : 2'd3;
    cpl = new();
    cpl.hdr = cpl_make(
        data.size() != 0,
        status,
        side[x].cfg.func_id,
        cpl_byte_count_for(
            request
        ),
        hdr_req_id(
            request.hdr
        ),
        hdr_req_tag(
            request.hdr
        ),
        lower_addr,
        10'(data.size()),
        hdr_tc(
            request.hdr
        ),
        {
          hdr_ido(request.hdr), request.hdr[13:12]
        }
    );

    // Answer a locked read with CplLk
    if (hdr_type(request.hdr) == TYPE_MEM_LK) cpl.hdr[28:24] = TYPE_CPL_LK;
    foreach (data[i]) begin
      for (int b = 0; b < 4; b++) cpl.payload.push_back(data[i][8*b+:8]);
    end
    return cpl;
  endfunction

  // Register read value and the bits that are checked
  function logic [31:0] reg_value(int x, logic [12:0] offset, output logic [31:0] mask);
    int unsigned index;
    mask = 32'hffff_ffff;
    if (offset == REG_ID) return 32'h424E0100;
    if (offset == REG_CAP) return {8'h0, 8'(num_tags - 1), 8'(num_rids), 8'(num_segs)};
    if (offset == REG_CTRL) return side[x].ctrl;
    if (offset == REG_STATUS) begin
      mask = 32'h7;
      return {29'h0, side[1-x].link == LINK_DOWN || side[1-x].in_reset, side[x].link};
    end
    if (offset == REG_BAR2_XLAT_LO) return {side[x].bar2_xlat[31:12], 12'h0};
    if (offset == REG_BAR2_XLAT_HI) return side[x].bar2_xlat[63:32];
    if (offset == REG_BAR2_LIMIT) return side[x].bar2_limit;
    if (offset == REG_BAR_SIZE) return side[x].bar_size;
    if (offset == REG_CPL_TIMEOUT) return side[x].cpl_timeout;
    if (offset == REG_L1_HYST) return side[x].l1_hyst;
    if (offset == REG_COALESCE) return side[x].coalesce;
    if (offset == REG_DB_STATUS) return side[x].db_status;
    if (offset == REG_DB_MASK || offset == REG_DB_MASK_SET || offset == REG_DB_MASK_CLR)
      return side[x].db_mask;
    if (offset == REG_MSG_STATUS) return side[x].msg_status;
    if (offset >= REG_VEC_MAP && offset < REG_VEC_MAP + 13'h80)
      return side[x].vec_map[slot(offset, REG_VEC_MAP, 2)];
    if (offset >= REG_SPAD && offset < REG_SPAD + 13'h20)
      return side[x].spad[slot(offset, REG_SPAD, 2)];
    if (offset >= REG_MSG_IN && offset < REG_MSG_IN + 13'h10)
      return side[x].msg_in[slot(offset, REG_MSG_IN, 2)];
    if (offset >= REG_SEG_TABLE && offset < REG_SEG_TABLE + 13'h200) begin
      index = slot(offset, REG_SEG_TABLE, 3);
      if (index >= num_segs) return 0;
      return offset[2] ? side[x].seg_hi[index] : side[x].seg_lo[index];
    end
    if (offset >= REG_RID_TABLE && offset < REG_RID_TABLE + 13'h100) begin
      index = slot(offset, REG_RID_TABLE, 2);
      if (index >= num_rids) return 0;
      return side[x].rid[index];
    end
    // Counters and error status are not modeled
    if (offset >= REG_ERR_STATUS && offset < REG_DB_STATUS) mask = 0;
    return 0;
  endfunction

  // Local register write
  function void reg_write(int x, logic [12:0] offset, logic [31:0] data);
    int unsigned index;
    case (offset)
      REG_CTRL: side[x].ctrl = data & 32'h1f;
      REG_BAR2_XLAT_LO: side[x].bar2_xlat[31:0] = {data[31:12], 12'h0};
      REG_BAR2_XLAT_HI: side[x].bar2_xlat[63:32] = data;
      REG_BAR2_LIMIT: side[x].bar2_limit = data;
      REG_BAR_SIZE: side[x].bar_size = data & 32'h3f3f;
      REG_CPL_TIMEOUT: side[x].cpl_timeout = data & 32'hff_ffff;
      REG_L1_HYST: side[x].l1_hyst = data & 32'hff;
      REG_COALESCE: side[x].coalesce = data & 32'hffff;
      REG_DB_STATUS: side[x].db_status &= ~data;
      REG_DB_MASK: side[x].db_mask = data;
      REG_DB_MASK_SET: side[x].db_mask |= data;
      REG_DB_MASK_CLR: side[x].db_mask &= ~data;
      REG_MSG_STATUS: side[x].msg_status &= ~data;
      default: begin
        if (offset >= REG_VEC_MAP && offset < REG_VEC_MAP + 13'h80) begin
          side[x].vec_map[slot(offset, REG_VEC_MAP, 2)] = data & 32'h7ff;
        end else if (offset >= REG_SPAD && offset < REG_SPAD + 13'h20) begin
          side[x].spad[slot(offset, REG_SPAD, 2)] = data;
        end else if (offset >= REG_SEG_TABLE && offset < REG_SEG_TABLE + 13'h200) begin
          index = slot(offset, REG_SEG_TABLE, 3);
          if (index < num_segs) begin
            if (offset[2]) side[x].seg_hi[index] = data;
            else side[x].seg_lo[index] = data & 32'hffff_f001;
          end
        end else if (offset >= REG_RID_TABLE && offset < REG_RID_TABLE + 13'h100) begin
          index = slot(offset, REG_RID_TABLE, 2);
          if (index < num_rids) side[x].rid[index] = data & 32'h8000_ffff;
        end
      end
    endcase
  endfunction

  // Internal operation delivered to the peer's registers
  function void peer_write(int y, logic [12:0] offset, logic [31:0] data);
    if (offset == REG_PEER_DB_SET) begin
      side[y].db_status |= data;
    end else if (offset >= REG_PEER_SPAD && offset < REG_PEER_SPAD + 13'h20) begin
      side[y].spad[slot(offset, REG_PEER_SPAD, 2)] = data;
    end else if (offset >= REG_PEER_MSG && offset < REG_PEER_MSG + 13'h10) begin
      side[y].msg_in[slot(offset, REG_PEER_MSG, 2)] = data;
      side[y].msg_status |= 32'd1 << slot(offset, REG_PEER_MSG, 2);
    end
  endfunction

  function logic [31:0] peer_read(int y, logic [12:0] offset);
    if (offset >= REG_PEER_SPAD && offset < REG_PEER_SPAD + 13'h20)
      return side[y].spad[slot(offset, REG_PEER_SPAD, 2)];
    return 0;
  endfunction

  // Classify, translate and route one request entering side x
  function bn_pred predict(int x, bn_tlp tlp);
    bn_pred pred;
    int y;
    int unsigned rid_index;
    bit rid_hit;
    logic [63:0] translated;
    logic [12:0] offset;
    logic [31:0] data[$];
    logic [31:0] mask;
    bit is_write;
    bit to_peer;
    y = 1 - x;
    pred = new();
    pred.ingress = x;
    pred.request = tlp;
    pred.ido = hdr_ido(tlp.hdr);
    is_write = tlp.cls() == CLS_P;
    offset = 13'(tlp.addr() & 64'h1fff);
    rid_hit = rid_lookup(x, hdr_req_id(tlp.hdr), rid_index);

    // Malformed
    if (malformed(tlp)) begin
      pred.route = ROUTE_DROP;
      pred.err_valid = 1'b1;
      pred.err_kind = ERR_MALFORMED;
      return pred;
    end

    // Unsupported
    pred.err_kind = ERR_UR;
    pred.route = is_write ? ROUTE_DROP : ROUTE_GEN_UR;
    if (!(tlp.is_mem_write() || tlp.is_mem_read())) pred.err_valid = 1'b1;
    else if (!(tlp.bar inside {BAR_0, BAR_2, BAR_4})) pred.err_valid = 1'b1;
    else if (tlp.bar == BAR_0) begin
      if (!bar0_aligned(tlp)) pred.err_valid = 1'b1;
    end else begin
      if (!side[x].ctrl[CTRL_FWD_EN]) pred.err_valid = 1'b1;
      else if (!window(x, tlp, translated)) pred.err_valid = 1'b1;
      else if (side[x].ctrl[CTRL_RID_CHECK_EN] && !rid_hit) pred.err_valid = 1'b1;
      else if (is_write && tlp.len_dw() * 4 > payload_limit(side[y].cfg.max_payload))
        pred.err_valid = 1'b1;
      else if (!is_write && tlp.len_dw() * 4 > read_limit(side[y].cfg.max_read_req))
        pred.err_valid = 1'b1;
    end
    if (pred.err_valid) begin
      if (!is_write) pred.out = completion_for(x, tlp, CPL_UR, data);
      return pred;
    end

    // Peer unavailable
    to_peer = tlp.bar != BAR_0 || offset >= REG_PEER_BASE;
    if (to_peer && (side[y].link == LINK_DOWN || side[y].in_reset || side[x].peer_held
        || (!is_write && tlp.bar != BAR_0 && side[x].quarantine))) begin
      pred.err_valid = 1'b1;
      if (is_write) begin
        pred.route = ROUTE_DROP;
        pred.err_kind = ERR_PEER_DROP;
      end else begin
        pred.route = ROUTE_GEN_UR;
        pred.err_kind = ERR_UR;
        pred.out = completion_for(x, tlp, CPL_UR, data);
      end
      return pred;
    end

    // Poisoned writes
    if (is_write && hdr_ep(tlp.hdr)) begin
      pred.err_valid = 1'b1;
      pred.err_kind  = ERR_POISONED;
      if (tlp.bar == BAR_0 || side[x].ctrl[CTRL_POISON_DROP]) begin
        pred.route = ROUTE_DROP;
        return pred;
      end
    end

    // Registers
    if (tlp.bar == BAR_0) begin
      pred.route = to_peer ? ROUTE_INT : ROUTE_LOCAL;
      for (int unsigned i = 0; i < tlp.len_dw(); i++) begin
        if (is_write && to_peer) peer_write(y, offset + 13'(4 * i), payload_dword(tlp, i));
        else if (is_write) reg_write(x, offset + 13'(4 * i), payload_dword(tlp, i));
        else if (to_peer) data.push_back(peer_read(y, offset + 13'(4 * i)));
        else data.push_back(reg_value(x, offset + 13'(4 * i), mask));
      end
      if (!is_write) pred.out = completion_for(x, tlp, CPL_SC, data);
      pred.p_snapshot = p_count[x];
      return pred;
    end

    // Forwarded request
    pred.route = ROUTE_FWD;
    pred.out = tlp.copy();
    pred.out.hdr = hdr_with_addr(tlp.hdr, translated);
    pred.out.set_req_id(side[y].cfg.func_id);
    if (!side[y].cfg.ro_en) pred.out.hdr[13] = 1'b0;
    if (!side[y].cfg.ido_en) pred.out.hdr[18] = 1'b0;
    if (!hdr_has_data(tlp.hdr)) pred.out.set_ep(1'b0);
    pred.tag_masked = !is_write;
    pred.p_snapshot = p_count[x];
    if (p_last_of_rid[x].exists(int'(hdr_req_id(tlp.hdr))))
      pred.ido_snapshot = p_last_of_rid[x][int'(hdr_req_id(tlp.hdr))];
    pred.no_wait = 1'b0;
    if (is_write) begin
      p_count[x]++;
      p_last_of_rid[x][int'(hdr_req_id(tlp.hdr))] = p_count[x];
    end
    return pred;
  endfunction

  // Completion entering side x for a read that the bridge issued on x's link
  function bn_pred predict_cpl(int x, bn_tlp cpl);
    bn_pred pred;
    bn_tlp request;
    int y;
    int unsigned tag;
    y = 1 - x;
    pred = new();
    pred.ingress = x;
    pred.request = cpl;
    pred.ido = hdr_ido(cpl.hdr);
    tag = int'(cpl_tag(cpl.hdr));
    if (orphaned[x].exists(tag)) begin
      pred.route = ROUTE_DROP;
      return pred;
    end
    if (!read_by_tag[x].exists(tag)) begin
      pred.route = ROUTE_DROP;
      pred.err_valid = 1'b1;
      pred.err_kind = ERR_UNEXP_CPL;
      return pred;
    end
    request = read_by_tag[x][tag];
    pred.route = ROUTE_FWD;
    pred.out = cpl.copy();
    pred.out.hdr = cpl_with_ids(cpl.hdr, side[y].cfg.func_id, hdr_req_id(request.hdr),
                                hdr_req_tag(request.hdr));
    if (!hdr_has_data(pred.out.hdr)) pred.out.set_ep(1'b0);
    pred.p_snapshot = p_count[x];
    pred.no_wait = hdr_ro(cpl.hdr);
    if (hdr_ido(cpl.hdr)) begin
      pred.ido_snapshot = 0;
      if (p_last_of_rid[x].exists(int'(cpl_completer_id(cpl.hdr))))
        pred.ido_snapshot = p_last_of_rid[x][int'(cpl_completer_id(cpl.hdr))];
    end
    return pred;
  endfunction
endclass

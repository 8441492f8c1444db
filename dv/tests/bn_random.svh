  // Random mixed traffic on both sides

  localparam int unsigned RND_TICK = 1024;
  localparam int unsigned RND_MAX_READS = 48;
  localparam logic [MSIX_VEC_W-1:0] RND_SHARED_VEC = 11'd40;
  localparam logic [MSIX_VEC_W-1:0] RND_ERR_VEC = 11'd34;

  // Completions waiting in the completer model, by kind
  localparam int unsigned RND_FWD = 0;
  localparam int unsigned RND_UNEXP = 1;

  // Events that meet TLPs at the receive ports
  localparam int unsigned RND_DOWN = 0;
  localparam int unsigned RND_UP = 1;
  localparam int unsigned RND_RESET = 2;

  // Cycles before an event in which a TLP taken may still be classified after it, which
  // covers the receive pipeline and the synchronizer of the other side's state
  localparam int unsigned RND_RACE = 8;

  // Cycles after an event by which every TLP taken must see it
  localparam int unsigned RND_LATE = 64;

  // Cycles after the release of a reset by which the held-reset handshake and the quiet
  // period that follows it have ended, with the readies of both sides high
  localparam int unsigned RND_HANDSHAKE = 128;

  // Predictions kept per side for the events before those of TLPs taken long ago are dropped
  localparam int unsigned RND_TRACKED = 48;

  // Quiet cycles around the own-register accesses of a sleep, and the longest wait for their
  // answers
  localparam int unsigned RND_SLEEP_QUIET = 64;
  localparam int unsigned RND_SLEEP_ANSWER = 400;

  typedef struct {
    realtime due;
    bn_tlp tlp;
    int unsigned kind;
    int unsigned bridge_tag;
    bit retire;
  } rnd_cpl_t;

  bit rnd_on;
  bit rnd_stop;
  bit rnd_trace;
  bit rnd_hold[2];
  bit rnd_parked[2];
  bit rnd_link_lost[2];
  bit rnd_credits_held[2];
  bit rnd_short_timeout[2];
  bit rnd_events_on;
  bit rnd_events_left;
  int unsigned rnd_events_done[string];
  int unsigned rnd_slack[2][8];
  bn_pred rnd_watch_p[2][$];
  bn_pred rnd_watch_racy[2][$];
  bn_pred rnd_recent[2][$];
  bn_pred rnd_raced[$];
  bn_pred rnd_raced_alt[$];
  int unsigned rnd_raced_cycle[$];
  int unsigned rnd_raced_kind[$];
  realtime rnd_raced_release[$];
  realtime rnd_raced_settled[$];
  int unsigned rnd_event_last[2];
  int unsigned rnd_cut_base[2];
  bn_pred rnd_pair_fwd[$];
  bn_pred rnd_pair_drop[$];
  bit rnd_errors;
  bit rnd_faults;
  bit rnd_stress;
  bit rnd_stop_clock;
  bit rnd_resets;
  int unsigned rnd_tick;
  int unsigned rnd_drivers;
  int unsigned rnd_cycles;
  rnd_cpl_t rnd_cpls[2][$];
  int unsigned rnd_busy[2][int unsigned];
  int unsigned rnd_write_tag[2];
  int unsigned rnd_next_tag[2];
  int unsigned rnd_sent[2][string];
  int unsigned rnd_gap_max[2];
  int unsigned rnd_lulls;
  bn_value_hist rnd_spad[2][NUM_SPADS];
  bn_value_hist rnd_msg[2][NUM_MSGS];

  // MSI-X events per side and vector: a count of possible ones, and each certain one with its
  // cycle, its cause and the forwarded writes toward that side that were expected before it
  int unsigned rnd_possible[2][int unsigned];
  int unsigned rnd_certain_cycle[2][int unsigned][$];
  bn_pred rnd_certain_cause[2][int unsigned][$];
  int unsigned rnd_certain_first[2][int unsigned][$];
  int unsigned rnd_certain_count[2][int unsigned][$];
  bn_pred rnd_before[2][$];
  int unsigned rnd_err_certain[2];
  int unsigned rnd_msix_base[2];
  int unsigned rnd_err_base[2][8];
  int unsigned rnd_lost_reports[2];

  function void rnd_note(int s, string what);
    if (rnd_sent[s].exists(what)) rnd_sent[s][what]++;
    else rnd_sent[s][what] = 1;
  endfunction

  static function int unsigned rnd_key(logic [15:0] req_id, logic [9:0] tag);
    return {req_id, 6'd0, tag};
  endfunction

  function int unsigned rnd_pick(int unsigned choices[]);
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  // Take a tag whose requester key has no read outstanding and no completion expected,
  // because a completion of a forgiven read may still come
  function logic [9:0] rnd_tag(int x, logic [15:0] req_id);
    for (int i = 0; i < 256; i++) begin
      rnd_next_tag[x] = (rnd_next_tag[x] + 1) % 256;
      if (!rnd_busy[x].exists(rnd_key(req_id, 10'(rnd_next_tag[x])))
          && !env.sb.exp_cpl[x].exists(rnd_key(req_id, 10'(rnd_next_tag[x])))
          && !env.sb.owed[x].exists(rnd_key(req_id, 10'(rnd_next_tag[x]))))
        break;
    end
    return 10'(rnd_next_tag[x]);
  endfunction

  function logic [15:0] rnd_rid(int x);
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 40) return env_t::SHARED_RID;
    if (pick < 96 || !rnd_errors) return env.host_rid(x, $urandom_range(env.model.num_rids - 1));
    return 16'h4000 | 16'($urandom_range(15));
  endfunction

  // Offset in a 4 KB page for a request of a size, crossing into the next page if asked
  function int unsigned rnd_place(int unsigned size, bit crossing);
    int unsigned pad;
    int unsigned dwords;
    pad = (size == 0) ? 0 : $urandom_range(3);
    dwords = (size == 0) ? 1 : (pad + size + 3) / 4;
    if (crossing && dwords > 1) return 4 * (1024 - dwords + $urandom_range(1, dwords - 1)) + pad;
    return 4 * $urandom_range(1024 - dwords) + pad;
  endfunction

  // Memory request to BAR2 or any BAR4 segment
  function bn_tlp rnd_request(int x, bit write, int unsigned size, bit crossing);
    bn_tlp tlp;
    logic [63:0] address;
    logic [2:0] bar;
    logic [15:0] req_id;
    int unsigned pages;
    bar = $urandom_range(1) ? BAR_2 : BAR_4;
    if (bar == BAR_2) begin
      address = BAR2 + off(4096 * $urandom_range(255) + rnd_place(size, crossing));
    end else begin
      pages   = (1 << env.model.seg_log2(x)) / 4096;
      address = seg_address(x, $urandom_range(env.model.num_segs - 1),
                            4096 * $urandom_range(pages - 1) + rnd_place(size, crossing));
    end
    req_id = rnd_rid(x);
    tlp = new();
    tlp.make_request(write, address, size, req_id, write ? 10'($urandom_range(255)) : rnd_tag(
                     x, req_id), bar);

    // Scatter the byte enables of some requests
    if (size != 0 && $urandom_range(9) < 2) begin
      tlp.hdr[35:32] = 4'($urandom_range(1, 15));
      if (tlp.len_dw() > 1) tlp.hdr[39:36] = 4'($urandom_range(1, 15));
    end
    tlp.set_attr($urandom_range(3) == 0, $urandom_range(3) == 0);
    if ($urandom_range(4) == 0) tlp.hdr[22:20] = 3'($urandom_range(7));
    if (write) tlp.fill_random();
    return tlp;
  endfunction

  function int unsigned rnd_write_size();
    case ($urandom_range(3))
      0: return $urandom_range(1, 4);
      1: return $urandom_range(5, 64);
      2: return $urandom_range(65, 256);
      default: return $urandom_range(257, 512);
    endcase
  endfunction

  function int unsigned rnd_read_size();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 8) return 0;
    if (pick < 28) return $urandom_range(1, 8);
    if (pick < 58) return $urandom_range(9, 128);
    if (pick < 88) return $urandom_range(129, 512);
    if (pick < 97) return $urandom_range(513, 2048);
    return $urandom_range(2049, 4092);
  endfunction

  // Predict a TLP of side x and keep its requester key busy while a completion is owed
  function bn_pred rnd_expect(int x, bn_tlp tlp, string what);
    bn_pred pred;
    if (tlp.cls() == CLS_CPL) pred = env.model.predict_cpl(x, tlp);
    else pred = env.predict(x, tlp);
    env.sb.add(pred);
    if (rnd_trace) say($sformatf("send %s at side %0d: %s", what, x, tlp.describe()));
    rnd_note(x, what);
    rnd_track(x, pred);
    if (pred.err_valid) rnd_note(x, $sformatf("%s refused", what));
    if (tlp.cls() == CLS_NP && pred.out != null)
      rnd_busy[x][rnd_key(hdr_req_id(tlp.hdr), hdr_req_tag(tlp.hdr))] = pred.route == ROUTE_FWD ?
          1 : pred.route == ROUTE_INT ? 2 : 3;
    return pred;
  endfunction

  function bn_pred rnd_send(int x, bn_tlp tlp, string what);
    bn_pred pred;
    pred = rnd_expect(x, tlp, what);
    env.ctrl[x].send(tlp);
    return pred;
  endfunction

  function bn_pred rnd_reg_read(int x, logic [12:0] offset, int unsigned dwords = 1);
    bn_tlp tlp;
    tlp = new();
    tlp.make_request(1'b0, BAR0 + off(int'(offset)), 4 * dwords, env_t::SHARED_RID, rnd_tag(
                     x, env_t::SHARED_RID), BAR_0);
    return rnd_send(x, tlp, offset >= REG_PEER_BASE ? "peer read" : "register read");
  endfunction

  // Give each register write its own tag, so that the error reports of two writes to the same
  // register can be told apart when an event leaves one of them two outcomes
  function bn_pred rnd_reg_write(int x, logic [12:0] offset, logic [31:0] data[$]);
    bn_tlp tlp;
    tlp = new();
    rnd_write_tag[x] = (rnd_write_tag[x] + 1) % 256;
    tlp.make_request(1'b1, BAR0 + off(int'(offset)), 4 * data.size(), env_t::SHARED_RID,
                     10'(rnd_write_tag[x]), BAR_0);
    foreach (data[i]) for (int b = 0; b < 4; b++) tlp.payload.push_back(data[i][8*b+:8]);
    return rnd_send(x, tlp, offset >= REG_PEER_BASE ? "peer write" : "register write");
  endfunction

  function bn_pred rnd_reg_write1(int x, logic [12:0] offset, logic [31:0] value);
    logic [31:0] data[$];
    data.push_back(value);
    return rnd_reg_write(x, offset, data);
  endfunction

  // Keep the predictions handed to a controller, for the events that meet them, until their
  // TLPs have been taken for longer than an event can race with
  function void rnd_track(int x, bn_pred pred);
    rnd_recent[x].push_back(pred);
    if (rnd_recent[x].size() <= RND_TRACKED) return;
    for (int i = rnd_recent[x].size() - 1; i >= 0; i--) begin
      if (rnd_recent[x][i].request.t_enter != 0
          && rnd_recent[x][i].request.enter_cycle + RND_RACE < env.ctrl[x].cycle)
        rnd_recent[x].delete(i);
    end
  endfunction

  function void rnd_maybe(int y, int unsigned vector, int unsigned count = 1);
    rnd_possible[y][vector] = (rnd_possible[y].exists(vector) ? rnd_possible[y][vector] : 0) + count;
  endfunction

  // Record an MSI-X event at side y that will or may happen. A certain event caused by a
  // peer write keeps the forwarded writes toward y expected before it, which its request
  // must follow once they are taken.
  function void rnd_event(int y, logic [MSIX_VEC_W-1:0] vector, bit certain, bn_pred cause);
    int unsigned v;
    v = int'(vector);
    if (!certain) begin
      rnd_maybe(y, v);
      return;
    end
    rnd_certain_cycle[y][v].push_back(env.ctrl[y].cycle);
    rnd_certain_cause[y][v].push_back(cause);
    rnd_certain_first[y][v].push_back(rnd_before[y].size());
    rnd_certain_count[y][v].push_back(cause == null ? 0 : env.sb.exp_p[y].size());
    if (cause != null) foreach (env.sb.exp_p[y][i]) rnd_before[y].push_back(env.sb.exp_p[y][i]);
  endfunction

  // An event caused by a TLP that an event may have dropped becomes possible only
  function void rnd_uncertain(int y, bn_pred cause);
    int unsigned vectors[$];
    foreach (rnd_certain_cause[y][v]) vectors.push_back(v);
    foreach (vectors[k]) begin
      for (int i = rnd_certain_cause[y][vectors[k]].size() - 1; i >= 0; i--) begin
        if (rnd_certain_cause[y][vectors[k]][i] != cause) continue;
        rnd_certain_cycle[y][vectors[k]].delete(i);
        rnd_certain_cause[y][vectors[k]].delete(i);
        rnd_certain_first[y][vectors[k]].delete(i);
        rnd_certain_count[y][vectors[k]].delete(i);
        rnd_maybe(y, vectors[k]);
      end
    end
  endfunction

  // Every certain event of side y but the link and error vectors becomes possible only,
  // unless a forwarded write taken at the other side after its cause has left at y. The
  // cause then reached y's registers, because it went ahead of that write in the posted
  // stream.
  function void rnd_all_uncertain(int y);
    int unsigned seen;
    seen = env.sb.seen_p[1-y];
    foreach (rnd_certain_cycle[y][v]) begin
      if (v == int'(RND_ERR_VEC) || v == 33) continue;
      for (int i = rnd_certain_cycle[y][v].size() - 1; i >= 0; i--) begin
        if (rnd_certain_cause[y][v][i] != null && rnd_certain_cause[y][v][i].p_snapshot < seen)
          continue;
        rnd_certain_cycle[y][v].delete(i);
        rnd_certain_cause[y][v].delete(i);
        rnd_certain_first[y][v].delete(i);
        rnd_certain_count[y][v].delete(i);
        rnd_maybe(y, v);
      end
    end
  endfunction

  function void rnd_data_write(int x);
    bn_tlp tlp;
    tlp = rnd_request(x, 1'b1, rnd_write_size(), 1'b0);
    void'(rnd_send(x, tlp, "write"));
  endfunction

  // The controller model lets no register write pass a queued request, so wait for
  // the queued requests to go first, which avoids a circular wait through the tags
  task rnd_wait_np(int x);
    int unsigned waited;
    waited = 0;
    while (waited < 20000 && (env.ctrl[x].rx_presenting && env.ctrl[x].rx_cur.cls() == CLS_NP
                              || !rnd_no_np(x))) begin
      cycles(1, x);
      waited++;
    end
  endtask

  function bit rnd_no_np(int x);
    foreach (env.ctrl[x].rx_queue[i]) if (env.ctrl[x].rx_queue[i].cls() == CLS_NP) return 1'b0;
    return 1'b1;
  endfunction

  // Forwarded writes and reads
  task rnd_data(int x);
    bn_tlp tlp;
    bit crossing;
    crossing = rnd_errors && $urandom_range(29) == 0;
    if ($urandom_range(99) < 55 || rnd_busy[x].size() >= RND_MAX_READS) begin
      tlp = rnd_request(x, 1'b1, rnd_write_size(), crossing);
      if (rnd_errors && $urandom_range(24) == 0) tlp.set_ep(1'b1);
      void'(rnd_send(x, tlp, "write"));
    end else begin
      tlp = rnd_request(x, 1'b0, rnd_read_size(), crossing);
      if (rnd_errors && $urandom_range(29) == 0) tlp.set_ep(1'b1);
      void'(rnd_send(x, tlp, "read"));
    end
  endtask

  // L1 hysteresis, mostly short so that the permit can rise in the gaps of the traffic
  function int unsigned rnd_hysteresis();
    return rnd_pick('{0, 0, 1, 2, 3, 5, 8, 32, 255});
  endfunction

  // Registers of the own side
  task rnd_local(int x);
    bn_pred pred;
    int unsigned index;
    logic [31:0] data[$];
    case ($urandom_range(12))
      0, 1: begin
        index = $urandom_range(3);
        void'(rnd_reg_write1(x, REG_SPAD + 13'(4 * index), $urandom()));
        rnd_spad[x][index].push(env.model.side[x].spad[index]);
      end
      2: begin
        index = 2 * $urandom_range(1);
        data.push_back($urandom());
        data.push_back($urandom());
        void'(rnd_reg_write(x, REG_SPAD + 13'(4 * index), data));
        rnd_spad[x][index].push(data[0]);
        rnd_spad[x][index+1].push(data[1]);
      end
      3, 4: begin
        index = $urandom_range(NUM_SPADS - 1);
        pred  = rnd_reg_read(x, REG_SPAD + 13'(4 * index));
        if (index >= 4) begin
          pred.hist = rnd_spad[x][index];
          pred.hist_floor = rnd_spad[x][index].settled;
        end
      end
      5: void'(rnd_reg_read(x, REG_SPAD + 13'(8 * $urandom_range(1)), 2));
      6: begin
        case ($urandom_range(5))
          0: void'(rnd_reg_read(x, REG_ID, 2));
          1: void'(rnd_reg_read(x, REG_CTRL));
          2: void'(rnd_reg_read(x, REG_BAR2_XLAT_LO, 2));
          3: void'(rnd_reg_read(x, REG_SEG_TABLE + 13'(8 * $urandom_range(MAX_SEGS - 1)), 2));
          4: void'(rnd_reg_read(x, REG_RID_TABLE + 13'(4 * $urandom_range(MAX_RIDS - 1))));
          default: void'(rnd_reg_read(x, REG_DB_MASK));
        endcase
      end
      7: begin
        index = $urandom_range(NUM_MSGS - 1);
        pred  = rnd_reg_read(x, REG_MSG_IN + 13'(4 * index));
        pred.hist = rnd_msg[x][index];
        pred.hist_floor = rnd_msg[x][index].settled;
      end
      8: begin
        // Status and counters change under traffic, so only their presence is checked
        case ($urandom_range(3))
          0: pred = rnd_reg_read(x, REG_DB_STATUS);
          1: pred = rnd_reg_read(x, REG_MSG_STATUS);
          2: pred = rnd_reg_read(x, REG_CNT_UR + 13'(4 * $urandom_range(5)));
          default: pred = rnd_reg_read(x, REG_ERR_STATUS);
        endcase
        pred.data_any = 1'b1;
      end
      9: void'(rnd_reg_write1(x, $urandom_range(1) ? REG_DB_STATUS : REG_MSG_STATUS, $urandom()));
      12: void'(rnd_reg_write1(x, REG_L1_HYST, rnd_hysteresis()));
      default: begin
        // Mask and unmask the upper doorbells, which may then raise their vectors
        if ($urandom_range(2) == 0) begin
          data.push_back(32'(16'($urandom())) << 16);
          data.push_back(32'(16'($urandom())) << 16);
          void'(rnd_reg_write(x, REG_DB_MASK_SET, data));
          rnd_unmask_events(x, data[1]);
        end else if ($urandom_range(1) == 0) begin
          void'(rnd_reg_write1(x, REG_DB_MASK_SET, 32'(16'($urandom())) << 16));
        end else begin
          data.push_back(32'(16'($urandom())) << 16);
          void'(rnd_reg_write1(x, REG_DB_MASK_CLR, data[0]));
          rnd_unmask_events(x, data[0]);
        end
      end
    endcase
  endtask

  function void rnd_unmask_events(int x, logic [31:0] cleared);
    for (int i = 16; i < NUM_DOORBELLS; i++)
    if (cleared[i]) rnd_event(x, 11'(env.model.side[x].vec_map[i]), 1'b0, null);
  endfunction

  // Doorbells, scratchpads and messages of the other side
  task rnd_peer(int x);
    bn_pred pred;
    int y;
    int unsigned index;
    logic [31:0] bits;
    logic [31:0] value;
    y = 1 - x;
    case ($urandom_range(9))
      0, 1, 2: begin
        bits = 0;
        repeat ($urandom_range(1, 3)) bits[$urandom_range(NUM_DOORBELLS-1)] = 1'b1;
        pred = rnd_reg_write1(x, REG_PEER_DB_SET, bits);
        for (int i = 0; i < NUM_DOORBELLS; i++)
        if (bits[i] && pred.route == ROUTE_INT)
          rnd_event(y, 11'(env.model.side[y].vec_map[i]), i < 16, pred);
      end
      3, 4: begin
        index = 4 + $urandom_range(3);
        value = $urandom();
        pred = rnd_reg_write1(x, REG_PEER_SPAD + 13'(4 * index), value);
        if (pred.route == ROUTE_INT) rnd_spad[y][index].push(value);
      end
      5: begin
        index = $urandom_range(NUM_MSGS - 1);
        value = $urandom();
        pred = rnd_reg_write1(x, REG_PEER_MSG + 13'(4 * index), value);
        if (pred.route == ROUTE_INT) begin
          rnd_msg[y][index].push(value);
          rnd_event(y, VEC_MSG, 1'b1, pred);
        end
      end
      6, 7, 8: begin
        index = $urandom_range(NUM_SPADS - 1);
        pred  = rnd_reg_read(x, REG_PEER_SPAD + 13'(4 * index));
        pred.hist = rnd_spad[y][index];

        // A read waits for the writes sent before it, so it sees this side's last value
        pred.hist_floor = (index >= 4) ? rnd_spad[y][index].last() : rnd_spad[y][index].settled;
      end
      default: void'(rnd_reg_read(x, $urandom_range(1) ? REG_PEER_DB_SET : REG_PEER_MSG));
    endcase
  endtask

  // Window, segment, requester-ID and control writes, each holding the receive port
  task rnd_table(int x);
    int unsigned seg;
    int unsigned seg_bytes;
    int unsigned entry;
    logic [63:0] base;
    seg_bytes = 1 << env.model.seg_log2(x);
    case ($urandom_range(4))
      0, 1: begin
        seg = $urandom_range(env.model.num_segs - 1);
        case ($urandom_range(3))
          0: base = 64'h0000_0007_0000_0000 + off(seg) * 64'h10_0000;
          1: base = 64'h1_0000_0000 - off(seg_bytes / 2);
          default: base = env.seg_base(x, seg);
        endcase
        if (rnd_errors && $urandom_range(9) == 0) begin
          env.set_seg(x, seg, base, 1'b0);
          repeat ($urandom_range(1, 6)) rnd_data_write(x);
        end
        env.set_seg(x, seg, base, 1'b1);
        rnd_note(x, "table write");
      end
      2: begin
        entry = $urandom_range(env.model.num_rids - 1);
        if (rnd_errors && $urandom_range(3) == 0) begin
          void'(rnd_reg_write1(x, REG_RID_TABLE + 13'(4 * entry), {16'h0000, env.host_rid(x, entry)}));
          repeat ($urandom_range(1, 6)) rnd_data_write(x);
        end
        void'(rnd_reg_write1(x, REG_RID_TABLE + 13'(4 * entry), {16'h8000, env.host_rid(x, entry)}));
      end
      3: begin
        void'(rnd_reg_write1(x, REG_BAR2_LIMIT, $urandom_range(3) != 0 ? 32'h0010_0000 :
                           32'h000c_0000 + 32'(4 * $urandom_range(65535))));
      end
      default: begin
        // Run a few requests under another control value, then restore it
        void'(rnd_reg_write1(x, REG_CTRL, rnd_errors ? rnd_pick('{32'h1f, 32'h07, 32'h0f, 32'h13, 32'h15})
                           : 32'h17));
        repeat ($urandom_range(1, 6)) rnd_data_write(x);
        void'(rnd_reg_write1(x, REG_CTRL, 32'h17));
      end
    endcase
  endtask

  // Requests the bridge must refuse or report
  task rnd_bad(int x);
    bn_tlp tlp;
    tlp = rnd_request(x, $urandom_range(1), rnd_write_size(), 1'b0);
    case ($urandom_range(7))
      0: begin
        // Payload one dword short of Length
        if (tlp.cls() == CLS_P) repeat (4) void'(tlp.payload.pop_back());
        else tlp.hdr[35:32] = 4'h0;
      end
      1: tlp.hdr[39:36] = (tlp.len_dw() == 1) ? 4'h3 : 4'h0;
      2: begin
        tlp.hdr[31:29] = tlp.cls() == CLS_P ? FMT_3DW_D : FMT_3DW_ND;
        tlp.hdr[28:24] = TYPE_IO;
        tlp.hdr[9:0] = 10'd1;
        tlp.hdr[39:32] = 8'h0f;
        tlp.hdr[95:64] = 32'h0000_1000;
        tlp.hdr[127:96] = '0;
        if (tlp.payload.size() > 0) tlp.fill_random();
      end
      3: begin
        tlp = new();
        tlp.hdr[31:29] = FMT_4DW_ND;
        tlp.hdr[28:24] = 5'b10000;
        tlp.hdr[63:48] = env_t::SHARED_RID;
        tlp.hdr[39:32] = 8'h7f;
        tlp.bar = BAR_NONE;
      end
      4: tlp.bar = $urandom_range(1) ? BAR_1 : BAR_NONE;
      5: begin
        tlp.make_request(tlp.cls() == CLS_P, BAR0 + off(int'(REG_SPAD) + 4 * $urandom_range(1)), 12,
                         env_t::SHARED_RID, rnd_tag(x, env_t::SHARED_RID), BAR_0);
        if (tlp.cls() == CLS_P) tlp.fill_random();
      end
      6: begin
        tlp.make_request(1'b1, BAR0 + off(int'(REG_SPAD)), 4, env_t::SHARED_RID, 10'd0, BAR_0);
        tlp.fill_random();
        tlp.set_ep(1'b1);
      end
      default: begin
        tlp.hdr[31:29] = FMT_3DW_ND;
        tlp.hdr[28:24] = TYPE_CFG0;
        tlp.hdr[9:0] = 10'd1;
        tlp.hdr[39:32] = 8'h0f;
        tlp.hdr[95:64] = 32'h0100_0010;
        tlp.payload.delete();
      end
    endcase
    if (tlp.cls() == CLS_NP) tlp.set_tag(rnd_tag(x, hdr_req_id(tlp.hdr)));
    void'(rnd_send(x, tlp, "bad"));
  endtask

  // Traffic of one side until the run ends
  task rnd_driver(int x);
    int unsigned pick;
    while (rnd_on) begin
      rnd_parked[x] = 1'b1;
      while (rnd_hold[x] || (rnd_lulls > 0 && !rnd_events_on) || env.ctrl[x].rx_queue.size() > 4)
        cycles(1, x);
      rnd_parked[x] = 1'b0;
      if (!rnd_on) break;
      pick = $urandom_range(99);
      if (pick >= 70 && rnd_errors) rnd_wait_np(x);
      if (pick < 70 || !rnd_errors) rnd_data(x);
      else if (pick < 80) rnd_local(x);
      else if (pick < 92) rnd_peer(x);
      else if (pick < 96 && !rnd_events_on) rnd_table(x);
      else if (pick < 96) rnd_local(x);
      else rnd_bad(x);
      if (rnd_gap_max[x] > 0) cycles($urandom_range(rnd_gap_max[x]), x);
    end
    rnd_parked[x] = 1'b1;
    rnd_drivers--;
  endtask

  // Free the requester keys of reads that ended
  task rnd_release(int x);
    while (!rnd_stop) begin
      while (env.sb.done_keys[x].size() > 0) rnd_busy[x].delete(env.sb.done_keys[x].pop_front());
      cycles(1, x);
    end
  endtask

  // Readies, credit returns and the sideband sinks change every few hundred cycles
  task rnd_pressure(int s);
    bit lull;
    while (rnd_on) begin
      if (rnd_events_on) begin
        rnd_calm(s);
        cycles(20, s);
        continue;
      end
      for (int c = 0; c < 3; c++)
      env.ctrl[s].tx_ready_pct[c] = rnd_stress ? rnd_pick('{50, 25, 25, 10}) :
          rnd_pick('{100, 100, 80, 50, 25});
      if ($urandom_range(rnd_stress ? 3 : 7) == 0) env.ctrl[s].tx_ready_pct[$urandom_range(2)] = 0;

      // Pulse one channel's ready for single cycles now and then
      env.ctrl[s].tx_ready_period = '{0, 0, 0};
      if ($urandom_range(5) == 0)
        env.ctrl[s].tx_ready_period[$urandom_range(2)] = rnd_pick('{2, 3, 5, 8});
      env.ctrl[s].cred_delay = rnd_stress ? rnd_pick('{60, 150, 300}) :
          rnd_pick('{4, 20, 60, 150, 300});
      env.ctrl[s].msix_ready_pct = rnd_stress ? rnd_pick('{20, 5}) : rnd_pick('{100, 60, 20});
      env.ctrl[s].err_ready_pct = rnd_events_on ? 100 : rnd_stress ? rnd_pick('{5, 0}) :
          rnd_pick('{100, 100, 60, 10});
      rnd_gap_max[s] = rnd_stress ? 0 : rnd_pick('{0, 2, 8, 30});

      // Pause both drivers now and then with this side's NP ready held low, so that reads
      // of the other side's hosts wait at this port while their own side goes idle
      lull = $urandom_range(5) == 0;
      if (lull) begin
        env.ctrl[s].tx_ready_pct[1] = 0;
        env.ctrl[s].tx_ready_period[1] = 0;
        rnd_lulls++;
        rnd_note(s, "lull with the NP ready held low");
      end
      cycles($urandom_range(100, 600), s);
      if (lull) rnd_lulls--;
    end
    rnd_calm(s);
  endtask

  // Readies high and credits flowing, so that a reset handshake ends within its bound
  function void rnd_calm(int s);
    env.ctrl[s].tx_ready_pct = '{100, 100, 100};
    env.ctrl[s].tx_ready_period = '{0, 0, 0};
    env.ctrl[s].cred_delay = 20;
    env.ctrl[s].msix_ready_pct = 100;
    env.ctrl[s].err_ready_pct = 100;
  endfunction

  function void rnd_schedule(int s, rnd_cpl_t item);
    int i;
    i = rnd_cpls[s].size();
    while (i > 0 && rnd_cpls[s][i-1].due > item.due) i--;
    rnd_cpls[s].insert(i, item);
  endfunction

  function rnd_cpl_t rnd_item(realtime due, bn_tlp tlp, int unsigned kind, int unsigned tag,
                              bit retire);
    rnd_cpl_t item;
    item.due = due;
    item.tlp = tlp;
    item.kind = kind;
    item.bridge_tag = tag;
    item.retire = retire;
    return item;
  endfunction

  // Completion without data that ends a read, with the status given
  static function bn_tlp rnd_status_cpl(bn_tlp part, logic [2:0] status);
    bn_tlp cpl;
    cpl = part.copy();
    cpl.payload.delete();
    cpl.hdr[31:29] = FMT_3DW_ND;
    cpl.hdr[9:0] = 10'd0;
    cpl.hdr[47:45] = status;
    return cpl;
  endfunction

  // Plan the completions of one read that left at side s
  function void rnd_plan(int s, bn_tlp request);
    bn_tlp parts[$];
    bn_tlp original;
    bn_tlp extra;
    bn_pred err;
    realtime due;
    real period;
    int unsigned tag;
    int unsigned fate;
    int unsigned at;
    int unsigned stray_at;
    int unsigned remaining;
    int unsigned key;
    logic [15:0] completer;
    bit ro;
    period = env.ctrl[s].period_ns;
    tag = int'(hdr_req_tag(request.hdr));
    env.completer_split[s] = $urandom_range(1) ? 64 : 128;
    env.completion_parts(s, request, parts);

    // Complete a read whose requester went away, so that its tag ends
    if (env.model.orphaned[s].exists(tag)) begin
      due = $realtime + period * $urandom_range(20, 200);

      // Answer some of them late, so that the answer can arrive after the requester's link
      // has returned, well within the timeout
      if ($urandom_range(1) == 0) due = $realtime + period * $urandom_range(200, 3 * rnd_tick);
      if (rnd_trace)
        say($sformatf("plan %0d parts at side %0d orphaned tag %0d for %s", parts.size(), s, tag,
                      request.describe()));
      foreach (parts[i]) rnd_schedule(s, rnd_item(due + period * i, parts[i], RND_FWD, tag,
                                                  i == parts.size() - 1));
      rnd_note(s, "orphaned read completed");

      // A read that left as its requester's link went down may have had its tag freed by
      // then, so its completions may also be dropped as unexpected
      if (env.ctrl[1-s].cycle < rnd_event_last[1-s] + RND_LATE) begin
        foreach (parts[i]) begin
          err = new();
          err.ingress = s;
          err.request = parts[i];
          err.route = ROUTE_DROP;
          err.err_valid = 1'b1;
          err.err_kind = ERR_UNEXP_CPL;
          err.optional = 1'b1;
          env.sb.add(err);
          rnd_slack[s][int'(ERR_UNEXP_CPL)]++;
        end
        rnd_note(s, "orphaned read that left at its requester's link down");
      end
      return;
    end
    if (!env.model.read_by_tag[s].exists(tag)) return;
    original = env.model.read_by_tag[s][tag];

    // A read that leaves here was forwarded, even where an event left it two outcomes, so a
    // reset of this side can lose it
    key = rnd_key(hdr_req_id(original.hdr), hdr_req_tag(original.hdr));
    if (rnd_busy[1-s].exists(key)) rnd_busy[1-s][key] = 1;
    completer = $urandom_range(2) == 0 ? env.host_rid(s, $urandom_range(3)) : env.completer_id[s];
    ro = $urandom_range(9) == 0;
    foreach (parts[i]) begin
      parts[i].hdr[63:48] = completer;
      if (ro) parts[i].hdr[13] = 1'b1;
    end
    fate = rnd_faults ? $urandom_range(99) : 99;

    // No timeouts while an event waits for the bridge to go idle
    if (rnd_events_on && fate < 3) fate = 99;

    // Until a reset side has taken its configuration, its completion timeout is at the reset
    // value, so answer its reads at once and without faults
    if (rnd_short_timeout[s]) fate = 99;
    at = $urandom_range(parts.size() - 1);
    stray_at = 1000;

    // Stray completion for a tag the bridge never issues
    if (rnd_faults && $urandom_range(29) == 0) begin
      extra = parts[0].copy();
      extra.hdr = cpl_with_ids(extra.hdr, completer, cpl_req_id(extra.hdr), 10'(8'h80 | 8'(
                               $urandom_range(127))));
      rnd_schedule(s, rnd_item($realtime + period * $urandom_range(10, 400), extra, RND_UNEXP, 0,
                               1'b0));
      rnd_note(s, "completion unexpected");
      extra = null;
    end

    // Timeout, and sometimes a late completion that meets the quarantined tag
    if (fate < 3) begin
      env.model.read_by_tag[s].delete(tag);
      env.expect_owed(1 - s, original, CPL_CA);
      err = new();
      err.ingress = s;
      err.err_valid = 1'b1;
      err.err_kind = ERR_CPL_TIMEOUT;
      err.request = new();
      err.request.hdr = cpl_make(1'b0, CPL_CA, 16'h0, cpl_byte_count(parts[0].hdr),
                                 env.model.side[s].cfg.func_id, 10'(tag), cpl_lower_addr(
                                 parts[0].hdr), 10'h0, 3'h0, 3'h0);

      // Match on type and status, and check the identifiers and counts apart
      err.err_mask = '0;
      err.err_mask[31:24] = '1;
      err.err_mask[47:45] = '1;
      err.err_strict_mask = '0;
      err.err_strict_mask[43:32] = '1;
      err.err_strict_mask[95:64] = 32'hffff_ff7f;
      err.err_strict_mask[23] = 1'b1;
      err.err_strict_mask[19] = 1'b1;
      env.sb.add(err);
      rnd_note(s, "completion timed out");
      say($sformatf("%s left side %s with tag %0d and will time out", original.describe(),
                    s == 0 ? "A" : "B", tag));
      if ($urandom_range(1) == 0) begin
        rnd_schedule(s, rnd_item($realtime + period * (10 * rnd_tick), parts[0], RND_UNEXP, tag,
                                 1'b0));
        rnd_note(s, "completion late");
      end
      return;
    end

    // Unsuccessful status part way, poisoned data, or a completion that does not fit first
    if (fate < 6) begin
      parts[at] = rnd_status_cpl(parts[at], fate < 5 ? CPL_UR : CPL_CA);
      while (parts.size() > at + 1) void'(parts.pop_back());
      rnd_note(s, fate < 5 ? "completion UR" : "completion CA");
    end else if (fate < 9) begin
      parts[at].set_ep(1'b1);
      rnd_note(s, "completion poisoned");
    end else if (fate < 12) begin
      remaining = int'(cpl_byte_count(parts[at].hdr));
      if (remaining == 0) remaining = 4096;
      if (fate < 10) begin
        extra = rnd_status_cpl(parts[at], CPL_SC);
        rnd_note(s, "completion without data");
      end else if (remaining <= 400) begin
        extra = parts[at].copy();
        extra.hdr[43:32] = 12'(remaining + 64);
        extra.hdr[9:0] = 10'((int'(extra.hdr[65:64]) + remaining + 64 + 3) / 4);
        extra.fill_random();
        rnd_note(s, "completion oversized");
      end
      if (extra != null) begin
        parts.insert(at, extra);
        stray_at = at;
      end
    end

    // Latency of the first part, small gaps after
    due = $realtime + period * ($urandom_range(9) == 0 ? $urandom_range(300, 700) :
                                $urandom_range(20, 200));
    if (rnd_short_timeout[s]) due = $realtime + period * $urandom_range(20, 60);
    if (rnd_trace)
      say($sformatf("plan %0d parts at side %0d tag %0d due %0t for %s", parts.size(), s, tag, due,
                    original.describe()));
    foreach (parts[i]) begin
      rnd_schedule(s, rnd_item(due, parts[i], i == stray_at ? RND_UNEXP : RND_FWD, tag,
                               i == parts.size() - 1));
      due += period * (rnd_short_timeout[s] ? 0 : $urandom_range(0, 12));
    end
    rnd_note(s, "read completed");
  endfunction

  // Hand a planned completion to the controller
  function void rnd_emit(int s, rnd_cpl_t item);
    bn_pred pred;
    if (item.kind == RND_UNEXP) begin
      // Hold back a stray completion until a reset side has taken its configuration. It
      // would queue behind the counter clear and be counted after the count restarts.
      if (rnd_short_timeout[s]) begin
        rnd_note(s, "completion withheld");
        return;
      end
      if (rnd_trace)
        say($sformatf("emit unexpected at side %0d tag %0d: %s", s, item.bridge_tag,
                      item.tlp.describe()));
      pred = new();
      pred.ingress = s;
      pred.request = item.tlp;
      pred.route = ROUTE_DROP;
      pred.err_valid = 1'b1;
      pred.err_kind = ERR_UNEXP_CPL;
      env.sb.add(pred);
      env.ctrl[s].send(item.tlp);
      rnd_track(s, pred);
      return;
    end
    if (!env.model.read_by_tag[s].exists(item.bridge_tag)
        && !env.model.orphaned[s].exists(item.bridge_tag)) begin
      rnd_note(s, "completion withheld");
      return;
    end
    if (rnd_trace) say($sformatf("emit at side %0d tag %0d: %s", s, item.bridge_tag, item.tlp.describe()));
    rnd_track(s, env.send(s, item.tlp));
    if (item.retire || cpl_status(item.tlp.hdr) != CPL_SC) begin
      env.model.read_by_tag[s].delete(item.bridge_tag);
      env.model.orphaned[s].delete(item.bridge_tag);
    end
  endfunction

  // Completer of the reads that leave at side s
  task rnd_completer(int s);
    while (!rnd_stop) begin
      if (rnd_link_lost[s]) begin
        env.held_reads[s].delete();
        rnd_cpls[s].delete();
      end
      while (env.held_reads[s].size() > 0) rnd_plan(s, env.held_reads[s].pop_front());
      while (rnd_cpls[s].size() > 0 && rnd_cpls[s][0].due <= $realtime)
        rnd_emit(s, rnd_cpls[s].pop_front());
      cycles(1, s);
    end
  endtask

  // A TLP that a controller can give up or that a reset of its own side can meet without
  // undoing a register change of the model: a memory request, a malformed one or a completion
  static function bit rnd_plain(bn_tlp tlp);
    return tlp.is_cpl() || tlp.bar != BAR_0;
  endfunction

  // A write that changes how later requests are classified or translated
  static function bit rnd_table_write(bn_tlp tlp);
    int unsigned offset;
    if (tlp.is_cpl() || tlp.bar != BAR_0 || tlp.cls() != CLS_P) return 1'b0;
    offset = int'(tlp.addr() & 64'h1fff);
    return offset == int'(REG_CTRL) || offset >= int'(REG_BAR2_XLAT_LO) && offset < 'h20
        || offset >= int'(REG_SEG_TABLE) && offset < 'h800;
  endfunction

  function bit rnd_table_queued(int s);
    if (env.ctrl[s].rx_presenting && rnd_table_write(env.ctrl[s].rx_cur)) return 1'b1;
    foreach (env.ctrl[s].rx_queue[i]) if (rnd_table_write(env.ctrl[s].rx_queue[i])) return 1'b1;
    return 1'b0;
  endfunction

  function bit rnd_plain_queue(int v);
    if (env.ctrl[v].rx_presenting && !rnd_plain(env.ctrl[v].rx_cur)) return 1'b0;
    foreach (env.ctrl[v].rx_queue[i]) if (!rnd_plain(env.ctrl[v].rx_queue[i])) return 1'b0;
    return 1'b1;
  endfunction

  function string rnd_port_state(int s);
    return $sformatf("side %0d: %0d queued, %s, readies P NP Cpl %0b%0b%0b", s,
                     env.ctrl[s].rx_queue.size(), env.ctrl[s].rx_presenting ? $sformatf(
                     "beat %0d of %s", env.ctrl[s].rx_beat, env.ctrl[s].rx_cur.describe()) :
                     "nothing presented", env.ctrl[s].vif.rx_p_ready, env.ctrl[s].vif.rx_np_ready,
                     env.ctrl[s].vif.rx_cpl_ready);
  endfunction

  // Stop the traffic of side v until its receive queue holds only TLPs that the event may
  // take back or classify again. The other side keeps sending, so the event meets whatever
  // its queue holds, but no table write, because the outcome an event gives a queued TLP is
  // taken from the tables as they are at the event.
  task rnd_approach(int v, output bit ready);
    int unsigned waited;
    rnd_hold[v] = 1'b1;
    waited = 0;
    while (!(rnd_parked[v] && rnd_plain_queue(v) && !rnd_table_queued(1 - v))
           && waited < 24 * rnd_tick) begin
      cycles(1, v);
      waited++;
    end
    ready = rnd_parked[v] && rnd_plain_queue(v) && !rnd_table_queued(1 - v);
    if (!ready) say($sformatf("register access still queued, event skipped, %s", rnd_port_state(v)));
  endtask

  // Stop the traffic of side x, so that every TLP it sends until the traffic resumes is known
  // before the event and is raced by it
  task rnd_park(int x);
    int unsigned waited;
    rnd_hold[x] = 1'b1;
    waited = 0;
    while (!rnd_parked[x] && waited < 24 * rnd_tick) begin
      cycles(1, x);
      waited++;
    end
    env.check(rnd_parked[x], $sformatf("side %0d stopped its traffic for an event", x));
  endtask

  function void rnd_resume();
    rnd_hold = '{0, 0};
  endfunction

  // Hand side x a TLP for the event to meet: a long write, a read or a peer register access
  // toward the other side, or the next completion planned at x
  task rnd_inject(int x, bit peer);
    bn_tlp tlp;
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 25 && rnd_cpls[x].size() > 0 && rnd_cpls[x][0].kind == RND_FWD) begin
      rnd_emit(x, rnd_cpls[x].pop_front());
      rnd_note(x, "completion met by an event");
    end else if (pick < 45) begin
      tlp = rnd_request(x, 1'b0, rnd_read_size(), 1'b0);
      void'(rnd_send(x, tlp, "read met by an event"));
    end else if (peer && pick < 60) begin
      rnd_peer(x);
      rnd_note(x, "peer access met by an event");
    end else begin
      tlp = rnd_request(x, 1'b1, $urandom_range(257, 512), 1'b0);
      if ($urandom_range(9) == 0) tlp.set_ep(1'b1);
      void'(rnd_send(x, tlp, "write met by an event"));
    end
  endtask

  // Queue a burst at side x on top of what its controller already holds. Each TLP of the
  // burst is held back until a random time up to spread cycles away, and the controller
  // keeps its queue in order, so the queue drains over that time and its TLPs are taken
  // before, during and after the periods that the event starts.
  task rnd_burst(int x, bit peer, int unsigned most, int unsigned spread);
    realtime due;
    int unsigned first;
    first = env.ctrl[x].rx_queue.size();
    repeat ($urandom_range(1, most)) rnd_inject(x, peer);
    for (int i = first; i < env.ctrl[x].rx_queue.size(); i++) begin
      due = $realtime + env.ctrl[x].period_ns * real'($urandom_range(spread));
      if (env.ctrl[x].rx_queue[i].t_release < due) env.ctrl[x].rx_queue[i].t_release = due;
    end
    rnd_note(x, $sformatf("receive queue of %0d at an event", env.ctrl[x].rx_queue.size()));
  endtask

  // Wait until both sides present their TLPs, then fire within the beats left of the
  // shorter one, so that the event meets a first beat or the middle of a TLP on both ports
  task rnd_meet(int v);
    int unsigned waited;
    int unsigned left;
    waited = 0;
    while (waited < 64 && (!env.ctrl[0].rx_presenting && env.ctrl[0].rx_queue.size() > 0
                           || !env.ctrl[1].rx_presenting && env.ctrl[1].rx_queue.size() > 0)) begin
      cycles(1, v);
      waited++;
    end
    left = 0;
    for (int s = 0; s < 2; s++) begin
      if (env.ctrl[s].rx_presenting && (left == 0
          || env.ctrl[s].rx_cur.beats(DATA_W) - env.ctrl[s].rx_beat < left))
        left = env.ctrl[s].rx_cur.beats(DATA_W) - env.ctrl[s].rx_beat;
    end
    if (left > 0) cycles($urandom_range(left - 1), v);
  endtask

  // A TLP that met an event from index first on is still queued
  function bit rnd_raced_waiting(int unsigned first);
    for (int i = first; i < rnd_raced.size(); i++) if (rnd_raced[i].request.t_enter == 0) return 1'b1;
    return 1'b0;
  endfunction

  function bn_pred rnd_pred_of(int x, bn_tlp tlp);
    foreach (rnd_recent[x][i]) if (rnd_recent[x][i].request == tlp) return rnd_recent[x][i];
    return null;
  endfunction

  // A TLP that x's controller gives up before its first beat is taken has no outcome
  function void rnd_withdraw(int x, bn_tlp tlp, bit given_up = 1'b1);
    bn_pred pred;
    pred = rnd_pred_of(x, tlp);
    if (rnd_trace) say($sformatf("side %0d withdraws %s", x, tlp.describe()));
    if (given_up) rnd_note(x, "TLP given up at an event");
    env.check(pred != null, $sformatf("side %0d knows the outcome it takes back for %s", x,
                                      tlp.describe()));
    if (pred == null) return;
    env.sb.withdraw(pred);
    foreach (rnd_recent[x][i]) begin
      if (rnd_recent[x][i] == pred) begin
        rnd_recent[x].delete(i);
        break;
      end
    end

    // Skip a forwarded write in the posted sequence, because the model counted it and later
    // requests of x would otherwise wait for it
    if (pred.route == ROUTE_FWD && tlp.cls() == CLS_P) env.sb.skip_p(x, pred.p_snapshot + 1);
    if (tlp.cls() == CLS_NP) rnd_busy[x].delete(rnd_key(hdr_req_id(tlp.hdr), hdr_req_tag(tlp.hdr)));
    rnd_uncertain(1 - x, pred);
  endfunction

  static function bit rnd_to_peer(bn_tlp tlp);
    if (tlp.is_cpl()) return 1'b0;
    if (tlp.bar == BAR_2 || tlp.bar == BAR_4) return 1'b1;
    return tlp.bar == BAR_0 && (tlp.addr() & 64'h1fff) >= 64'(REG_PEER_BASE);
  endfunction

  static function bit rnd_observable(bn_pred pred);
    return pred.out != null || pred.err_valid;
  endfunction

  // Outcome of a TLP of side x in the state the model now has, leaving the model as it was
  function bn_pred rnd_repredict(int x, bn_tlp tlp);
    bn_pred pred;
    int y;
    int unsigned count;
    int unsigned last_of_rid[int unsigned];
    logic [31:0] spad[NUM_SPADS];
    logic [31:0] msg_in[NUM_MSGS];
    logic [31:0] msg_status;
    logic [31:0] db_status;
    y = 1 - x;
    count = env.model.p_count[x];
    last_of_rid = env.model.p_last_of_rid[x];
    spad = env.model.side[y].spad;
    msg_in = env.model.side[y].msg_in;
    msg_status = env.model.side[y].msg_status;
    db_status = env.model.side[y].db_status;
    env.model.update_quarantine();
    pred = env.model.predict(x, tlp);
    env.model.p_count[x] = count;
    env.model.p_last_of_rid[x] = last_of_rid;
    env.model.side[y].spad = spad;
    env.model.side[y].msg_in = msg_in;
    env.model.side[y].msg_status = msg_status;
    env.model.side[y].db_status = db_status;
    return pred;
  endfunction

  // A peer register write may or may not have reached side y
  function void rnd_loosen(int y, bn_tlp tlp, bit delivered);
    int unsigned offset;
    int unsigned index;
    offset = int'(tlp.addr() & 64'h1fff);
    if (offset >= int'(REG_PEER_SPAD) && offset < int'(REG_PEER_SPAD) + 32) begin
      index = (offset - int'(REG_PEER_SPAD)) / 4;
      if (delivered) rnd_spad[y][index].push(bn_ref_model::payload_dword(tlp, 0));
      rnd_spad[y][index].loose = 1'b1;
    end else if (offset >= int'(REG_PEER_MSG) && offset < int'(REG_PEER_MSG) + 16) begin
      index = (offset - int'(REG_PEER_MSG)) / 4;
      if (delivered) begin
        rnd_msg[y][index].push(bn_ref_model::payload_dword(tlp, 0));
        rnd_event(y, VEC_MSG, 1'b0, null);
      end
      rnd_msg[y][index].loose = 1'b1;
    end else if (offset == int'(REG_PEER_DB_SET) && delivered) begin
      for (int i = 0; i < NUM_DOORBELLS; i++)
      if (bn_ref_model::payload_dword(tlp, 0) >> i & 1)
        rnd_event(y, 11'(env.model.side[y].vec_map[i]), 1'b0, null);
    end
  endfunction

  // Accept both outcomes of a TLP of side x that an event toward side v met: the one
  // predicted before the event and the one the event would give. Each of them adds its
  // error to the slack of the counters. Where both outcomes can be seen and the
  // specification allows only one of them, the pair is checked at the end.
  function void rnd_race_peer(int x, bn_pred pred, int unsigned kind);
    bn_pred alt;
    int v;
    bit delivered_before;
    v = 1 - x;
    if (!rnd_to_peer(pred.request)) return;
    alt = rnd_repredict(x, pred.request);
    if (alt.route == pred.route && alt.err_valid == pred.err_valid
        && (!alt.err_valid || alt.err_kind == pred.err_kind))
      return;
    if (rnd_trace)
      say($sformatf("event meets %s at side %0d: route %0d or %0d", pred.request.describe(), x,
                    pred.route, alt.route));
    pred.optional = 1'b1;
    if (pred.err_valid && pred.err_kind_known) rnd_slack[x][int'(pred.err_kind)]++;
    alt.optional = 1'b1;

    // A register read answered later may return any value its register held since the send
    alt.hist = pred.hist;
    alt.hist_floor = pred.hist_floor;
    alt.data_any = pred.data_any;
    env.sb.add(alt);
    rnd_raced.push_back(pred);
    rnd_raced_alt.push_back(alt);
    rnd_raced_cycle.push_back(env.ctrl[x].cycle);
    rnd_raced_kind.push_back(kind);
    rnd_raced_release.push_back(0);
    rnd_raced_settled.push_back(0);
    if (alt.err_valid && alt.err_kind_known) rnd_slack[x][int'(alt.err_kind)]++;
    rnd_note(x, "TLP with two outcomes at an event");

    // A write to the peer region reached the registers in one of the outcomes only
    delivered_before = pred.route == ROUTE_INT;
    if (pred.request.cls() == CLS_P && (delivered_before || alt.route == ROUTE_INT)) begin
      rnd_loosen(v, pred.request, alt.route == ROUTE_INT);
      if (delivered_before) rnd_uncertain(v, pred);
    end

    // A write lost at the egress of a down link is counted there, a refused one here
    if (kind == RND_DOWN && pred.route == ROUTE_FWD && pred.request.cls() == CLS_P)
      rnd_watch_racy[v].push_back(pred);

    // Forwarded or refused, never both and never neither, where both can be seen. A
    // forwarded request toward a down link or into a reset can be lost, so only the
    // return of the link and reads of the peer registers are paired.
    if (rnd_observable(pred) && rnd_observable(alt)
        && (kind == RND_UP || kind == RND_DOWN && pred.route == ROUTE_INT)) begin
      rnd_pair_fwd.push_back(kind == RND_UP ? alt : pred);
      rnd_pair_drop.push_back(kind == RND_UP ? pred : alt);
    end
  endfunction

  // A completion taken at v as its link goes down may meet its tag already flushed
  function void rnd_race_own(int v, bn_pred pred, int unsigned kind);
    bn_pred late;
    if (kind != RND_DOWN || !pred.request.is_cpl() || pred.route != ROUTE_FWD) return;
    late = new();
    late.ingress = v;
    late.request = pred.request;
    late.route = ROUTE_DROP;
    late.err_valid = 1'b1;
    late.err_kind = ERR_UNEXP_CPL;
    late.optional = 1'b1;
    env.sb.add(late);
    rnd_slack[v][int'(ERR_UNEXP_CPL)]++;
    rnd_note(v, "completion with two outcomes at an event");
  endfunction

  // Outcomes left open for the TLPs of side x that were not yet taken or taken just before
  // an event of side v
  function void rnd_race(int x, int v, int unsigned kind);
    int unsigned untracked;
    string first_unknown;
    rnd_event_last[x] = env.ctrl[x].cycle;
    untracked = 0;
    first_unknown = "";
    // The queue of a reset side itself is classified again after the reset
    foreach (env.ctrl[x].rx_queue[i]) begin
      if (x != v && rnd_to_peer(env.ctrl[x].rx_queue[i])
          && rnd_pred_of(x, env.ctrl[x].rx_queue[i]) == null) begin
        if (untracked == 0) first_unknown = env.ctrl[x].rx_queue[i].describe();
        untracked++;
      end
    end
    env.check(untracked == 0, $sformatf(
              "side %0d knows the prediction of each of the %0d TLPs queued at an event (%0d unknown %s)",
              x, env.ctrl[x].rx_queue.size(), untracked, first_unknown));
    foreach (rnd_recent[x][i]) begin
      if (rnd_recent[x][i].request.t_enter != 0
          && rnd_recent[x][i].request.enter_cycle + RND_RACE < env.ctrl[x].cycle)
        continue;
      if (x == v) rnd_race_own(x, rnd_recent[x][i], kind);
      else rnd_race_peer(x, rnd_recent[x][i], kind);
    end
    rnd_recent[x].delete();
  endfunction

  // Reads of side o through side v, whose completions may now end unsuccessfully
  function void rnd_owe_reads(int o);
    foreach (rnd_busy[o][key]) begin
      if (rnd_busy[o][key] == 1) begin
        env.sb.owed[o][key] = 1'b1;
        if (env.sb.exp_cpl[o].exists(key))
          foreach (env.sb.exp_cpl[o][key][i])
          if (env.sb.exp_cpl[o][key][i].route == ROUTE_GEN_UR)
            env.sb.exp_cpl[o][key][i].optional = 1'b1;
      end
    end
  endfunction

  // Forget requester keys of side s whose reads may get no completion, and make their
  // completions optional. An owed completion that already waits in s's own domain can still
  // come when the other side is reset, so its key is kept owed and is not used again.
  function void rnd_forgive(int s, bit all_kinds, bit keep_owed = 1'b0);
    int unsigned keys[$];
    foreach (rnd_busy[s][key]) if (all_kinds || rnd_busy[s][key] != 3) keys.push_back(key);
    foreach (keys[k]) begin
      rnd_busy[s].delete(keys[k]);
      if (!keep_owed) env.sb.owed[s].delete(keys[k]);
      if (env.sb.exp_cpl[s].exists(keys[k]))
        foreach (env.sb.exp_cpl[s][keys[k]][i]) env.sb.exp_cpl[s][keys[k]][i].optional = 1'b1;
      rnd_note(s, "read forgiven");
    end
  endfunction

  // Reads of side v outstanding on the other link become orphaned
  function void rnd_orphan(int v);
    int o;
    o = 1 - v;
    foreach (env.model.read_by_tag[o][tag]) env.model.orphaned[o][tag] = 1'b1;
    env.model.read_by_tag[o].delete();
    foreach (env.sb.exp_np[o][i]) begin
      env.sb.exp_np[o][i].optional = 1'b1;
      env.sb.exp_np[o][i].orphan = 1'b1;
    end
  endfunction

  // Timeouts still to come at side v will not happen
  function void rnd_drop_timeouts(int v);
    foreach (env.sb.exp_err[v][i]) begin
      if (env.sb.exp_err[v][i].err_kind == ERR_CPL_TIMEOUT && !env.sb.exp_err[v][i].optional) begin
        env.sb.exp_err[v][i].optional = 1'b1;
        rnd_slack[v][int'(ERR_CPL_TIMEOUT)]++;
      end
    end
  endfunction

  function void rnd_link_event(int s, bit certain);
    rnd_event(s, 11'd33, certain, null);
  endfunction

  // Keep side s's returns of non-posted, and if asked posted, header credits pending, so that
  // those limits stop advancing until released. The hold ends after four ticks at most, because
  // a read that waits for credits with its tag granted times out from the seventh tick on.
  task rnd_hold_credits(int s, bit posted);
    int unsigned held;
    held = 0;
    while (rnd_credits_held[s] && held < 4 * rnd_tick) begin
      foreach (env.ctrl[s].cred_pending[i]) begin
        if (env.ctrl[s].cred_pending[i].kind == 2 || posted && env.ctrl[s].cred_pending[i].kind == 0)
          env.ctrl[s].cred_pending[i].due = env.ctrl[s].cycle + 4;
      end
      cycles(1, s);
      held++;
    end
    if (rnd_trace) say($sformatf("side %0d returns its held credits after %0d cycles", s, held));
    rnd_credits_held[s] = 1'b0;
  endtask

  // Release the held credits of side s after a number of its cycles
  task rnd_release_credits(int s, int unsigned delay);
    cycles(delay, s);
    rnd_credits_held[s] = 1'b0;
  endtask

  // Hold side o's header credits and fill the path toward it with reads of side v, so that
  // some of them are still queued, or wait at o's port, when v's link goes down
  task rnd_fill_toward(int v, bit posted);
    int o;
    int unsigned window;
    int unsigned count;
    string kinds;
    bn_tlp tlp;
    o = 1 - v;
    rnd_credits_held[o] = 1'b1;
    fork
      rnd_hold_credits(o, posted);
    join_none
    if (env.ctrl[o].cred_inf[2]) window = 0;
    else if (env.ctrl[o].cred_adv[2] > env.ctrl[o].cred_out[2])
      window = env.ctrl[o].cred_adv[2] - env.ctrl[o].cred_out[2];
    else window = 0;
    count = (window < 24 ? window : 24) + $urandom_range(2, 8);
    repeat (count) begin
      tlp = rnd_request(v, 1'b0, rnd_read_size(), 1'b0);
      void'(rnd_send(v, tlp, "read toward held credits at a down"));
    end
    if (posted) begin
      repeat ($urandom_range(2, 6)) begin
        tlp = rnd_request(v, 1'b1, rnd_write_size(), 1'b0);
        void'(rnd_send(v, tlp, "write toward held credits at a down"));
      end
    end
    kinds = posted ? "NP and P" : "NP";
    say($sformatf("side %s holds its %s header credits, side %s sends %0d reads for a window of %0d",
                  o == 0 ? "A" : "B", kinds, v == 0 ? "A" : "B", count, window));
    rnd_note(o, {kinds, " header credits held at a down of the other side"});
    cycles($urandom_range(50, 300), v);
  endtask

  // Clear side o's bus master enable for a while. Writes of the other side already toward o
  // may then be dropped at o's egress and counted there, and its reads toward o are refused.
  // The other side sends nothing new meanwhile, so only TLPs taken before it are met.
  task rnd_bme_pulse(int o);
    int v;
    v = 1 - o;
    foreach (env.sb.exp_p[o][i]) begin
      if (env.sb.exp_p[o][i].ingress != v || env.sb.exp_p[o][i].optional) continue;
      env.sb.exp_p[o][i].optional = 1'b1;
      rnd_watch_p[o].push_back(env.sb.exp_p[o][i]);
    end
    say($sformatf("side %s clears its bus master enable", o == 0 ? "A" : "B"));
    env.model.side[o].cfg.bus_master_en = 1'b0;
    env.drive_cfg(o);

    // A TLP of the other side behind a dropped write need not wait for it, and which writes
    // are dropped is not known until the end
    env.sb.delivered_p[v] = env.model.p_count[v];
    cycles($urandom_range(20, 300), o);
    env.model.side[o].cfg.bus_master_en = 1'b1;
    env.drive_cfg(o);
    env.sb.delivered_p[v] = env.model.p_count[v];
    rnd_note(o, "bus master enable cleared after the other side's link returned");
  endtask

  // Link of side v down with TLPs queued at both receive ports, then back with TLPs
  // queued toward it. The controller of the down link finishes the TLP whose first beat was
  // taken and discards every TLP it had not started, as its transaction layer does when the
  // link goes down, and starts no TLP until the link is back. The other side keeps its queue,
  // whose TLPs take the outcome of the cycle in which they are taken.
  task rnd_link_down(int v);
    bit ready;
    int o;
    int unsigned raced_first;
    int unsigned waited;
    bn_tlp given_up[$];
    bit held;
    int unsigned release_at;
    int unsigned unsent;
    o = 1 - v;
    say($sformatf("link of side %s goes down", v == 0 ? "A" : "B"));
    rnd_approach(v, ready);
    if (!ready) begin
      rnd_resume();
      rnd_note(v, "event skipped");
      return;
    end

    // Now and then the other side's header credit limits stop advancing around the down
    held = $urandom_range(9) < 6;
    release_at = $urandom_range(2);
    if (held) rnd_fill_toward(v, $urandom_range(9) < 4);
    rnd_park(o);
    rnd_burst(o, 1'b1, 10, 300);
    rnd_burst(v, 1'b0, 4, 0);
    rnd_meet(v);
    if (env.ctrl[v].rx_presenting && env.ctrl[v].rx_beat == 0) begin
      given_up.push_back(env.ctrl[v].rx_cur);
      env.ctrl[v].abort_rx();
    end
    foreach (env.ctrl[v].rx_queue[i]) given_up.push_back(env.ctrl[v].rx_queue[i]);
    env.ctrl[v].rx_queue.delete();
    foreach (given_up[i]) rnd_withdraw(v, given_up[i]);
    say($sformatf("link down meets %0d open expectations, %0d TLPs discarded at side %0d, %s, %s",
                  env.sb.pending(), given_up.size(), v, rnd_port_state(0), rnd_port_state(1)));

    // Count the reads of v that the bridge took and has not yet sent at o's port
    unsent = 0;
    foreach (env.sb.exp_np[o][i])
    if (env.sb.exp_np[o][i].ingress == v && env.sb.exp_np[o][i].request.t_enter != 0) unsent++;
    say($sformatf("%0d reads of side %s taken and not yet sent at side %s as the link goes down",
                  unsent, v == 0 ? "A" : "B", o == 0 ? "A" : "B"));
    if (unsent > 0) rnd_note(v, "link down with reads taken and not yet sent at the other side");
    env.model.side[v].link = LINK_DOWN;
    env.ctrl[v].set_link(LINK_DOWN);
    rnd_link_lost[v] = 1'b1;
    env.model.read_by_tag[v].delete();
    env.model.orphaned[v].delete();
    raced_first = rnd_raced.size();
    foreach (env.sb.exp_p[v][i]) rnd_watch_p[v].push_back(env.sb.exp_p[v][i]);
    env.sb.make_optional(v, 1'b1, 1'b1, 1'b1, 1'b0);
    rnd_owe_reads(o);
    rnd_drop_timeouts(v);
    rnd_forgive(v, 1'b1);
    rnd_orphan(v);
    rnd_race(o, v, RND_DOWN);
    rnd_race(v, v, RND_DOWN);
    env.sb.delivered_p[o] = env.model.p_count[o];
    rnd_link_event(o, 1'b1);

    if (held && release_at == 0) begin
      fork
        rnd_release_credits(o, $urandom_range(20, 300));
      join_none
    end

    // Let the other side run against the down link
    cycles(80, o);
    rnd_hold[o] = 1'b0;
    cycles($urandom_range(300, 1500), v);

    // Bring the link back while the other side has a queue of TLPs toward it, once the
    // TLPs that met the link going down have been taken
    waited = 0;
    while (rnd_raced_waiting(raced_first) && waited < 8000) begin
      cycles(1, o);
      waited++;
    end
    env.check(!rnd_raced_waiting(raced_first), $sformatf(
              "side %0d took the TLPs that met the link going down within %0d cycles", o, waited));
    rnd_park(o);
    rnd_burst(o, 1'b1, 10, 300);
    rnd_meet(o);
    say($sformatf("link up meets %0d open expectations, %s", env.sb.pending(), rnd_port_state(o)));
    env.model.side[v].link = LINK_L0;
    env.ctrl[v].set_link(LINK_L0);
    rnd_link_lost[v] = 1'b0;
    rnd_race(o, v, RND_UP);
    rnd_race(v, v, RND_UP);
    rnd_link_event(o, 1'b1);
    if (held && release_at != 0) begin
      fork
        rnd_release_credits(o, release_at == 1 ? $urandom_range(0, 20) : $urandom_range(20, 400));
      join_none
    end

    // Sometimes the other side's bus master enable is cleared shortly after the return
    if ($urandom_range(9) < 4) begin
      cycles($urandom_range(1, 40), o);
      rnd_bme_pulse(o);
    end
    cycles(80, o);
    rnd_resume();
    rnd_note(v, "link down");
  endtask

  // Reason a sleeping side may still get work, empty when the testbench knows of none. Work
  // already inside the bridge keeps the side busy, so only work still to come is looked for:
  // TLPs at either receive port, completions planned within the horizon of a check, and an
  // MSI-X request of v pending or due at the end of its hold-off.
  function string rnd_sleep_busy(int v);
    int unsigned last;
    real period;
    realtime horizon;
    period = env.ctrl[0].period_ns > env.ctrl[1].period_ns ? env.ctrl[0].period_ns
                                                           : env.ctrl[1].period_ns;
    horizon = $realtime + real'(RND_SLEEP_QUIET + RND_SLEEP_ANSWER + 16) * period;
    if (env.ctrl[v].link != LINK_L1) return "link left L1";
    if (env.ctrl[v].vif.wake) return "wake high";
    if (!env.ctrl[0].rx_idle() || !env.ctrl[1].rx_idle()) return "a receive queue holds TLPs";
    if (env.held_reads[0].size() + env.held_reads[1].size() != 0) return "reads to answer";
    for (int s = 0; s < 2; s++)
    if (rnd_cpls[s].size() > 0 && rnd_cpls[s][0].due <= horizon)
      return $sformatf("completion of kind %0d planned at side %0d in %.0f ns", rnd_cpls[s][0].kind,
                       s, rnd_cpls[s][0].due - $realtime);
    if (rnd_open() != 0) return $sformatf("%0d TLPs expected", rnd_open());
    if (env.ctrl[v].vif.msix_valid) return "MSI-X request pending";
    last = env.ctrl[v].msix_log.size() > 0 ? env.ctrl[v].msix_log[$].cycle : 0;
    if (env.ctrl[v].msix_log.size() > 0
        && env.ctrl[v].cycle <= last + env.model.side[v].coalesce + 16)
      return "MSI-X hold-off";
    return "";
  endfunction

  // Own-register accesses of the other side during a sleep. They start only after
  // RND_SLEEP_QUIET cycles without known work toward v, so only they could raise its wake.
  task rnd_sleep_own(int v);
    int o;
    int unsigned quiet;
    int unsigned waited;
    int unsigned count;
    int unsigned woken;
    int first_wake;
    int unsigned left;
    string reason;
    o = 1 - v;

    // Wait for a quiet stretch
    quiet = 0;
    waited = 0;
    reason = rnd_sleep_busy(v);
    while (quiet < RND_SLEEP_QUIET && waited < 800 && env.ctrl[v].link == LINK_L1) begin
      cycles(1, v);
      waited++;
      reason = rnd_sleep_busy(v);
      quiet = reason == "" ? quiet + 1 : 0;
    end
    if (quiet < RND_SLEEP_QUIET) begin
      say($sformatf("side %s sleeps, own-register accesses of side %s not made: %s",
                    v == 0 ? "A" : "B", o == 0 ? "A" : "B", reason));
      rnd_note(v, "sleep without own-register accesses of the other side");
      return;
    end

    // Send the accesses and watch the wake
    count = $urandom_range(2, 6);
    say($sformatf("side %s sleeps, side %s makes %0d accesses of its own registers",
                  v == 0 ? "A" : "B", o == 0 ? "A" : "B", count));
    repeat (count) rnd_local(o);
    woken = 0;
    first_wake = -1;
    left = 0;
    quiet = 0;
    waited = 0;
    while (quiet < RND_SLEEP_QUIET && waited < RND_SLEEP_ANSWER + RND_SLEEP_QUIET) begin
      cycles(1, v);
      waited++;
      if (env.ctrl[v].vif.wake) begin
        if (woken == 0) first_wake = waited;
        woken++;
      end
      if (env.ctrl[v].link != LINK_L1) left++;
      quiet = (env.ctrl[o].rx_idle() && rnd_open() == 0) ? quiet + 1 : 0;
    end
    env.check(woken == 0 && left == 0 && quiet >= RND_SLEEP_QUIET, $sformatf(
              "side %0d kept its wake low and its link in L1 through %0d own-register accesses of side %0d (wake high in %0d of %0d cycles, first at %0d, answered %0b)",
              v, count, o, woken, waited, first_wake, quiet >= RND_SLEEP_QUIET));
    rnd_note(v, "sleep with own-register accesses of the other side");
  endtask

  // L1 entry while traffic pauses, then wake by new traffic
  task rnd_l1(int v);
    int unsigned waited;
    bit entered;
    say($sformatf("side %s may enter L1", v == 0 ? "A" : "B"));
    rnd_hold = '{1, 1};
    env.ctrl[v].l1_enable = 1'b1;
    waited = 0;
    while (env.ctrl[v].link != LINK_L1 && waited < 16 * rnd_tick) begin
      cycles(1, v);
      waited++;
    end
    entered = env.ctrl[v].link == LINK_L1;
    if (entered) rnd_sleep_own(v);
    if (entered) cycles($urandom_range(50, 400), v);
    rnd_hold = '{0, 0};
    waited = 0;
    while (env.ctrl[v].link != LINK_L0 && waited < 4000) begin
      cycles(1, v);
      waited++;
    end
    env.ctrl[v].l1_enable = 1'b0;
    env.check(entered && env.ctrl[v].link == LINK_L0, $sformatf(
              "side %0d %s L1 and is back in L0 %0d cycles after traffic resumed", v, entered ?
                  "entered" : "did not enter", waited));
    rnd_note(v, entered ? "L1 entered" : "L1 not reached");
  endtask

  // Per-side settings of the random run
  task rnd_configure_side(int s);
    int unsigned seg_bytes;
    seg_bytes = 1 << env.model.seg_log2(s);
    env.set_seg(s, 1, 64'h1_0000_0000 - off(seg_bytes / 2), 1'b1);
    if (s == 1) env.reg_write(s, REG_BAR2_XLAT_HI, 32'h0000_0003);
    for (int i = 8; i < 12; i++) env.reg_write(s, REG_VEC_MAP + 13'(4 * i), RND_SHARED_VEC);
    env.reg_write(s, REG_COALESCE, rnd_pick('{0, 64, 300}));
    env.reg_write(s, REG_CPL_TIMEOUT, rnd_tick);
    env.reg_write(s, REG_L1_HYST, rnd_hysteresis());
    env.reg_write(s, REG_ERR_STATUS, 32'h1);
    for (int i = 0; i < 6; i++) env.reg_write(s, REG_CNT_UR + 13'(4 * i), 0);
    for (int i = 0; i < NUM_SPADS; i++) env.reg_write(s, REG_SPAD + 13'(4 * i), 0);
  endtask

  // Reset of side v alone with TLPs at both receive ports, and accesses waiting as it ends.
  // The controller of v gives up the TLP it presents, which is then lost whole.
  task rnd_reset(int v);
    int o;
    bn_tlp tlp;
    bn_tlp aborted;
    bn_tlp queued[$];
    int unsigned raced_first;
    int unsigned offset;
    bn_pred fwd;
    bn_pred drop;
    int unsigned waited;
    int unsigned taken;
    bit ready;
    o = 1 - v;
    say($sformatf("reset of side %s", v == 0 ? "A" : "B"));
    rnd_approach(v, ready);
    if (!ready) begin
      rnd_resume();
      rnd_note(v, "event skipped");
      return;
    end
    rnd_park(o);
    rnd_burst(o, 1'b1, 10, 8 * int'(env.model.side[v].cpl_timeout_reset) + 400);
    rnd_burst(v, 1'b0, 4, 0);
    rnd_meet(v);
    say($sformatf("reset meets %0d open expectations, %s, %s", env.sb.pending(),
                  rnd_port_state(0), rnd_port_state(1)));

    // Everything toward v and inside both crossings may be lost
    rnd_link_lost[v] = 1'b1;
    env.model.read_by_tag[v].delete();
    env.model.orphaned[v].delete();
    env.sb.make_optional(v, 1'b1, 1'b1, 1'b1, 1'b1);
    env.sb.make_optional(o, 1'b1, 1'b1, 1'b0, 1'b0);
    rnd_forgive(o, 1'b0, 1'b1);
    rnd_forgive(v, 1'b1);
    rnd_orphan(v);
    env.sb.delivered_p = env.model.p_count;

    aborted = env.ctrl[v].rx_presenting ? env.ctrl[v].rx_cur : null;
    env.ctrl[v].vif.rst_n = 1'b0;
    env.ctrl[v].abort_rx();
    if (aborted != null) rnd_withdraw(v, aborted);

    // The controller keeps its queue through the reset of the bridge alone, and presents it
    // to the bridge as reset
    queued = env.ctrl[v].rx_queue;
    foreach (queued[i]) rnd_withdraw(v, queued[i], 1'b0);
    env.model.side[v].reset();
    env.model.side[v].in_reset = 1'b1;
    rnd_short_timeout[v] = 1'b1;
    raced_first = rnd_raced.size();
    rnd_race(o, v, RND_RESET);
    rnd_race(v, v, RND_RESET);
    foreach (env.ctrl[v].cred_out[i]) begin
      env.ctrl[v].cred_out[i] = 0;
      env.ctrl[v].cred_returned[i] = 0;
    end
    env.ctrl[v].cred_pending.delete();
    for (int i = 0; i < NUM_SPADS; i++) begin
      rnd_spad[v][i] = new(0);
      if (i >= 4) rnd_spad[o][i].loose = 1'b1;
    end
    for (int i = 0; i < NUM_MSGS; i++) begin
      rnd_msg[v][i] = new(0);
      rnd_msg[o][i].loose = 1'b1;
    end
    rnd_possible[v].delete();
    rnd_certain_cycle[v].delete();
    rnd_certain_cause[v].delete();
    rnd_certain_first[v].delete();
    rnd_certain_count[v].delete();
    rnd_before[v].delete();

    // Peer reads from o still queued read v's scratchpads as reset, and peer writes from o
    // may reach v's registers after the reset, before or after v's configuration maps
    // doorbells 8 to 11 to the shared vector
    for (int i = raced_first; i < rnd_raced.size(); i++) begin
      if (rnd_raced[i].request.cls() == CLS_NP && rnd_raced[i].route == ROUTE_INT
          && rnd_raced[i].hist != null) begin
        offset = int'(rnd_raced[i].request.addr() & 64'h1fff);
        if (offset >= int'(REG_PEER_SPAD) && offset < int'(REG_PEER_SPAD) + 32) begin
          rnd_raced[i].hist = rnd_spad[v][(offset - int'(REG_PEER_SPAD)) / 4];
          rnd_raced[i].hist_floor = 0;
        end
      end
      if (rnd_raced[i].request.cls() != CLS_P || rnd_raced[i].route != ROUTE_INT) continue;
      rnd_loosen(v, rnd_raced[i].request, 1'b1);
      if ((rnd_raced[i].request.addr() & 64'h1fff) == 64'(REG_PEER_DB_SET)
          && (bn_ref_model::payload_dword(rnd_raced[i].request, 0) & 32'h0f00) != 0)
        rnd_maybe(v, int'(RND_SHARED_VEC));
    end

    // Doorbells and messages from v inside the crossing toward o may be lost
    rnd_all_uncertain(o);
    rnd_link_event(o, 1'b1);

    // Stop v's clock for part of its reset, timed on the other side's clock
    if (rnd_stop_clock) begin
      cycles($urandom_range(0, 20), v);
      env.ctrl[v].vif.clk_run = 1'b0;
      cycles($urandom_range(1, 600), o);
      env.ctrl[v].vif.clk_run = 1'b1;
      rnd_note(v, "clock stopped in reset");
    end
    cycles($urandom_range(10, 300), v);

    // Accesses presented as the reset ends, at v a register read and a write that
    // finds forwarding off, at o a write that may be dropped or forwarded
    rnd_msix_base[v] = env.ctrl[v].msix_log.size();
    for (int k = 0; k < 8; k++) begin
      rnd_err_base[v][k] = env.sb.err_events[v][k];
      rnd_slack[v][k] = 0;
    end
    rnd_watch_p[v].delete();
    rnd_watch_racy[v].delete();
    rnd_cut_base[v] = env.ctrl[v].tx_cut;
    foreach (queued[i]) void'(rnd_expect(v, queued[i], "TLP queued through a reset"));
    void'(rnd_reg_read(v, REG_ID));
    tlp = rnd_request(v, 1'b1, rnd_write_size(), 1'b0);
    void'(rnd_send(v, tlp, "write"));

    // Restore the completion timeout ahead of the rest of the configuration, because the
    // completions for reads issued on v's link queue behind it at v's controller
    env.reg_write(v, REG_CPL_TIMEOUT, rnd_tick);
    taken = env.ctrl[v].rx_taken;
    env.ctrl[v].vif.rst_n = 1'b1;
    waited = 0;
    while (env.ctrl[v].vif.rst) begin
      cycles(1, v);
      waited++;
    end
    tlp = rnd_request(o, 1'b1, rnd_write_size(), 1'b0);
    tlp.set_ep(1'b0);
    drop = env.model.predict(o, tlp);
    env.model.side[v].in_reset = 1'b0;
    fwd = env.model.predict(o, tlp);
    env.model.side[v].in_reset = 1'b1;
    if (drop.err_kind == ERR_PEER_DROP && fwd.route == ROUTE_FWD) begin
      drop.optional = 1'b1;
      fwd.optional = 1'b1;
      rnd_pair_fwd.push_back(fwd);
      rnd_pair_drop.push_back(drop);
      env.sb.add(fwd);
      rnd_slack[o][int'(ERR_PEER_DROP)]++;
    end
    env.sb.add(drop);
    env.ctrl[o].send(tlp);
    rnd_note(o, "write at the reset end");
    env.model.side[v].in_reset = 1'b0;
    rnd_link_lost[v] = 1'b0;
    rnd_link_event(v, 1'b0);
    rnd_link_event(o, 1'b1);

    // Wait for the handshake and quiet period, then configure v again
    waited = 0;
    while (env.ctrl[v].rx_taken < taken + queued.size() + 2 && waited < 2000) begin
      cycles(1, v);
      waited++;
    end
    env.check(env.ctrl[v].rx_taken >= taken + queued.size() + 2, $sformatf(
              "side %0d took the %0d TLPs waiting at its reset end %0d cycles after release", v,
              queued.size() + 2, waited));
    cycles(100, v);
    env.configure(v);
    rnd_configure_side(v);

    // Times from which the requests that met the reset have a single outcome
    for (int i = raced_first; i < rnd_raced.size(); i++) begin
      rnd_raced_release[i] = env.model.side[v].release_time;
      rnd_raced_settled[i] = env.model.side[v].release_time
          + real'(RND_HANDSHAKE) * env.ctrl[o].period_ns;
      if (rnd_raced[i].request.cls() == CLS_NP && rnd_raced[i].request.bar != BAR_0
          && env.model.quarantine_end(o) > rnd_raced_settled[i])
        rnd_raced_settled[i] = env.model.quarantine_end(o)
            + 2.0 * real'(bn_ref_model::QUARANTINE_MARGIN) * (env.ctrl[0].period_ns + env.ctrl[1].period_ns);
    end

    // The configuration clears the counters after the first accesses were counted,
    // whose errors may still have raised the error vector
    env.drain(2000);
    for (int k = 0; k < 8; k++)
    if (env.sb.err_events[v][k] > rnd_err_base[v][k])
      rnd_possible[v][int'(RND_ERR_VEC)] = (rnd_possible[v].exists(int'(RND_ERR_VEC)) ?
          rnd_possible[v][int'(RND_ERR_VEC)] : 0) + env.sb.err_events[v][k] - rnd_err_base[v][k];
    for (int k = 0; k < 8; k++) begin
      rnd_err_base[v][k] = env.sb.err_events[v][k];
      rnd_slack[v][k] = 0;
    end
    if (rnd_trace) say($sformatf("error counts of side %0d start again", v));
    while (env.model.quarantine_state(o) != QUARANTINE_OFF) cycles(1, o);

    // Let v take its configuration before the traffic resumes, so that no peer write from o
    // reaches a scratchpad ahead of the configuration's write to it
    waited = 0;
    while (!env.ctrl[v].rx_idle() && waited < 8000) begin
      cycles(1, v);
      waited++;
    end
    env.check(env.ctrl[v].rx_idle(), $sformatf("side %0d took its configuration after its reset", v));
    rnd_short_timeout[v] = 1'b0;

    // The write at the reset end may have been dropped, so later requests need not wait for it
    env.sb.delivered_p = env.model.p_count;
    rnd_resume();
    rnd_note(v, "reset");
  endtask

  // Link events and resets at random points of the run
  task rnd_events();
    string names[6] = '{"l1 A", "l1 B", "down A", "down B", "reset A", "reset B"};
    int unsigned order[$] = '{0, 1, 2, 3, 4, 5};
    if (!rnd_resets) order = '{0, 1, 2, 3};
    order.shuffle();
    foreach (order[i]) begin
      cycles($urandom_range(rnd_cycles / 14, rnd_cycles / 10));
      rnd_events_on = 1'b1;
      for (int s = 0; s < 2; s++) rnd_calm(s);
      case (order[i] / 2)
        0: rnd_l1(order[i] % 2);
        1: rnd_link_down(order[i] % 2);
        default: rnd_reset(order[i] % 2);
      endcase
      rnd_events_on = 1'b0;
      rnd_events_done[names[order[i]]] = 1;
    end
    rnd_events_left = 1'b0;
  endtask

  // Windows above 4 GB and across it, shared vectors, coalescing, credits and the timeout
  task rnd_configure();
    for (int s = 0; s < 2; s++) begin
      rnd_configure_side(s);
      env.ctrl[s].cred_adv[0] = rnd_pick('{4, 8, 32});
      env.ctrl[s].cred_adv[1] = rnd_pick('{64, 96, 256});
      env.ctrl[s].cred_adv[2] = rnd_pick('{2, 6, 32});
      if ($urandom_range(1) == 0) begin
        env.ctrl[s].cred_inf[4] = 1'b0;
        env.ctrl[s].cred_inf[5] = 1'b0;
        env.ctrl[s].cred_adv[4] = 16;
        env.ctrl[s].cred_adv[5] = 256;
      end

      // Fewest credits that still pass the largest TLP of each class
      if (rnd_stress) begin
        env.ctrl[s].cred_adv = '{2, 40, 2, 64, 2, 40};
        env.ctrl[s].cred_inf = '{0, 0, 0, 0, 0, 0};
      end
    end
    env.drain();
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < NUM_SPADS; i++) rnd_spad[s][i] = new(0);
      for (int i = 0; i < NUM_MSGS; i++) rnd_msg[s][i] = new(env.model.side[s].msg_in[i]);
      rnd_msix_base[s] = env.ctrl[s].msix_log.size();
      rnd_recent[s].delete();
      rnd_watch_racy[s].delete();
      rnd_before[s].delete();
      rnd_parked[s] = 1'b1;
      rnd_event_last[s] = 0;
      for (int k = 0; k < 8; k++) rnd_err_base[s][k] = env.sb.err_events[s][k];
      rnd_busy[s].delete();
      env.sb.done_keys[s].delete();
      env.completer_on[s] = 1'b0;
      rnd_lost_reports[s] = 0;
      rnd_watch_p[s].delete();
      rnd_cut_base[s] = env.ctrl[s].tx_cut;
      for (int k = 0; k < 8; k++) rnd_slack[s][k] = 0;
    end
    rnd_hold = '{0, 0};
    rnd_lulls = 0;
    rnd_link_lost = '{0, 0};
    rnd_credits_held = '{0, 0};
    rnd_short_timeout = '{0, 0};
    rnd_events_on = 1'b0;
  endtask

  // Expectations that must still be met, leaving out error reports, which may be lost to a
  // full report queue, and the outcomes that an event may have taken away
  function int unsigned rnd_open();
    int unsigned count;
    count = 0;
    for (int s = 0; s < 2; s++) begin
      foreach (env.sb.exp_p[s][i]) count += !env.sb.exp_p[s][i].optional;
      foreach (env.sb.exp_np[s][i]) count += !env.sb.exp_np[s][i].optional;
      foreach (env.sb.exp_cpl[s][key])
      foreach (env.sb.exp_cpl[s][key][i]) count += !env.sb.exp_cpl[s][key][i].optional;
    end
    return count;
  endfunction

  // Wait until every expectation that must be met is met, and for at least min_cycles
  task rnd_drain(int unsigned max_cycles, int unsigned min_cycles = 0);
    int unsigned quiet;
    int unsigned waited;
    quiet  = 0;
    waited = 0;
    while ((quiet < 50 || waited < min_cycles) && waited < max_cycles) begin
      cycles(1);
      waited++;
      if (rnd_open() == 0 && env.ctrl[0].rx_idle() && env.ctrl[1].rx_idle() && rnd_cpls[0].size() == 0
          && rnd_cpls[1].size() == 0 && env.held_reads[0].size() == 0
          && env.held_reads[1].size() == 0)
        quiet++;
      else quiet = 0;
    end
    cycles(400);
    say($sformatf("drained after %0d cycles", waited));
  endtask

  // Error reports lost to a full queue must show in ERR_STATUS.OVERFLOW
  task rnd_check_reports();
    bn_pred pred;
    logic [31:0] status;
    for (int s = 0; s < 2; s++) begin
      pred = rnd_reg_read(s, REG_ERR_STATUS);
      pred.data_any = 1'b1;
      rnd_drain(4000);
      status = env.last_reg_value(s);
      rnd_lost_reports[s] = env.sb.exp_err[s].size();
      foreach (env.sb.exp_err[s][i])
      if (i < 8)
        say($sformatf(
            "side %0d error report type %0d not seen for %s",
            s,
            env.sb.exp_err[s][i].err_kind,
            env.sb.exp_err[s][i].request.describe()
            ));
      if (rnd_lost_reports[s] > 0) begin
        env.check(status[0] == 1'b1, $sformatf(
                  "side %0d lost %0d error reports and ERR_STATUS.OVERFLOW reads %0d",
                  s,
                  rnd_lost_reports[s],
                  status[0]
                  ));
        env.sb.exp_err[s].delete();
      end
    end
  endtask

  // Counters against the events the model predicted, within the events left open
  task rnd_check_counters();
    int unsigned high;
    int unsigned low;
    int unsigned value;
    int unsigned lost;
    int unsigned racy;
    int unsigned cut;
    bn_pred pred;
    bn_err_e kinds[6] = '{ERR_UR, ERR_MALFORMED, ERR_POISONED, ERR_PEER_DROP, ERR_UNEXP_CPL,
                          ERR_CPL_TIMEOUT};
    logic [12:0] offsets[6] = '{REG_CNT_UR, REG_CNT_MALFORMED, REG_CNT_POISONED,
                                REG_CNT_PEER_DROP, REG_CNT_UNEXP_CPL, REG_CNT_TIMEOUT};
    for (int s = 0; s < 2; s++) begin
      lost = 0;
      foreach (rnd_watch_p[s][i]) lost += rnd_watch_p[s][i].lost;

      // A write that an event may have refused at the other side need not be counted here
      racy = 0;
      foreach (rnd_watch_racy[s][i]) racy += rnd_watch_racy[s][i].lost;
      cut = env.ctrl[s].tx_cut - rnd_cut_base[s];
      for (int k = 0; k < 6; k++) begin
        high = env.sb.err_events[s][int'(kinds[k])] - rnd_err_base[s][int'(kinds[k])];
        low = high > rnd_slack[s][int'(kinds[k])] ? high - rnd_slack[s][int'(kinds[k])] : 0;
        if (kinds[k] == ERR_PEER_DROP) begin
          high += lost;
          low  += (lost > cut + racy) ? lost - cut - racy : 0;
        end
        pred = rnd_reg_read(s, offsets[k]);
        pred.data_any = 1'b1;
        rnd_drain(2000);
        value = env.last_reg_value(s);
        env.check(value >= low && value <= high, $sformatf(
                  "side %0d counter at 0x%03x reads %0d for %0d to %0d events", s, offsets[k],
                  value, low, high));
      end
    end
  endtask

  // Last value written, or any since the last settled one where writes were lost
  function void rnd_final_read(int s, logic [12:0] offset, bn_value_hist hist);
    bn_pred pred;
    pred = rnd_reg_read(s, offset);
    pred.hist = hist;
    pred.hist_floor = hist.last();
  endfunction

  // Every register the run changed, read back once nothing is in flight
  task rnd_check_registers();
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < NUM_SPADS; i++) rnd_final_read(s, REG_SPAD + 13'(4 * i), rnd_spad[s][i]);
      for (int i = 0; i < NUM_MSGS; i++) rnd_final_read(s, REG_MSG_IN + 13'(4 * i), rnd_msg[s][i]);
      void'(rnd_reg_read(s, REG_DB_MASK));
      void'(rnd_reg_read(s, REG_CTRL));
      void'(rnd_reg_read(s, REG_BAR2_LIMIT));
      void'(rnd_reg_read(s, REG_STATUS));
      for (int i = 0; i < env.model.num_segs; i++)
      void'(rnd_reg_read(s, REG_SEG_TABLE + 13'(8 * i), 2));
      for (int i = 0; i < env.model.num_rids; i++)
      void'(rnd_reg_read(s, REG_RID_TABLE + 13'(4 * i)));
    end
    rnd_drain(8000);
  endtask

  // Certain events of a vector at side s, counting error events as one
  function int unsigned rnd_certain_of(int s, int unsigned vector);
    int unsigned count;
    count = rnd_certain_cycle[s].exists(vector) ? rnd_certain_cycle[s][vector].size() : 0;
    if (vector == int'(RND_ERR_VEC)) count += rnd_err_certain[s];
    return count;
  endfunction

  // MSI-X requests against the events: none without an event, and one after each certain
  // event that follows every forwarded write expected before that event and taken
  function void rnd_check_msix();
    int unsigned requests[int unsigned];
    int unsigned bound;
    int unsigned errors;
    int unsigned slack;
    int unsigned v;
    int unsigned need;
    int unsigned first;
    int unsigned ordered;
    int unsigned ordered_across;
    int unsigned events;
    int unsigned missed;
    bit after;
    for (int s = 0; s < 2; s++) begin
      requests.delete();
      events = 0;
      ordered = 0;
      ordered_across = 0;
      for (int i = rnd_msix_base[s]; i < env.ctrl[s].msix_log.size(); i++) begin
        v = int'(env.ctrl[s].msix_log[i].vector);
        requests[v] = requests.exists(v) ? requests[v] + 1 : 1;
      end

      // Events left open by link events and resets may add requests but need none
      errors = 0;
      slack = 0;
      for (int k = 0; k < 8; k++) begin
        errors += env.sb.err_events[s][k] - rnd_err_base[s][k];
        slack += rnd_slack[s][k];
      end
      rnd_err_certain[s] = errors > slack ? errors - slack : 0;
      if (slack > 0) rnd_maybe(s, int'(RND_ERR_VEC), slack);
      foreach (requests[vector]) begin
        bound = (rnd_possible[s].exists(vector) ? rnd_possible[s][vector] : 0)
            + rnd_certain_of(s, vector);
        env.check(requests[vector] <= bound, $sformatf(
                  "side %0d vector %0d: %0d requests for at most %0d events",
                  s,
                  vector,
                  requests[vector],
                  bound
                  ));
      end
      if (rnd_err_certain[s] > 0)
        env.check(requests.exists(int'(RND_ERR_VEC)), $sformatf(
                  "side %0d error vector requested for %0d error events", s, rnd_err_certain[s]));

      // Each certain event needs a later request that follows every posted TLP taken at s
      // from those expected before the event, whatever events came in between
      foreach (rnd_certain_cycle[s][vector]) begin
        missed = 0;
        for (int k = 0; k < rnd_certain_cycle[s][vector].size(); k++) begin
          need = 0;
          first = rnd_certain_first[s][vector][k];
          for (int i = first; i < first + rnd_certain_count[s][vector][k]; i++)
          if (rnd_before[s][i].taken_index > need) need = rnd_before[s][i].taken_index;
          events++;
          if (need > 0) begin
            ordered++;
            if (rnd_certain_cycle[s][vector][k] < rnd_event_last[s]) ordered_across++;
          end
          after = 1'b0;
          for (int i = rnd_msix_base[s]; i < env.ctrl[s].msix_log.size() && !after; i++) begin
            if (int'(env.ctrl[s].msix_log[i].vector) == vector
                && env.ctrl[s].msix_log[i].cycle > rnd_certain_cycle[s][vector][k]
                && env.ctrl[s].msix_log[i].p_taken >= need)
              after = 1'b1;
          end
          if (!after) begin
            missed++;
            say($sformatf("side %0d vector %0d: no request after the event of cycle %0d and posted TLP %0d",
                          s, vector, rnd_certain_cycle[s][vector][k], need));
          end
        end
        if (rnd_certain_cycle[s][vector].size() > 0)
          env.check(missed == 0, $sformatf(
                    "side %0d vector %0d requested after each of its %0d certain events and the posted TLPs before it (%0d missed, %0d requests)",
                    s, vector, rnd_certain_cycle[s][vector].size(), missed,
                    requests.exists(vector) ? requests[vector] : 0));
      end
      say($sformatf("side %s MSI-X order checked on %0d certain events, %0d of them behind writes, %0d of those before a later link or reset event",
                    s == 0 ? "A" : "B", events, ordered, ordered_across));
    end
  endfunction

  // A request queued toward a side as it was reset is refused when taken while that side is
  // in reset, and forwarded when taken after the handshake, or for a BAR2 or BAR4 read
  // after the quarantine of that side's tags, which is taken from CPL_TIMEOUT_RESET
  function void rnd_check_reset_outcome(int i);
    bn_pred pred;
    realtime taken;
    bit seen;
    pred = rnd_raced[i];
    if (rnd_raced_kind[i] != RND_RESET || rnd_raced_release[i] == 0 || pred.out == null) return;
    if (pred.route != ROUTE_FWD && pred.route != ROUTE_INT) return;
    if (pred.request.t_enter == 0) return;
    taken = pred.request.t_enter;
    seen = !pred.lost;
    if (taken < rnd_raced_release[i] && pred.request.enter_cycle > rnd_raced_cycle[i] + RND_LATE) begin
      rnd_note(pred.ingress, "TLP taken while the other side was in reset");
      env.check(!seen, $sformatf("%s taken while the other side was in reset is refused",
                                 pred.request.describe()));
    end else if (taken > rnd_raced_settled[i]) begin
      rnd_note(pred.ingress, "TLP taken after the other side's reset and quarantine");
      env.check(seen, $sformatf("%s taken %0.1f ns after the other side left reset is forwarded",
                                pred.request.describe(), taken - rnd_raced_release[i]));
    end else if (pred.request.cls() == CLS_NP && pred.request.bar != BAR_0
                 && taken > rnd_raced_release[i] + real'(RND_HANDSHAKE) * env.ctrl[pred.ingress].period_ns
                 && taken < rnd_raced_settled[i] - 2.0 * real'(bn_ref_model::QUARANTINE_MARGIN)
                 * (env.ctrl[0].period_ns + env.ctrl[1].period_ns)) begin
      rnd_note(pred.ingress, "read taken in the quarantine after the other side's reset");
      env.check(!seen, $sformatf("%s taken %0.1f ns after the other side left reset, in its quarantine, gets UR",
                                 pred.request.describe(), taken - rnd_raced_release[i]));
    end
  endfunction

  // A TLP met by an event that allows two outcomes had exactly one of them
  function void rnd_check_pairs();
    int unsigned forwarded;
    int unsigned dropped;
    forwarded = 0;
    dropped = 0;
    foreach (rnd_pair_fwd[i]) begin
      env.check(rnd_pair_fwd[i].lost != rnd_pair_drop[i].lost, $sformatf(
                "%s met by an event %s", rnd_pair_fwd[i].request.describe(),
                rnd_pair_fwd[i].lost ? (rnd_pair_drop[i].lost ? "vanished" : "was refused") :
                (rnd_pair_drop[i].lost ? "went through" : "both went through and was refused")));
      forwarded += !rnd_pair_fwd[i].lost;
      dropped += !rnd_pair_drop[i].lost;
    end
    say($sformatf("TLPs with two outcomes at events: %0d went through, %0d refused", forwarded,
                  dropped));

    // Which outcome each TLP met by an event had, where it can be seen
    forwarded = 0;
    dropped = 0;
    foreach (rnd_raced[i]) begin
      rnd_check_reset_outcome(i);
      if (rnd_observable(rnd_raced[i]) && !rnd_raced[i].lost) begin
        forwarded++;
        if (rnd_raced_kind[i] != RND_RESET
            && rnd_raced[i].request.enter_cycle > rnd_raced_cycle[i] + RND_LATE)
          env.check(1'b0, $sformatf("%s taken %0d cycles after an event has the outcome from before it",
                                    rnd_raced[i].request.describe(),
                                    rnd_raced[i].request.enter_cycle - rnd_raced_cycle[i]));
      end
      if (rnd_observable(rnd_raced_alt[i]) && !rnd_raced_alt[i].lost) dropped++;
    end
    say($sformatf("TLPs met by events: %0d, %0d with the outcome before the event, %0d with the outcome after it",
                  rnd_raced.size(), forwarded, dropped));
  endfunction

  function void rnd_print();
    string names[4] = '{"posted", "non-posted", "completion", "error report"};
    for (int s = 0; s < 2; s++) begin
      foreach (rnd_sent[s][what])
      say($sformatf("side %s sent %0d %s", s == 0 ? "A" : "B", rnd_sent[s][what], what));
      for (int c = 0; c < 4; c++)
      say($sformatf("side %s checked %0d %s", s == 0 ? "A" : "B", env.sb.checked[s][c], names[c]));
      for (int k = 0; k < 6; k++)
      say($sformatf(
          "side %s error events of type %0d: %0d",
          s == 0 ? "A" : "B",
          k,
          env.sb.err_events[s][k] - rnd_err_base[s][k]
          ));
      for (int c = 0; c < 4; c++)
      say($sformatf(
          "side %s optional %s: %0d met, %0d lost to link events and resets",
          s == 0 ? "A" : "B",
          names[c],
          env.sb.optional_met[s][c],
          env.sb.optional_lost[s][c]
          ));
      say($sformatf("side %s owed completions taken: %0d", s == 0 ? "A" : "B",
                    env.sb.owed_taken[s]));
      say($sformatf("side %s MSI-X requests: %0d, error reports lost to overflow: %0d",
                    s == 0 ? "A" : "B", env.ctrl[s].msix_log.size() - rnd_msix_base[s],
                    rnd_lost_reports[s]));
    end
  endfunction

  // Both sides at once for a number of cycles, then every check
  task test_random();
    int unsigned checked_before[2][4];
    int unsigned owed_before[2];
    setup();
    if (!$value$plusargs("RANDOM_CYCLES=%d", rnd_cycles)) rnd_cycles = 100000;
    rnd_trace = $test$plusargs("RANDOM_TRACE");
    // Plusargs leave out errors, completer faults or link events and resets when a seed is debugged
    rnd_errors = !$test$plusargs("RANDOM_NO_ERRORS");
    rnd_faults = !$test$plusargs("RANDOM_NO_FAULTS");

    // Knobs at their edges: harsh readies and credits, a clock stopped in each reset, no
    // resets where the quarantine is too long to wait for, and the completion tick
    rnd_stress = $test$plusargs("RANDOM_STRESS");
    rnd_stop_clock = $test$plusargs("RANDOM_STOP_CLOCK");
    rnd_resets = !$test$plusargs("RANDOM_NO_RESETS");
    if (!$value$plusargs("RANDOM_TICK=%d", rnd_tick)) rnd_tick = RND_TICK;
    say($sformatf("knobs: stress %0b, clock stop %0b, resets %0b, tick %0d", rnd_stress,
                  rnd_stop_clock, rnd_resets, rnd_tick));
    say("configuring the random run");
    rnd_configure();
    checked_before = env.sb.checked;
    owed_before = env.owed.samples;
    say($sformatf("random traffic on both sides for %0d cycles", rnd_cycles));
    rnd_on = 1'b1;
    rnd_stop = 1'b0;
    rnd_drivers = 2;
    rnd_events_left = !$test$plusargs("RANDOM_NO_EVENTS");
    if (rnd_events_left) begin
      fork
        rnd_events();
      join_none
    end
    for (int s = 0; s < 2; s++) begin
      fork
        automatic int side = s;
        rnd_driver(side);
        rnd_completer(side);
        rnd_release(side);
        rnd_pressure(side);
      join_none
    end
    for (int k = 0; k < 10; k++) begin
      cycles(rnd_cycles / 10);
      say($sformatf(
          "%0d%% done, %0d TLPs taken at A and %0d at B, %0d expectations open",
          10 * (k + 1),
          env.ctrl[0].rx_taken,
          env.ctrl[1].rx_taken,
          env.sb.pending()
          ));
    end

    // Keep the traffic going until every event has happened in it
    while (rnd_events_left) cycles(1);
    rnd_on = 1'b0;
    while (rnd_drivers > 0) cycles(1);
    // Leave ten ticks for the timeouts of the last reads and the late completions after them
    say("traffic stopped, draining");
    rnd_drain(40 * rnd_tick, 10 * rnd_tick);
    env.sb.settle_pairs();
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < NUM_SPADS; i++) if (!rnd_spad[s][i].loose) rnd_spad[s][i].settle();
      for (int i = 0; i < NUM_MSGS; i++) if (!rnd_msg[s][i].loose) rnd_msg[s][i].settle();
    end
    env.sb.forget_optional();
    say("final register, counter, report and interrupt checks");
    rnd_check_registers();
    rnd_check_reports();
    rnd_check_counters();
    rnd_check_msix();
    rnd_check_pairs();
    for (int s = 0; s < 2; s++)
    env.check(rnd_busy[s].size() == 0, $sformatf(
              "side %0d has a completion for every read (%0d keys still open)", s,
              rnd_busy[s].size()));
    for (int s = 0; s < 2; s++)
    env.check(env.sb.strict_fail[s] == 0, $sformatf(
              "side %0d timeout reports carry the function ID and bridge tag as issued (%0d differ)",
              s,
              env.sb.strict_fail[s]
              ));
    rnd_stop = 1'b1;
    cycles(10);
    rnd_print();
    foreach (rnd_events_done[name]) say($sformatf("event done: %s", name));
    if (!$test$plusargs("RANDOM_NO_EVENTS")) begin
      env.check(rnd_events_done.size() == (rnd_resets ? 6 : 4), $sformatf(
                "%0d of %0d link events and resets done", rnd_events_done.size(),
                rnd_resets ? 6 : 4));
      for (int s = 0; s < 2; s++)
      env.check(!rnd_sent[s].exists("event skipped"), $sformatf(
                "side %0d skipped no event for want of idle receive ports", s));
    end
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < 4; c++) begin
        // Reads reach side s only once the post-reset quarantine of their direction is over
        if (c == int'(CLS_NP) && env.model.quarantine_state(1 - s) != QUARANTINE_OFF) begin
          say($sformatf("side %0d class %0d unchecked, every read toward it met the quarantine", s, c));
          continue;
        end
        env.check(env.sb.checked[s][c] > checked_before[s][c], $sformatf(
                  "side %0d class %0d has checks", s, c));
      end
      env.check(env.owed.samples[s] > owed_before[s], $sformatf(
                "side %0d L1 permit checked in %0d cycles with reads owed", s,
                env.owed.samples[s] - owed_before[s]));
      env.completer_on[s] = 1'b1;
    end
  endtask

// Scoreboard of both egress ports and both error ports

class bn_scoreboard;
  bn_ref_model model;
  bn_pred exp_p[2][$];
  bn_pred exp_np[2][$];
  bn_pred exp_cpl[2][int unsigned][$];
  bn_pred exp_err[2][$];
  int unsigned delivered_p[2];
  int unsigned seen_p[2];
  bit skipped_p[2][int unsigned];
  bit lossy[2];
  int unsigned mismatches;
  int unsigned matched;
  int unsigned lost;
  int unsigned ignored;
  mailbox #(bn_tlp) reads_seen[2];
  real period_ns[2];
  real latency_max[2];
  bn_tlp last_cpl[2];
  bit optional_err[2][bn_err_e];
  int unsigned optional_seen[2];

  // Checks by side and class, error events predicted, and requester keys whose reads ended
  int unsigned checked[2][4];
  int unsigned err_events[2][8];
  int unsigned done_keys[2][$];
  int unsigned strict_fail[2];

  // Requester keys owed a completion of any unsuccessful status, and what optional expectations became
  bit owed[2][int unsigned];
  int unsigned owed_taken[2];
  int unsigned optional_met[2][4];
  int unsigned optional_lost[2][4];

  // Two outcomes of one TLP, of which exactly one must be seen
  bn_pred pair_first[$];
  bn_pred pair_second[$];

  function new(bn_ref_model ref_model);
    model = ref_model;
    foreach (reads_seen[i]) reads_seen[i] = new();
    delivered_p = '{0, 0};
    seen_p = '{0, 0};
    lossy = '{0, 0};
    mismatches = 0;
    matched = 0;
    lost = 0;
    ignored = 0;
    period_ns = '{2.222, 2.222};
    latency_max = '{0.0, 0.0};
    optional_seen = '{0, 0};
    checked = '{default: 0};
    err_events = '{default: 0};
    strict_fail = '{0, 0};
    owed_taken = '{0, 0};
    optional_met = '{default: 0};
    optional_lost = '{default: 0};
  endfunction

  function void fail(string text);
    mismatches++;
    $display("[%0t] SCOREBOARD ERROR %s", $time, text);
  endfunction

  static function int unsigned cpl_key(logic [HDR_W-1:0] hdr);
    return {cpl_req_id(hdr), 6'd0, cpl_tag(hdr)};
  endfunction

  // File the expectations of one prediction
  function void add(bn_pred pred);
    int x;
    int y;
    x = pred.ingress;
    y = 1 - x;
    if (pred.err_valid) exp_err[x].push_back(pred);
    if (pred.err_valid && pred.err_kind_known) err_events[x][int'(pred.err_kind)]++;
    if (pred.out == null) return;
    if (pred.route == ROUTE_FWD) begin
      case (pred.out.cls())
        CLS_P:   exp_p[y].push_back(pred);
        CLS_NP:  exp_np[y].push_back(pred);
        default: exp_cpl[y][cpl_key(pred.out.hdr)].push_back(pred);
      endcase
    end else if (pred.out.is_cpl()) begin
      exp_cpl[x][cpl_key(pred.out.hdr)].push_back(pred);
    end
  endfunction

  static function logic [HDR_W-1:0] tag_mask();
    logic [HDR_W-1:0] mask;
    mask = '1;
    mask[23] = 1'b0;
    mask[19] = 1'b0;
    mask[47:40] = '0;
    return mask;
  endfunction

  function bit same(bn_pred pred, bn_tlp got);
    logic [HDR_W-1:0] mask;
    mask = pred.hdr_mask & (pred.tag_masked ? tag_mask() : '1);
    if (((pred.out.hdr ^ got.hdr) & mask) != 0) return 1'b0;
    if (pred.out.payload.size() != got.payload.size()) return 1'b0;
    if (pred.data_any) return 1'b1;
    if (pred.hist != null && got.payload.size() == 4)
      return pred.hist.holds(bn_ref_model::payload_dword(got, 0), pred.hist_floor);
    foreach (got.payload[i]) if (pred.out.payload[i] != got.payload[i]) return 1'b0;
    return 1'b1;
  endfunction

  function void check_order(bn_pred pred, bn_tlp got);
    int unsigned need;
    if (pred.route != ROUTE_FWD || pred.no_wait) return;
    need = pred.ido ? pred.ido_snapshot : pred.p_snapshot;
    if (delivered_p[pred.ingress] < need)
      fail($sformatf(
           "%s left after %0d of %0d earlier posted writes",
           got.describe(),
           delivered_p[pred.ingress],
           need
           ));
  endfunction

  function void report_diff(string where, bn_pred pred, bn_tlp got);
    fail($sformatf(
         "%s mismatch\n    expected %s\n    observed %s", where, pred.out.describe(), got.describe()
         ));
    if (pred.out.payload.size() == got.payload.size()) begin
      foreach (got.payload[i]) begin
        if (pred.out.payload[i] != got.payload[i]) begin
          $display("    first payload difference at byte %0d: %02x expected, %02x observed", i,
                   pred.out.payload[i], got.payload[i]);
          break;
        end
      end
    end
  endfunction

  // Compare one TLP taken at the transmit port of side y
  function void observe(int y, bn_tlp got);
    bn_pred pred;
    int unsigned key;
    int found;
    case (got.cls())
      CLS_P: begin
        found = -1;
        foreach (exp_p[y][i]) begin
          if (same(exp_p[y][i], got)) begin
            found = i;
            break;
          end
        end

        // Report an extra TLP, or the expected ones it overtook, then resynchronize
        if (found < 0) begin
          if (exp_p[y].size() == 0)
            fail($sformatf("unexpected at side %0d: %s", y, got.describe()));
          else report_diff($sformatf("posted at side %0d", y), exp_p[y][0], got);
          return;
        end
        for (int i = 0; i < found; i++) begin
          if (exp_p[y][i].optional) begin
            exp_p[y][i].lost = 1'b1;
            optional_lost[y][CLS_P]++;
          end
        end
        if (found > 0 && !lossy[y] && !all_optional(exp_p[y], found)) begin
          fail($sformatf(
               "posted at side %0d: %s left before %0d earlier writes, the first %s",
               y,
               got.describe(),
               found,
               exp_p[y][0].out.describe()
               ));
        end
        lost += found;
        for (int i = 0; i < found; i++) void'(exp_p[y].pop_front());
        pred = exp_p[y].pop_front();
        pred.met = 1'b1;
        if (pred.optional) optional_met[y][CLS_P]++;
        if (pred.p_snapshot + 1 > delivered_p[pred.ingress])
          delivered_p[pred.ingress] = pred.p_snapshot + 1;
        pass_skipped(pred.ingress);
        if (pred.p_snapshot + 1 > seen_p[pred.ingress]) seen_p[pred.ingress] = pred.p_snapshot + 1;
        pred.t_out = got.t_leave;
        pred.taken_index = got.p_index;
        checked[y][CLS_P]++;
        pred.latency = (got.t_leave - pred.request.t_enter) / period_ns[y]
            - real'(got.enter_stall - pred.request.enter_stall);
        if (pred.latency > latency_max[y]) latency_max[y] = pred.latency;
        matched++;
      end
      CLS_NP: begin
        found = -1;
        foreach (exp_np[y][i]) begin
          if (same(exp_np[y][i], got)) begin
            found = i;
            break;
          end
        end
        if (found < 0) begin
          fail($sformatf("unexpected read at side %0d: %s", y, got.describe()));
          return;
        end
        pred = exp_np[y][found];
        exp_np[y].delete(found);
        pred.met = 1'b1;
        check_order(pred, got);
        if (pred.optional) optional_met[y][CLS_NP]++;
        // A tag issued again is no longer orphaned
        if (pred.orphan) begin
          model.orphaned[y][int'(hdr_req_tag(got.hdr))] = 1'b1;
          model.read_by_tag[y].delete(int'(hdr_req_tag(got.hdr)));
        end else begin
          model.read_by_tag[y][int'(hdr_req_tag(got.hdr))] = pred.request;
          model.orphaned[y].delete(int'(hdr_req_tag(got.hdr)));
        end
        void'(reads_seen[y].try_put(got));
        checked[y][CLS_NP]++;
        matched++;
      end
      default: begin
        last_cpl[y] = got;
        key = cpl_key(got.hdr);

        // Skip optional completions that did not come, and take an owed one in place of the rest
        while (exp_cpl[y].exists(key) && exp_cpl[y][key].size() > 0 && exp_cpl[y][key][0].optional
               && !same(exp_cpl[y][key][0], got)) begin
          exp_cpl[y][key][0].lost = 1'b1;
          optional_lost[y][CLS_CPL]++;
          void'(exp_cpl[y][key].pop_front());
        end
        if (owed[y].exists(key) && cpl_status(got.hdr) != CPL_SC
            && !(exp_cpl[y].exists(key) && exp_cpl[y][key].size() > 0
                 && same(exp_cpl[y][key][0], got))) begin
          if (exp_cpl[y].exists(key)) begin
            foreach (exp_cpl[y][key][i]) begin
              exp_cpl[y][key][i].lost = 1'b1;
              optional_lost[y][CLS_CPL]++;
            end
            exp_cpl[y].delete(key);
          end
          owed[y].delete(key);
          owed_taken[y]++;
          checked[y][CLS_CPL]++;
          matched++;
          if (cpl_ends_read(got.hdr)) done_keys[y].push_back(key);
          return;
        end
        if (exp_cpl[y].exists(key) && exp_cpl[y][key].size() == 0) exp_cpl[y].delete(key);
        if (!exp_cpl[y].exists(key) || exp_cpl[y][key].size() == 0) begin
          if (lossy[y]) ignored++;
          else fail($sformatf("unexpected completion at side %0d: %s", y, got.describe()));
          return;
        end
        pred = exp_cpl[y][key].pop_front();
        if (exp_cpl[y][key].size() == 0) exp_cpl[y].delete(key);
        pred.met = 1'b1;
        if (pred.optional) optional_met[y][CLS_CPL]++;
        if (cpl_ends_read(got.hdr)) owed[y].delete(key);
        if (!same(pred, got)) report_diff($sformatf("completion at side %0d", y), pred, got);
        else begin
          matched++;
          checked[y][CLS_CPL]++;
        end
        if (cpl_ends_read(got.hdr)) done_keys[y].push_back(key);
        pred.t_out = got.t_leave;
        check_order(pred, got);
      end
    endcase
  endfunction

  function void observe_err(int x, bn_err_rpt_t report);
    // Match required reports before optional ones, and an entry whose checked fields
    // agree before one that only matches the loose mask. Several timeouts can be
    // reported in the same tick in tag order, not in the order they were predicted.
    for (int pass = 0; pass < 4; pass++)
    foreach (exp_err[x][i]) begin
      logic [HDR_W-1:0] mask;
      mask = exp_err[x][i].err_mask | (pass < 2 ? exp_err[x][i].err_strict_mask : '0);
      if (exp_err[x][i].optional == (pass % 2 == 0)) continue;
      if ((!exp_err[x][i].err_kind_known || exp_err[x][i].err_kind == report.kind)
          && ((exp_err[x][i].request.hdr ^ report.hdr) & mask) == 0) begin
        if (((exp_err[x][i].request.hdr ^ report.hdr) & exp_err[x][i].err_strict_mask) != 0) begin
          strict_fail[x]++;
          $display("[%0t] error report at side %0d differs in checked fields: %032x expected, %032x observed",
                   $time, x, exp_err[x][i].request.hdr, report.hdr);
        end
        if (exp_err[x][i].optional) optional_met[x][3]++;
        exp_err[x].delete(i);
        matched++;
        checked[x][3]++;
        return;
      end
    end
    if (optional_err[x].exists(bn_err_e'(report.kind))) optional_seen[x]++;
    else if (lossy[x] || lossy[1-x]) ignored++;
    else
      fail($sformatf(
           "unexpected error report at side %0d: type %0d hdr %032x", x, report.kind, report.hdr));
  endfunction

  function void add_pair(bn_pred first, bn_pred second);
    pair_first.push_back(first);
    pair_second.push_back(second);
  endfunction

  // Keep the outcome of each pair that was seen and take back the other one
  function void settle_pairs();
    foreach (pair_first[i]) begin
      if (pair_first[i].met && pair_second[i].met)
        fail($sformatf("%s had both of its outcomes", pair_first[i].request.describe()));
      else if (pair_first[i].met) withdraw(pair_second[i]);
      else if (pair_second[i].met) withdraw(pair_first[i]);
      else if (!pair_first[i].lost && !pair_second[i].lost)
        fail($sformatf("%s had neither of its outcomes", pair_first[i].request.describe()));
    end
    pair_first.delete();
    pair_second.delete();
  endfunction

  static function bit all_optional(bn_pred list[$], int count);
    for (int i = 0; i < count; i++) if (!list[i].optional) return 1'b0;
    return 1'b1;
  endfunction

  // Mark what is expected now as optional, as when an event may or may not have dropped it
  function void make_optional(int s, bit posted, bit reads, bit cpls, bit errors);
    if (posted) foreach (exp_p[s][i]) exp_p[s][i].optional = 1'b1;
    if (reads) foreach (exp_np[s][i]) exp_np[s][i].optional = 1'b1;
    if (cpls) foreach (exp_cpl[s][key]) foreach (exp_cpl[s][key][i]) exp_cpl[s][key][i].optional = 1'b1;
    if (errors) foreach (exp_err[s][i]) exp_err[s][i].optional = 1'b1;
  endfunction

  typedef bn_pred pred_queue_t[$];

  // Keep the expectations of one queue that are not optional, counting the others under cls
  function pred_queue_t drop_optional(pred_queue_t list, int s, int cls);
    pred_queue_t kept;
    foreach (list[i]) begin
      if (list[i].optional) begin
        list[i].lost = 1'b1;
        optional_lost[s][cls]++;
      end else begin
        kept.push_back(list[i]);
      end
    end
    return kept;
  endfunction

  // Drop the optional expectations that were not met, counting them
  function void forget_optional();
    int unsigned keys[$];
    for (int s = 0; s < 2; s++) begin
      exp_p[s] = drop_optional(exp_p[s], s, CLS_P);
      exp_np[s] = drop_optional(exp_np[s], s, CLS_NP);
      exp_err[s] = drop_optional(exp_err[s], s, 3);
      keys.delete();
      foreach (exp_cpl[s][key]) keys.push_back(key);
      foreach (keys[k]) begin
        exp_cpl[s][keys[k]] = drop_optional(exp_cpl[s][keys[k]], s, CLS_CPL);
        if (exp_cpl[s][keys[k]].size() == 0) exp_cpl[s].delete(keys[k]);
      end
    end
  endfunction

  // A completion ends its read when it is not successful or carries the last bytes
  static function bit cpl_ends_read(logic [HDR_W-1:0] hdr);
    int unsigned carried;
    int unsigned remaining;
    if (cpl_status(hdr) != CPL_SC) return 1'b1;
    if (!hdr_has_data(hdr)) return 1'b0;
    carried = int'(hdr_len_dw(hdr)) * 4 - int'(cpl_lower_addr(hdr) [1:0]);
    remaining = (cpl_byte_count(hdr) == 0) ? 4096 : int'(cpl_byte_count(hdr));
    return carried >= remaining;
  endfunction

  function int unsigned pending();
    int unsigned count;
    count = 0;
    for (int s = 0; s < 2; s++) begin
      count += exp_p[s].size() + exp_np[s].size() + exp_err[s].size();
      foreach (exp_cpl[s][key]) count += exp_cpl[s][key].size();
    end
    return count;
  endfunction

  // Take back every expectation of a TLP that its controller withdrew before it was taken
  function void withdraw(bn_pred pred);
    int unsigned keys[$];
    for (int s = 0; s < 2; s++) begin
      for (int i = exp_p[s].size() - 1; i >= 0; i--) if (exp_p[s][i] == pred) exp_p[s].delete(i);
      for (int i = exp_np[s].size() - 1; i >= 0; i--) if (exp_np[s][i] == pred) exp_np[s].delete(i);
      for (int i = exp_err[s].size() - 1; i >= 0; i--)
      if (exp_err[s][i] == pred) exp_err[s].delete(i);
      keys.delete();
      foreach (exp_cpl[s][key]) keys.push_back(key);
      foreach (keys[k]) begin
        for (int i = exp_cpl[s][keys[k]].size() - 1; i >= 0; i--)
        if (exp_cpl[s][keys[k]][i] == pred) exp_cpl[s][keys[k]].delete(i);
        if (exp_cpl[s][keys[k]].size() == 0) exp_cpl[s].delete(keys[k]);
      end
    end
    if (pred.err_valid && pred.err_kind_known) err_events[pred.ingress][int'(pred.err_kind)]--;
  endfunction

  // Count a forwarded write that was never taken as delivered once the writes before it are
  function void skip_p(int x, int unsigned number);
    skipped_p[x][number] = 1'b1;
    pass_skipped(x);
  endfunction

  function void pass_skipped(int x);
    while (skipped_p[x].exists(delivered_p[x] + 1)) begin
      skipped_p[x].delete(delivered_p[x] + 1);
      delivered_p[x]++;
    end
  endfunction

  // Forget what a reset lost
  function void flush(int s);
    lost += exp_p[s].size() + exp_np[s].size() + exp_err[s].size();
    exp_p[s].delete();
    exp_np[s].delete();
    exp_err[s].delete();
    foreach (exp_cpl[s][key]) lost += exp_cpl[s][key].size();
    exp_cpl[s].delete();
  endfunction

  function void report_pending();
    for (int s = 0; s < 2; s++) begin
      foreach (exp_p[s][i])
      fail($sformatf("missing at side %0d: %s", s, exp_p[s][i].out.describe()));
      foreach (exp_np[s][i])
      fail($sformatf("missing at side %0d: %s", s, exp_np[s][i].out.describe()));
      foreach (exp_cpl[s][key])
      foreach (exp_cpl[s][key][i])
      fail($sformatf("missing at side %0d: %s", s, exp_cpl[s][key][i].out.describe()));
      foreach (exp_err[s][i])
      fail($sformatf(
           "missing error report at side %0d: type %0d for %s",
           s,
           exp_err[s][i].err_kind,
           exp_err[s][i].request.describe()
           ));
    end
  endfunction
endclass

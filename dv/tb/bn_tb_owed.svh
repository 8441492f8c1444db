// Owed reads against the L1 permit

// One non-posted request taken at a receive port
class bn_owed_read;
  logic [HDR_W-1:0] hdr;
  logic [2:0] bar;
  int unsigned key;
  int unsigned dwords;
  bit whole;
  bit toward_peer;
  bit uncertain;
  bit reported;
  int unsigned take_cycle;
  realtime take_time;
  int unsigned high_cycle;
  realtime high_time;

  function new(logic [HDR_W-1:0] header, logic [2:0] bar_hit, int unsigned cycle);
    hdr = header;
    bar = bar_hit;
    key = {hdr_req_id(header), 6'd0, hdr_req_tag(header)};
    dwords = 0;
    whole = 1'b0;
    toward_peer = bar_hit == BAR_2 || bar_hit == BAR_4
        || (bar_hit == BAR_0 && hdr_addr(header) [12:0] >= REG_PEER_BASE);
    uncertain = 1'b0;
    reported = 1'b0;
    take_cycle = cycle;
    take_time = $realtime;
    high_cycle = 0;
    high_time = 0;
  endfunction

  function string kind();
    if (hdr_fmt(hdr) != FMT_PREFIX && hdr_type(hdr) == TYPE_MEM && !hdr_has_data(hdr)) begin
      case (bar)
        BAR_0: return toward_peer ? "peer register read" : "local register read";
        BAR_2: return "BAR2 read";
        BAR_4: return "BAR4 read";
        default: return $sformatf("read with BAR hit %0d", bar);
      endcase
    end
    return $sformatf("request of fmt %0d type %02x", hdr_fmt(hdr), hdr_type(hdr));
  endfunction

  // Requests that row 1 of the classification drops without a completion
  function bit malformed();
    logic [4:0] kind_code;
    int unsigned length;
    kind_code = hdr_type(hdr);
    length = int'(hdr_len_dw(hdr));
    if (hdr_fmt(hdr) == FMT_PREFIX) return 1'b1;
    if (kind_code == TYPE_CPL || kind_code == TYPE_CPL_LK || kind_code[4:3] == TYPE_MSG_HI) return 1'b1;
    if (kind_code == TYPE_MEM && hdr_has_data(hdr)) return 1'b1;
    if (hdr_has_data(hdr) && dwords != length) return 1'b1;
    if (kind_code != TYPE_MEM) return 1'b0;
    return bn_ref_model::mem_malformed(hdr, dwords);
  endfunction
endclass

class bn_owed_mon #(
    parameter int unsigned DATA_W = 512
);
  // Cycles after a reset of the other side starts in which a read taken toward it can still
  // be admitted ahead of the crossing hold and lost with it
  localparam int unsigned PEER_RESET_WINDOW = 16;

  virtual bn_tb_side_if #(DATA_W) vif[2];
  string name[2];
  bn_owed_read reads[2][$];
  bn_owed_read arriving[2];
  logic [HDR_W-1:0] leaving_hdr[2];
  int unsigned cycle[2];
  bit own_reset[2];
  bit peer_reset[2];
  int unsigned since_peer_reset[2];

  // Edges of the other clock still to come before side x's latest down has crossed into its
  // domain, counted from x's first down cycle. A read toward the other side taken before then
  // can be discarded with the reads taken before the down.
  int unsigned crossing_left[2];
  bit was_down[2];

  // Counts per side, and their values at the start of the test
  int unsigned samples[2];
  int unsigned permitted[2];
  int unsigned tracked[2];
  int unsigned ended[2];
  int unsigned dropped[2];
  int unsigned unsure[2];
  int unsigned malformed[2];
  int unsigned errors;
  int unsigned base[2][7];
  int unsigned base_errors;

  function new(virtual bn_tb_side_if #(DATA_W) vif_a, virtual bn_tb_side_if #(DATA_W) vif_b);
    vif[0] = vif_a;
    vif[1] = vif_b;
    name = '{"A", "B"};
    for (int s = 0; s < 2; s++) begin
      arriving[s] = null;
      leaving_hdr[s] = '0;
      cycle[s] = 0;
      own_reset[s] = 1'b0;
      peer_reset[s] = 1'b0;
      since_peer_reset[s] = PEER_RESET_WINDOW;
      crossing_left[s] = 0;
      was_down[s] = 1'b0;
      samples[s] = 0;
      permitted[s] = 0;
      tracked[s] = 0;
      ended[s] = 0;
      dropped[s] = 0;
      unsure[s] = 0;
      malformed[s] = 0;
    end
    errors = 0;
    begin_test();
  endfunction

  function void begin_test();
    for (int s = 0; s < 2; s++)
    base[s] = '{samples[s], tracked[s], ended[s], dropped[s], unsure[s], malformed[s], permitted[s]};
    base_errors = errors;
  endfunction

  // Print the counts of the test and return its errors
  function int unsigned report(string test);
    for (int s = 0; s < 2; s++) begin
      $display(
          "%s: owed-read monitor at side %s checked the permit in %0d cycles over %0d reads taken, %0d answered, %0d put in doubt by link events or resets, %0d dropped unanswered, %0d malformed, %0d open (%0d in doubt), permit high in %0d cycles",
          test, name[s], samples[s] - base[s][0], tracked[s] - base[s][1], ended[s] - base[s][2],
          unsure[s] - base[s][4], dropped[s] - base[s][3], malformed[s] - base[s][5],
          reads[s].size(), in_doubt(s), permitted[s] - base[s][6]);
    end
    return errors - base_errors;
  endfunction

  task run();
    for (int s = 0; s < 2; s++) begin
      fork
        automatic int side = s;
        watch_reset(side);
        watch(side);
      join_none
    end
  endtask

  // Catch every reset, also one that starts and ends while a clock is stopped
  task watch_reset(int s);
    forever begin
      @(negedge vif[s].rst_n);
      own_reset[s] = 1'b1;
      peer_reset[1-s] = 1'b1;
    end
  endtask

  task watch(int x);
    forever begin
      @(posedge vif[x].clk);
      cycle[x]++;
      step(x);
    end
  endtask

  function string describe(int x, bn_owed_read read);
    return $sformatf("side %s %s %h taken in cycle %0d (%0t)", name[x], read.kind(), read.hdr[63:0],
                     read.take_cycle, read.take_time);
  endfunction

  function void fail(string text);
    errors++;
    $display("[%0t] CHECK FAILED: %s", $time, text);
  endfunction

  // Note the first cycle in a read's owed time in which the permit is high
  function void check_permit(int x, bn_owed_read read, bit permit);
    if (!permit || read.high_cycle != 0) return;
    read.high_cycle = cycle[x];
    read.high_time  = $realtime;
    if (read.whole && !read.uncertain) flag_high(x, read);
  endfunction

  function void flag_high(int x, bn_owed_read read);
    read.reported = 1'b1;
    fail($sformatf("%s, L1 permit high in cycle %0d (%0t) while its completion is owed",
                   describe(x, read), read.high_cycle, read.high_time));
  endfunction

  // End the read that a last completion answers. Judge a read that an event left in doubt
  // only now, because the answer shows that it was owed all along.
  function void finish(int x, logic [HDR_W-1:0] hdr);
    int unsigned key;
    bn_owed_read read;
    key = bn_scoreboard::cpl_key(hdr);
    foreach (reads[x][i]) begin
      if (reads[x][i].key != key || !reads[x][i].whole) continue;
      read = reads[x][i];
      reads[x].delete(i);
      ended[x]++;
      if (read.high_cycle != 0 && !read.reported)
        fail($sformatf("%s, L1 permit high in cycle %0d (%0t) while its completion was owed",
                       describe(x, read), read.high_cycle, read.high_time));
      if (read.high_cycle != 0)
        $display("[%0t] owed read at side %s: %s taken in cycle %0d, permit high in cycle %0d, last completion (status %0d) left in cycle %0d",
                 $time, name[x], read.kind(), read.take_cycle, read.high_cycle, cpl_status(hdr),
                 cycle[x]);
      return;
    end
  endfunction

  function void take(int x, bn_owed_read read);
    for (int i = reads[x].size() - 1; i >= 0; i--)
    if (reads[x][i].key == read.key && reads[x][i].uncertain) begin
      reads[x].delete(i);
      dropped[x]++;
    end
    if (read.toward_peer && (since_peer_reset[x] < PEER_RESET_WINDOW || crossing_left[x] > 0)) begin
      read.uncertain = 1'b1;
      unsure[x]++;
    end
    reads[x].push_back(read);
    tracked[x]++;
  endfunction

  function void forget(int x, bn_owed_read read);
    foreach (reads[x][i]) begin
      if (reads[x][i] != read) continue;
      reads[x].delete(i);
      tracked[x]--;
      return;
    end
  endfunction

  function int unsigned in_doubt(int x);
    int unsigned count;
    count = 0;
    foreach (reads[x][i]) count += reads[x][i].uncertain;
    return count;
  endfunction

  function void make_uncertain(int x, bit peer_only);
    foreach (reads[x][i]) begin
      if (reads[x][i].uncertain || (peer_only && !reads[x][i].toward_peer)) continue;
      reads[x][i].uncertain = 1'b1;
      unsure[x]++;
    end
  endfunction

  function void step(int x);
    int y;
    bit permit;
    bit checked;
    bn_owed_read read;
    y = 1 - x;

    // Count this edge toward the crossing of the other side's latest down
    if (crossing_left[y] > 0) crossing_left[y]--;

    // Drop every read at a reset of this side, which loses them all
    if (own_reset[x] || !vif[x].rst_n || vif[x].rst) begin
      own_reset[x] = 1'b0;
      dropped[x] += reads[x].size();
      reads[x].delete();
      arriving[x] = null;
      return;
    end

    // Check the permit against every read taken two or more cycles ago
    permit = vif[x].l1_permit === 1'b1;
    permitted[x] += permit;
    checked = 1'b0;
    foreach (reads[x][i]) begin
      if (cycle[x] < reads[x][i].take_cycle + 2) continue;
      check_permit(x, reads[x][i], permit);
      checked = 1'b1;
    end
    if (checked) samples[x]++;

    // End a read at the last beat of the completion that ends it
    if (vif[x].tx_cpl_valid && vif[x].tx_cpl_ready) begin
      if (vif[x].tx_sop) leaving_hdr[x] = vif[x].tx_hdr;
      if (vif[x].tx_eop && bn_scoreboard::cpl_ends_read(leaving_hdr[x])) finish(x, leaving_hdr[x]);
    end

    // Track each request from its first beat, and drop it at its last beat when malformed
    if (vif[x].rx_np_valid && vif[x].rx_np_ready) begin
      if (vif[x].rx_sop) begin
        if (arriving[x] != null) forget(x, arriving[x]);
        arriving[x] = new(vif[x].rx_hdr, vif[x].rx_bar, cycle[x]);
        take(x, arriving[x]);
      end
      if (arriving[x] != null) begin
        read = arriving[x];
        read.dwords += int'(vif[x].rx_dw_count);
        if (vif[x].rx_eop) begin
          arriving[x] = null;
          if (read.malformed()) begin
            malformed[x]++;
            forget(x, read);
          end else begin
            read.whole = 1'b1;
            if (read.high_cycle != 0 && !read.uncertain) flag_high(x, read);
          end
        end
      end
    end

    // Hold the reads to the rule only once answered while the link is down, because the
    // completions toward a down side are discarded. The down crosses at the second edge of
    // the other clock after x's first down cycle, so only the change into down starts the count.
    if (vif[x].link_state == LINK_DOWN) begin
      make_uncertain(x, 1'b0);
      if (!was_down[x]) crossing_left[x] = 2;
    end
    was_down[x] = vif[x].link_state == LINK_DOWN;

    // Do the same for the reads toward the other side when it is reset, which loses them
    if (peer_reset[x] || !vif[y].rst_n || vif[y].rst) begin
      peer_reset[x] = 1'b0;
      since_peer_reset[x] = 0;
      make_uncertain(x, 1'b1);
    end else if (since_peer_reset[x] < PEER_RESET_WINDOW) begin
      since_peer_reset[x]++;
    end
  endfunction
endclass

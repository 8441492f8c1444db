// Completions for forgotten requests

// One non-posted request with the epoch of its side when it was taken
class bn_forgot_read extends bn_owed_read;
  int unsigned epoch;

  function new(logic [HDR_W-1:0] header, logic [2:0] bar_hit, int unsigned cycle,
               int unsigned side_epoch);
    super.new(header, bar_hit, cycle);
    epoch = side_epoch;
  endfunction
endclass

class bn_forgot_mon #(
    parameter int unsigned DATA_W = 512
);
  virtual bn_tb_side_if #(DATA_W) vif[2];
  string name[2];
  int unsigned cycle[2];

  // Epochs, each opened by a link down or a reset of the side
  int unsigned epoch[2];
  int unsigned epoch_cycle[2][$];
  string epoch_cause[2][$];
  int unsigned recorded[2][$];
  bit down[2];

  // Requests of the current epoch not yet answered, and those forgotten, by requester key
  bn_forgot_read open[2][int unsigned][$];
  bn_forgot_read forgotten[2][int unsigned][$];
  bn_forgot_read arriving[2];

  // Completion first beats on the transmit port
  bit shown[2];
  logic [HDR_W-1:0] shown_hdr[2];
  logic [HDR_W-1:0] leaving_hdr[2];

  // Counts per side, and their values at the start of the test
  int unsigned checked[2];
  int unsigned answered[2];
  int unsigned dropped[2];
  int unsigned malformed[2];
  int unsigned stale[2];
  int unsigned unknown[2];
  int unsigned errors;
  int unsigned base[2][6];
  int unsigned base_epoch[2];
  int unsigned base_recorded[2];
  int unsigned base_errors;

  function new(virtual bn_tb_side_if #(DATA_W) vif_a, virtual bn_tb_side_if #(DATA_W) vif_b);
    vif[0] = vif_a;
    vif[1] = vif_b;
    name = '{"A", "B"};
    for (int s = 0; s < 2; s++) begin
      cycle[s] = 0;
      epoch[s] = 0;
      epoch_cycle[s].push_back(0);
      epoch_cause[s].push_back("power-up");
      recorded[s].push_back(0);
      down[s] = 1'b0;
      arriving[s] = null;
      shown[s] = 1'b0;
      shown_hdr[s] = '0;
      leaving_hdr[s] = '0;
      checked[s] = 0;
      answered[s] = 0;
      dropped[s] = 0;
      malformed[s] = 0;
      stale[s] = 0;
      unknown[s] = 0;
    end
    errors = 0;
    begin_test();
  endfunction

  function void begin_test();
    for (int s = 0; s < 2; s++) begin
      base[s] = '{checked[s], answered[s], dropped[s], malformed[s], stale[s], unknown[s]};
      base_epoch[s] = epoch[s];
      base_recorded[s] = recorded[s][epoch[s]];
    end
    base_errors = errors;
  endfunction

  function int unsigned open_count(int x);
    int unsigned count;
    count = 0;
    foreach (open[x][key]) count += open[x][key].size();
    return count;
  endfunction

  // Print the counts of the test and return its errors
  function int unsigned report(string test);
    string counts;
    for (int s = 0; s < 2; s++) begin
      counts = "";
      for (int e = base_epoch[s]; e <= epoch[s]; e++)
      counts = {counts, $sformatf(" %0d", recorded[s][e] - (e == base_epoch[s] ? base_recorded[s] : 0))};
      $display(
          "%s: forgotten-request monitor at side %s: epochs %0d to %0d, requests recorded per epoch%s, %0d completions checked, %0d reads answered, %0d requests forgotten at downs and resets, %0d malformed, %0d open, %0d completions for forgotten requests, %0d for no request",
          test, name[s], base_epoch[s], epoch[s], counts, checked[s] - base[s][0],
          answered[s] - base[s][1], dropped[s] - base[s][2], malformed[s] - base[s][3],
          open_count(s), stale[s] - base[s][4], unknown[s] - base[s][5]);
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

  // Catch every reset, also one that starts and ends while the clock is stopped
  task watch_reset(int x);
    forever begin
      @(negedge vif[x].rst_n);
      new_epoch(x, "reset");
    end
  endtask

  task watch(int x);
    forever begin
      @(posedge vif[x].clk);
      cycle[x]++;
      step(x);
    end
  endtask

  function void fail(string text);
    errors++;
    $display("[%0t] CHECK FAILED: %s", $time, text);
  endfunction

  // Forget every open request of side x and start a new epoch
  function void new_epoch(int x, string cause);
    foreach (open[x][key]) begin
      foreach (open[x][key][i]) begin
        forgotten[x][key].push_back(open[x][key][i]);
        dropped[x]++;
      end
    end
    open[x].delete();
    arriving[x] = null;
    epoch[x]++;
    epoch_cycle[x].push_back(cycle[x]);
    epoch_cause[x].push_back(cause);
    recorded[x].push_back(0);
  endfunction

  function void remove_open(int x, bn_forgot_read read);
    for (int i = open[x][read.key].size() - 1; i >= 0; i--)
    if (open[x][read.key][i] == read) open[x][read.key].delete(i);
    if (open[x][read.key].size() == 0) open[x].delete(read.key);
  endfunction

  function string describe_read(int x, bn_forgot_read read);
    return $sformatf("%s %h taken in cycle %0d (%0t) in epoch %0d, which ended with the %s in cycle %0d",
                     read.kind(), read.hdr, read.take_cycle, read.take_time, read.epoch,
                     epoch_cause[x][read.epoch+1], epoch_cycle[x][read.epoch+1]);
  endfunction

  // A completion on the port must answer a request of the current epoch
  function void check_cpl(int x, logic [HDR_W-1:0] hdr);
    int unsigned key;
    string text;
    bn_forgot_read read;
    key = bn_scoreboard::cpl_key(hdr);
    checked[x]++;
    if (open[x].exists(key)) return;
    text = $sformatf(
        "side %s cycle %0d epoch %0d: completion %h (requester %04h tag %0d status %0d byte count %0d) presented at the Cpl transmit port",
        name[x], cycle[x], epoch[x], hdr, cpl_req_id(hdr), cpl_tag(hdr), cpl_status(hdr),
        cpl_byte_count(hdr));
    if (forgotten[x].exists(key)) begin
      stale[x]++;
      read = forgotten[x][key][$];
      fail({text, " for a forgotten request, ", describe_read(x, read)});
    end else begin
      unknown[x]++;
      fail({text, " for no request taken at the receive port"});
    end
  endfunction

  // End the oldest open request that a last completion answers
  function void finish(int x, logic [HDR_W-1:0] hdr);
    int unsigned key;
    key = bn_scoreboard::cpl_key(hdr);
    if (!open[x].exists(key)) return;
    void'(open[x][key].pop_front());
    if (open[x][key].size() == 0) open[x].delete(key);
    answered[x]++;
  endfunction

  function void step(int x);
    bn_forgot_read read;

    // Start an epoch at the first cycle that shows the link down, however short the down.
    // The other side acts on every down, so it answers no request taken before one.
    if (vif[x].link_state == LINK_DOWN && !down[x]) begin
      new_epoch(x, "link down");
      down[x] = 1'b1;
    end else if (vif[x].link_state !== LINK_DOWN) begin
      down[x] = 1'b0;
    end

    // Nothing moves while the logic is in reset
    if (vif[x].rst_n !== 1'b1 || vif[x].rst !== 1'b0) begin
      arriving[x] = null;
      shown[x] = 1'b0;
      return;
    end

    // Check each first beat of a completion once per presentation
    if (vif[x].tx_cpl_valid === 1'b1 && vif[x].tx_sop === 1'b1) begin
      if (!shown[x] || shown_hdr[x] != vif[x].tx_hdr) check_cpl(x, vif[x].tx_hdr);
      shown[x] = vif[x].tx_cpl_ready !== 1'b1;
      shown_hdr[x] = vif[x].tx_hdr;
    end else begin
      shown[x] = 1'b0;
    end

    // End a request at the last beat of the completion that ends it
    if (vif[x].tx_cpl_valid === 1'b1 && vif[x].tx_cpl_ready === 1'b1) begin
      if (vif[x].tx_sop) leaving_hdr[x] = vif[x].tx_hdr;
      if (vif[x].tx_eop && bn_scoreboard::cpl_ends_read(leaving_hdr[x])) finish(x, leaving_hdr[x]);
    end

    // Record each request at its first beat, and drop it at its last beat when malformed
    if (vif[x].rx_np_valid === 1'b1 && vif[x].rx_np_ready === 1'b1) begin
      if (vif[x].rx_sop) begin
        arriving[x] = new(vif[x].rx_hdr, vif[x].rx_bar, cycle[x], epoch[x]);
        open[x][arriving[x].key].push_back(arriving[x]);
        recorded[x][epoch[x]]++;
      end
      if (arriving[x] != null) begin
        read = arriving[x];
        read.dwords += int'(vif[x].rx_dw_count);
        if (vif[x].rx_eop) begin
          arriving[x] = null;
          read.whole  = 1'b1;
          if (read.malformed()) begin
            malformed[x]++;
            remove_open(x, read);
          end
        end
      end
    end
  endfunction
endclass

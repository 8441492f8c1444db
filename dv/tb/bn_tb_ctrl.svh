// PCIe endpoint controller model of one side

typedef struct {
  int unsigned cycle;
  logic [MSIX_VEC_W-1:0] vector;
  int unsigned p_taken;
} bn_msix_evt_t;

typedef struct {
  int unsigned cycle;
  bn_err_e kind;
  logic [HDR_W-1:0] hdr;
} bn_err_rpt_t;

typedef struct {
  int unsigned due;
  int unsigned kind;
  int unsigned amount;
} bn_cred_ret_t;

class bn_ctrl_model #(
    parameter int unsigned DATA_W = 512
);
  localparam int unsigned LANES = DATA_W / 32;
  localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1);

  // Credit kinds in the order PH, PD, NPH, NPD, CplH, CplD
  localparam int unsigned CRED_KINDS = 6;

  virtual bn_tb_side_if #(DATA_W) vif;
  string name;
  int side;

  // Receive driver
  bn_tlp rx_queue[$];
  int unsigned rx_gap_max;
  int unsigned rx_taken;
  int unsigned rx_passed;
  int unsigned rx_first[3];
  bn_tlp rx_cur;
  int unsigned rx_beat;
  bit rx_presenting;

  // Idle cycles drawn between the beats of one TLP, none while the maximum is 0
  int unsigned rx_beat_gap_min;
  int unsigned rx_beat_gap_max;
  int unsigned rx_beat_idle;
  bit rx_beat_held;

  // Transmit ready policy per channel. A percentage of 0 holds ready low, and a nonzero
  // period raises it for one cycle in every period instead, in the cycle whose count from
  // the opening of the port equals the offset. Under any other policy ready is low for at
  // most tx_stall_max cycles in a row.
  int unsigned tx_ready_pct[3];
  int unsigned tx_ready_period[3];
  int unsigned tx_ready_offset[3];
  int unsigned tx_stall_max;
  int unsigned tx_phase[3];
  int unsigned tx_low_run[3];
  bit tx_free_driven[3];

  // Transmit ready checks
  logic [2:0] tx_ready_prev;
  logic [2:0] tx_valid_prev;
  logic tx_sop_prev;
  logic [HDR_W-1:0] tx_hdr_prev;
  int unsigned tx_low_seen[3];
  int unsigned tx_low_idle[3];
  int unsigned tx_first_checked;
  int unsigned tx_first_wait;

  // Transmit sink
  mailbox #(bn_tlp) tx_mbx;
  bn_tlp tx_cur;
  bn_class_e tx_cls;
  bit tx_in_tlp;
  int unsigned tx_dw_seen;
  int unsigned tx_p_taken;
  int unsigned tx_stall_cycles;
  int unsigned tx_last_cycle;
  int unsigned tx_cut;
  int unsigned tx_first[3];
  logic [HDR_W-1:0] tx_first_hdr[3];

  // Transmit credits
  int unsigned cred_adv[CRED_KINDS];
  bit cred_inf[CRED_KINDS];
  int unsigned cred_out[CRED_KINDS];
  int unsigned cred_returned[CRED_KINDS];
  int unsigned cred_delay;
  bn_cred_ret_t cred_pending[$];

  // Link state and L1 entry
  bn_link_e link;
  bit l1_enable;
  int unsigned l1_entry_delay;
  int unsigned l1_exit_delay;
  int unsigned link_timer;
  bit l1_entering;
  int unsigned link_changed_cycle;
  int unsigned l1_entries;
  int unsigned permit_rise_cycle;
  bit permit_seen;

  // MSI-X and error report sinks
  int unsigned msix_ready_pct;
  int unsigned err_ready_pct;
  bn_msix_evt_t msix_log[$];
  mailbox #(bn_err_rpt_t) err_mbx;

  int unsigned cycle;
  int unsigned violations;
  real period_ns;
  bn_ctrl_model #(DATA_W) peer;

  function new(string side_name, int side_index, virtual bn_tb_side_if #(DATA_W) side_vif);
    name = side_name;
    side = side_index;
    vif = side_vif;
    tx_mbx = new();
    err_mbx = new();
    rx_gap_max = 0;
    rx_taken = 0;
    rx_passed = 0;
    rx_presenting = 1'b0;
    rx_beat_gap_min = 0;
    rx_beat_gap_max = 0;
    rx_beat_idle = 0;
    rx_beat_held = 1'b0;
    foreach (tx_ready_pct[i]) begin
      tx_ready_pct[i] = 100;
      tx_ready_period[i] = 0;
      tx_ready_offset[i] = 0;
      tx_phase[i] = 0;
      tx_first_hdr[i] = '0;
      tx_low_run[i] = 0;
      tx_free_driven[i] = 1'b0;
      tx_low_seen[i] = 0;
      tx_low_idle[i] = 0;
    end
    tx_stall_max = 16;
    tx_ready_prev = '0;
    tx_valid_prev = '0;
    tx_sop_prev = 1'b0;
    tx_hdr_prev = '0;
    tx_first_checked = 0;
    tx_first_wait = 0;
    tx_in_tlp = 1'b0;
    tx_p_taken = 0;
    tx_stall_cycles = 0;
    tx_last_cycle = 0;
    tx_cut = 0;
    rx_first = '{0, 0, 0};
    tx_first = '{0, 0, 0};
    cred_adv = '{64, 1024, 64, 64, 127, 2047};
    cred_inf = '{0, 0, 0, 0, 1, 1};
    cred_delay = 20;
    link = LINK_L0;
    l1_enable = 1'b0;
    l1_entry_delay = 16;
    l1_exit_delay = 40;
    l1_entering = 1'b0;
    l1_entries = 0;
    permit_seen = 1'b0;
    msix_ready_pct = 100;
    err_ready_pct = 100;
    cycle = 0;
    violations = 0;
    period_ns = 2.222;
    peer = null;
    foreach (cred_out[i]) begin
      cred_out[i] = 0;
      cred_returned[i] = 0;
    end
  endfunction

  function void violation(string text);
    violations++;
    $display("[%0t] %s ERROR %s", $time, name, text);
  endfunction

  // Idle values before the first clock
  function void drive_idle();
    vif.rx_hdr = '0;
    vif.rx_data = '0;
    vif.rx_sop = 1'b0;
    vif.rx_eop = 1'b0;
    vif.rx_dw_count = '0;
    vif.rx_bar = BAR_NONE;
    vif.rx_p_valid = 1'b0;
    vif.rx_np_valid = 1'b0;
    vif.rx_cpl_valid = 1'b0;
    vif.tx_p_ready = 1'b0;
    vif.tx_np_ready = 1'b0;
    vif.tx_cpl_ready = 1'b0;
    vif.msix_ready = 1'b0;
    vif.err_ready = 1'b0;
    vif.link_state = link;
    drive_credits();
  endfunction

  function void drive_credits();
    vif.cred_ph_limit <= CRED_HDR_W'(cred_adv[0] + cred_returned[0]);
    vif.cred_pd_limit <= CRED_DATA_W'(cred_adv[1] + cred_returned[1]);
    vif.cred_nph_limit <= CRED_HDR_W'(cred_adv[2] + cred_returned[2]);
    vif.cred_npd_limit <= CRED_DATA_W'(cred_adv[3] + cred_returned[3]);
    vif.cred_cplh_limit <= CRED_HDR_W'(cred_adv[4] + cred_returned[4]);
    vif.cred_cpld_limit <= CRED_DATA_W'(cred_adv[5] + cred_returned[5]);
    vif.cred_ph_inf <= cred_inf[0];
    vif.cred_pd_inf <= cred_inf[1];
    vif.cred_nph_inf <= cred_inf[2];
    vif.cred_npd_inf <= cred_inf[3];
    vif.cred_cplh_inf <= cred_inf[4];
    vif.cred_cpld_inf <= cred_inf[5];
  endfunction

  function void send(bn_tlp tlp);
    rx_queue.push_back(tlp);
  endfunction

  // Give up the TLP being presented, as when this side is reset
  function void abort_rx();
    rx_presenting = 1'b0;
    rx_beat_idle = 0;
    rx_beat_held = 1'b0;
    vif.rx_p_valid   <= 1'b0;
    vif.rx_np_valid  <= 1'b0;
    vif.rx_cpl_valid <= 1'b0;
  endfunction

  function bit rx_idle();
    return rx_queue.size() == 0 && !rx_presenting;
  endfunction

  task run();
    fork
      forever begin
        @(posedge vif.clk);
        cycle++;
        rx_step();
        tx_step();
        side_step();
      end
    join_none
  endtask

  // Drive one beat of the current receive TLP
  function void rx_drive_beat();
    int unsigned first_dw;
    int unsigned count;
    logic [DATA_W-1:0] data;
    first_dw = rx_beat * LANES;
    count = rx_cur.payload_dw() > first_dw ? rx_cur.payload_dw() - first_dw : 0;
    if (count > LANES) count = LANES;
    data = '0;
    for (int unsigned j = 0; j < count; j++) begin
      data[32*j+:32] = bn_ref_model::payload_dword(rx_cur, first_dw + j);
    end
    vif.rx_hdr <= (rx_beat == 0) ? rx_cur.hdr : '0;
    vif.rx_data <= data;
    vif.rx_sop <= rx_beat == 0;
    vif.rx_eop <= rx_beat + 1 == rx_cur.beats(DATA_W);
    vif.rx_dw_count <= DW_CNT_W'(count);
    vif.rx_bar <= (rx_beat == 0) ? rx_cur.bar : BAR_NONE;
    vif.rx_p_valid <= rx_cur.cls() == CLS_P;
    vif.rx_np_valid <= rx_cur.cls() == CLS_NP;
    vif.rx_cpl_valid <= rx_cur.cls() == CLS_CPL;
  endfunction

  function bit rx_ready_of(bn_class_e cls);
    case (cls)
      CLS_P:   return vif.rx_p_ready;
      CLS_NP:  return vif.rx_np_ready;
      default: return vif.rx_cpl_ready;
    endcase
  endfunction

  int unsigned rx_gap_left = 0;

  function void rx_step();
    // Retire a transferred beat
    if (rx_presenting && !rx_beat_held && rx_ready_of(rx_cur.cls())) begin
      if (rx_beat == 0) begin
        bn_class_e taken_cls;
        taken_cls = rx_cur.cls();
        rx_first[int'(taken_cls)] += 1;
        rx_cur.t_enter = $realtime;
        rx_cur.enter_cycle = cycle;
        if (peer != null) rx_cur.enter_stall = peer.tx_stall_cycles;
      end
      rx_beat++;
      if (rx_beat == rx_cur.beats(DATA_W)) begin
        rx_presenting = 1'b0;
        rx_taken++;
        rx_gap_left = (rx_gap_max == 0) ? 0 : $urandom_range(rx_gap_max);
      end else if (rx_beat_gap_max != 0) begin
        rx_beat_idle = $urandom_range(rx_beat_gap_max, rx_beat_gap_min);
      end
    end

    // Start the next TLP once its release time has come
    if (!rx_presenting && rx_gap_left > 0) begin
      rx_gap_left--;
    end else if (!rx_presenting && rx_queue.size() > 0) begin
      if (rx_queue[0].t_release <= $realtime) begin
        rx_cur = rx_queue.pop_front();
        rx_beat = 0;
        rx_presenting = 1'b1;
      end
    end

    // Let a forwarded write pass a request or completion that cannot enter, and
    // a completion pass a request, as the controller's separate queues allow.
    // This is also done for a first beat already presented, because the ready
    // of its channel can fall after it was chosen.
    if (rx_presenting && rx_beat == 0 && rx_cur.cls() != CLS_P && !rx_ready_of(rx_cur.cls())) begin
      int first_p;
      int first_cpl;
      int pick;
      first_p = -1;
      first_cpl = -1;
      pick = -1;

      // Only the oldest write and the oldest completion can pass, so each class stays in order.
      // A completion never passes an earlier write.
      foreach (rx_queue[i]) begin
        if (first_p < 0 && rx_queue[i].cls() == CLS_P) first_p = i;
        if (first_cpl < 0 && rx_queue[i].cls() == CLS_CPL) first_cpl = i;
      end
      if (first_p >= 0 && rx_queue[first_p].t_release <= $realtime && rx_ready_of(
              CLS_P
          ) && rx_queue[first_p].bar != BAR_0) begin
        pick = first_p;
      end else if (first_cpl >= 0 && (first_p < 0 || first_cpl < first_p) && rx_cur.cls() == CLS_NP &&
                   rx_queue[first_cpl].t_release <= $realtime && rx_ready_of(
              CLS_CPL
          )) begin
        pick = first_cpl;
      end
      if (pick >= 0) begin
        rx_queue.push_front(rx_cur);
        rx_cur = rx_queue[pick+1];
        rx_queue.delete(pick + 1);
        rx_passed++;
      end
    end

    // Hold valid low between beats while a drawn gap lasts
    rx_beat_held = rx_presenting && rx_beat_idle > 0;
    if (rx_beat_held) begin
      rx_beat_idle--;
      vif.rx_p_valid <= 1'b0;
      vif.rx_np_valid <= 1'b0;
      vif.rx_cpl_valid <= 1'b0;
    end else if (rx_presenting) begin
      rx_drive_beat();
    end else begin
      vif.rx_p_valid <= 1'b0;
      vif.rx_np_valid <= 1'b0;
      vif.rx_cpl_valid <= 1'b0;
      vif.rx_sop <= 1'b0;
      vif.rx_eop <= 1'b0;
    end
  endfunction

  // Credits a TLP needs, by kind index
  function void credit_need(bn_tlp tlp, output int unsigned hdr_kind,
                            output int unsigned data_need);
    int unsigned bytes;
    bytes = hdr_has_data(tlp.hdr) ? tlp.len_dw() * 4 : 0;
    data_need = (bytes + 15) / 16;
    case (tlp.cls())
      CLS_P:   hdr_kind = 0;
      CLS_NP:  hdr_kind = 2;
      default: hdr_kind = 4;
    endcase
  endfunction

  function void take_credits(bn_tlp tlp);
    int unsigned  kind;
    int unsigned  data_need;
    bn_cred_ret_t entry;
    credit_need(tlp, kind, data_need);
    if (!cred_inf[kind] && cred_out[kind] + 1 > cred_adv[kind])
      violation($sformatf("header credit overrun kind %0d: %s", kind, tlp.describe()));
    if (!cred_inf[kind+1] && cred_out[kind+1] + data_need > cred_adv[kind+1])
      violation($sformatf("data credit overrun kind %0d: %s", kind + 1, tlp.describe()));
    cred_out[kind] += 1;
    cred_out[kind+1] += data_need;
    entry.due = cycle + cred_delay;
    entry.kind = kind;
    entry.amount = 1;
    cred_pending.push_back(entry);
    entry.kind   = kind + 1;
    entry.amount = data_need;
    cred_pending.push_back(entry);
  endfunction

  // Phase count of the first open cycle, so that ready is high when the count reaches 0
  function int unsigned phase_start(int c);
    if (tx_ready_period[c] == 0) return 0;
    return (tx_ready_period[c] - tx_ready_offset[c] % tx_ready_period[c]) % tx_ready_period[c];
  endfunction

  // Pulse a channel's ready from the next cycle on, or give it back to the percentage
  function void set_ready_pulse(int c, int unsigned period, int unsigned offset = 0);
    tx_ready_period[c] = period;
    tx_ready_offset[c] = offset;
    tx_phase[c] = phase_start(c);
  endfunction

  // Decide one channel's next ready from its policy and the link alone. It never looks at
  // the bridge's valids, as the transmit port rules require of a controller.
  function bit tx_ready_decide(int c, bit gate);
    bit ready;
    tx_free_driven[c] = gate && (tx_ready_pct[c] != 0 || tx_ready_period[c] != 0);
    if (!gate) begin
      tx_low_run[c] = 0;
      tx_phase[c]   = phase_start(c);
      return 1'b0;
    end

    // Draw in every open cycle, so that the random sequence does not depend on the policy
    ready = $urandom_range(99) < tx_ready_pct[c];

    // Held low
    if (!tx_free_driven[c]) begin
      tx_low_run[c] = 0;
      return 1'b0;
    end

    // Pulse or random, with the stall bounded across a change of policy too
    if (tx_ready_period[c] != 0) begin
      ready = tx_phase[c] == 0;
      tx_phase[c] = (tx_phase[c] + 1) % tx_ready_period[c];
    end
    if (tx_low_run[c] >= tx_stall_max) ready = 1'b1;
    tx_low_run[c] = ready ? 0 : tx_low_run[c] + 1;
    return ready;
  endfunction

  // Check the ready rule on both sides of the port
  function void tx_ready_check(logic [2:0] valids, logic [2:0] readies);
    bit held;

    // A first beat that was not taken stays on its channel in L0 until it has been shown for
    // 16 cycles
    if (tx_valid_prev != 0 && tx_sop_prev && (tx_valid_prev & tx_ready_prev) == 0 &&
        tx_first_wait < 16 && vif.link_state == LINK_L0) begin
      tx_first_checked++;
      held = valids == tx_valid_prev && vif.tx_sop && tx_hdr_prev == vif.tx_hdr;
      if (!held)
        violation($sformatf(
                  "first beat %h withdrawn from channel mask %b after %0d cycles without being taken",
                  tx_hdr_prev,
                  tx_valid_prev,
                  tx_first_wait
                  ));
    end
    if (valids != 0 && vif.tx_sop && (valids & readies) == 0) begin
      held = valids == tx_valid_prev && tx_sop_prev && tx_hdr_prev == vif.tx_hdr;
      tx_first_wait = held ? tx_first_wait + 1 : 1;
    end else begin
      tx_first_wait = 0;
    end

    // Under a policy that is not held, ready rises within tx_stall_max cycles, valid or not
    for (int c = 0; c < 3; c++) begin
      if (!tx_free_driven[c] || readies[c]) begin
        tx_low_seen[c] = 0;
        tx_low_idle[c] = 0;
        continue;
      end
      tx_low_seen[c]++;
      if (!valids[c]) tx_low_idle[c]++;
      if (tx_low_seen[c] == tx_stall_max + 1)
        violation($sformatf(
                  "transmit ready of channel %0d low for %0d cycles under a free policy, %0d of them without valid",
                  c,
                  tx_low_seen[c],
                  tx_low_idle[c]
                  ));
    end
  endfunction

  function void tx_step();
    logic [2:0] valids;
    logic [2:0] readies;
    bn_class_e cls;
    int unsigned count;
    bit gate;
    valids  = {vif.tx_cpl_valid, vif.tx_np_valid, vif.tx_p_valid};
    readies = {vif.tx_cpl_ready, vif.tx_np_ready, vif.tx_p_ready};

    // Cut a partial TLP when this side's logic resets
    if (vif.rst) begin
      if (tx_in_tlp) tx_cut++;
      tx_in_tlp = 1'b0;
      if (valids != 0) violation("transmit valid during reset");
    end else begin
      tx_ready_check(valids, readies);
      if ($countones(valids) > 1) violation($sformatf("several transmit valids %b", valids));
      if (valids != 0 && !tx_in_tlp && link != LINK_L0 && cycle > link_changed_cycle + 2)
        violation($sformatf("TLP presented while link state is %0d", link));
      if ((valids & ~readies) != 0) tx_stall_cycles++;
      if ((valids & readies) != 0) begin
        cls = valids[0] ? CLS_P : valids[1] ? CLS_NP : CLS_CPL;
        if (vif.tx_sop) begin
          if (tx_in_tlp) violation("start of TLP inside a TLP");
          tx_cur = new();
          tx_cur.hdr = vif.tx_hdr;
          tx_cur.t_leave = $realtime;
          tx_cur.enter_cycle = cycle;
          tx_cur.enter_stall = tx_stall_cycles;
          tx_cls = cls;
          tx_in_tlp = 1'b1;
          tx_first[int'(cls)] += 1;
          tx_first_hdr[int'(cls)] = vif.tx_hdr;
          if (tx_cur.cls() != cls)
            violation($sformatf("TLP on the wrong channel %0d: %s", cls, tx_cur.describe()));
          take_credits(tx_cur);
        end else if (!tx_in_tlp || cls != tx_cls) begin
          violation("transmit beat outside a TLP");
        end
        if (tx_in_tlp) begin
          count = int'(vif.tx_dw_count);
          for (int unsigned j = 0; j < count; j++) begin
            for (int b = 0; b < 4; b++) tx_cur.payload.push_back(vif.tx_data[32*j+8*b+:8]);
          end
          if (vif.tx_eop) begin
            tx_in_tlp = 1'b0;
            tx_last_cycle = cycle;
            if (cls == CLS_P) begin
              tx_p_taken++;
              tx_cur.p_index = tx_p_taken;
            end
            if (hdr_has_data(tx_cur.hdr) && tx_cur.payload_dw() != tx_cur.len_dw())
              violation($sformatf(
                        "payload of %0d dwords: %s", tx_cur.payload_dw(), tx_cur.describe()));
            void'(tx_mbx.try_put(tx_cur));
          end
        end
      end
    end

    // Discard a partial TLP once the link is down
    if (link == LINK_DOWN && tx_in_tlp) begin
      tx_in_tlp = 1'b0;
      tx_cut++;
    end

    // Return credits that are due
    for (int i = cred_pending.size() - 1; i >= 0; i--) begin
      if (cred_pending[i].due <= cycle) begin
        cred_out[cred_pending[i].kind] -= cred_pending[i].amount;
        cred_returned[cred_pending[i].kind] += cred_pending[i].amount;
        cred_pending.delete(i);
      end
    end
    drive_credits();

    // Keep this cycle's port for the next one's checks
    tx_ready_prev = readies;
    tx_valid_prev = vif.rst ? 3'b000 : valids;
    tx_sop_prev = vif.tx_sop;
    tx_hdr_prev = vif.tx_hdr;

    // Backpressure, and no transmit while the link leaves L0
    gate = link == LINK_L0 && !l1_entering;
    vif.tx_p_ready   <= tx_ready_decide(0, gate);
    vif.tx_np_ready  <= tx_ready_decide(1, gate);
    vif.tx_cpl_ready <= tx_ready_decide(2, gate);
  endfunction

  function void set_link(bn_link_e state);
    // Credits restart from the advertised values, also for a TLP taken as the link fell
    if (state == LINK_DOWN || link == LINK_DOWN) begin
      foreach (cred_out[i]) begin
        cred_out[i] = 0;
        cred_returned[i] = 0;
      end
      cred_pending.delete();
      l1_entering = 1'b0;
    end
    link = state;
    link_changed_cycle = cycle;
  endfunction

  function void side_step();
    bn_msix_evt_t msix;
    bn_err_rpt_t  report;

    // Readies stay low while the logic behind them is in reset
    if (vif.rst && (vif.rx_p_ready || vif.rx_np_ready || vif.rx_cpl_ready))
      violation("receive ready high during reset");

    // L1 entry handshake and exit on wake
    if (vif.l1_permit && !permit_seen) permit_rise_cycle = cycle;
    permit_seen = vif.l1_permit;
    if (link == LINK_L0 && l1_enable && !l1_entering && vif.l1_permit && !tx_in_tlp) begin
      l1_entering = 1'b1;
      link_timer  = l1_entry_delay;
    end else if (link == LINK_L0 && l1_entering) begin
      if (link_timer == 0) begin
        l1_entering = 1'b0;
        l1_entries++;
        set_link(LINK_L1);
      end else begin
        link_timer--;
      end
    end else if (link == LINK_L1) begin
      if (vif.wake && link_timer == 0) link_timer = l1_exit_delay;
      else if (link_timer > 1) link_timer--;
      else if (link_timer == 1) begin
        link_timer = 0;
        set_link(LINK_L0);
      end
    end
    vif.link_state <= link;

    // MSI-X requests, ordered after every posted TLP already taken
    if (vif.msix_valid && vif.msix_ready) begin
      msix.cycle   = cycle;
      msix.vector  = vif.msix_vector;
      msix.p_taken = tx_p_taken;
      msix_log.push_back(msix);
    end
    vif.msix_ready <= $urandom_range(99) < msix_ready_pct;

    // Error reports
    if (vif.err_valid && vif.err_ready) begin
      report.cycle = cycle;
      report.kind  = bn_err_e'(vif.err_type);
      report.hdr   = vif.err_hdr;
      void'(err_mbx.try_put(report));
    end
    vif.err_ready <= $urandom_range(99) < err_ready_pct;
  endfunction
endclass

// Top-level tests of the bridge

class bn_tests #(
    parameter int unsigned DATA_W = 512
);
  typedef bn_env#(DATA_W) env_t;
  env_t  env;
  string vectors;
  bit    skip_read_wait;

  localparam logic [63:0] BAR0 = env_t::BAR0_BASE;
  localparam logic [63:0] BAR2 = env_t::BAR2_BASE;
  localparam logic [63:0] BAR4 = env_t::BAR4_BASE;

  function new(env_t test_env);
    env = test_env;
    if (!$value$plusargs("VECTORS=%s", vectors)) vectors = "dv/tests/cases/xlat_vectors.hex";
    skip_read_wait = $test$plusargs("NO_READ_WAIT");
  endfunction

  static function logic [63:0] off(int unsigned value);
    return {32'd0, value};
  endfunction

  function void say(string text);
    $display("[%0t] %s: %s", $time, env.test_name, text);
  endfunction

  task cycles(int unsigned count, int s = 0);
    repeat (count) @(posedge env.ctrl[s].vif.clk);
  endtask

  function logic [63:0] seg_address(int s, int unsigned seg, int unsigned offset);
    return BAR4 + (off(seg) << env.model.seg_log2(s)) + off(offset);
  endfunction

  bit started = 1'b0;

  // Bring the bridge up once per simulation and configure it for each test
  task setup(bit reads = 1'b1);
    if (!started) begin
      env.reset_all();
      env.start();
      started = 1'b1;
    end
    say("configuring both sides");
    env.configure(0);
    env.configure(1);
    env.drain();
    if (reads && !skip_read_wait) env.wait_quarantine();
  endtask

  task run(string name);
    case (name)
      "posted": test_posted();
      "xlat_vectors": test_xlat_vectors();
      "window_end": test_window_end();
      "rid_miss": test_rid_miss();
      "cross_4k": test_cross_4k();
      "poison": test_poison();
      "cfg_b2b": test_cfg_b2b();
      "reset_mid": test_reset_mid();
      "perf": test_perf();
      "reads": test_reads();
      "read_perf": test_read_perf();
      "tx_stall": test_tx_stall();
      "tags_busy": test_tags_busy();
      "rid_rewrite": test_rid_rewrite();
      "regs": test_regs();
      "power": test_power();
      "link_down": test_link_down();
      "credits": test_credits();
      "l1_reads": test_l1_reads();
      "cpl_timeout_reset": test_cpl_timeout_reset();
      "np_arrival": test_np_arrival();
      "ido_held": test_ido_held();
      "ido_fill": test_ido_fill();
      "split_down": test_split_down();
      "cpl_timeout": test_cpl_timeout();
      "read_leak": test_read_leak();
      "peer_reads_full": test_peer_reads_full();
      "bme_clear": test_bme_clear();
      "msix": test_msix();
      "down_owed": test_down_owed();
      "l1_doorbell": test_l1_doorbell();
      "idle_gaps": test_idle_gaps();
      "ro_cpl": test_ro_cpl();
      "cpl_reg_mix": test_cpl_reg_mix();
      "stopped_clock": test_stopped_clock();
      "power_mixed": test_power_mixed();
      "reset_first_cycle": test_reset_first_cycle();
      "reset_held_edge": test_reset_held_edge();
      "down_drain": test_down_drain();
      "l1_every_offset": test_l1_every_offset();
      "reg_upper": test_reg_upper();
      "l1_peer_reset": test_l1_peer_reset();
      "cpl_flush": test_cpl_flush();
      "np_discard": test_np_discard();
      "cpl_flush_short": test_cpl_flush_short();
      "credit_tight": test_credit_tight();
      "rr_np_credit": test_rr_np_credit();
      "cpl_glitch": test_cpl_glitch();
      "gen_burst": test_gen_burst();
      "cpl_glitch_short": test_cpl_glitch_short();
      "cpl_gap_down": test_cpl_gap_down();
      "stopped_reset": test_stopped_reset();
      "stopped_handshake": test_stopped_handshake();
      "refusal_window": test_refusal_window();
      "refusal_window_ba": test_refusal_window_ba();
      "hold_late_header": test_hold_late_header();
      "timeout_at_port": test_timeout_at_port();
      "egress_bme_held": test_egress_bme_held();
      "egress_bme_short": test_egress_bme_short();
      "egress_bme_long": test_egress_bme_long();
      "egress_bme_long_ready": test_egress_bme_long_ready();
      "egress_requester_down": test_egress_requester_down();
      "requester_down_ready": test_requester_down_ready();
      "cpl_held_l1": test_cpl_held_l1();
      "cpl_withdrawn_l1": test_cpl_withdrawn_l1();
      "tx_ready_pulse": test_tx_ready_pulse();
      "ur_cpl_types": test_ur_cpl_types();
      "ep_read": test_ep_read();
      "l1_hyst_raise": test_l1_hyst_raise();
      "l1_peer_unclocked": test_l1_peer_unclocked();
      "reset_held_writes": test_reset_held_writes();
      "meet_cpl_down": test_meet_cpl_down();
      "meet_timeout_down": test_meet_timeout_down();
      "meet_timeout_bme": test_meet_timeout_bme();
      "meet_timeout_discard": test_meet_timeout_discard();
      "review_tx_back_to_back": test_review_tx_back_to_back();
      "review_credit_window": test_review_credit_window();
      "review_cpl_malformed": test_review_cpl_malformed();
      "review_cpl_overlong": test_review_cpl_overlong();
      "review_cpl_split_malformed": test_review_cpl_split_malformed();
      "review_flush_offsets": test_review_flush_offsets();
      "review_orphan_late": test_review_orphan_late();
      "review_timeout_flush": test_review_timeout_flush();
      "cfg_ports": test_cfg_ports();
      "bar_sizes": test_bar_sizes();
      "err_overflow": test_err_overflow();
      "np_order": test_np_order();
      "reg_bytes": test_reg_bytes();
      "tag_order": test_tag_order();
      "drain_gapped": test_drain_gapped();
      "malformed_kinds": test_malformed_kinds();
      "cpl_lock_poison": test_cpl_lock_poison();
      "rid_lowest": test_rid_lowest();
      "reset_values": test_reset_values();
      "tx_beats": test_tx_beats();
      "rx_ready_hold": test_rx_ready_hold();
      "rx_ready_other": test_rx_ready_other();
      "table_hold": test_table_hold();
      "drain_gapped_short": test_drain_gapped_short();
      "owed_peer_read": test_owed_peer_read();
      "owed_bar2_read": test_owed_bar2_read();
      "owed_hyst0": test_owed_hyst0();
      "owed_peer_writes": test_owed_peer_writes();
      "own_regs_idle": test_own_regs_idle();
      "own_regs_idle_ba": test_own_regs_idle_ba();
      "busy_credit": test_busy_credit();
      "stay_regs": test_stay_regs();
      "stay_refused": test_stay_refused();
      "stay_types": test_stay_types();
      "stay_malformed": test_stay_malformed();
      "stay_cpl": test_stay_cpl();
      "stay_quarantine": test_stay_quarantine();
      "down_return_first": test_down_return_first();
      "down_peer_stopped": test_down_peer_stopped();
      "down_cut_posted": test_down_cut_posted();
      "short_down_seen": test_short_down_seen();
      "short_down_one": test_short_down_one();
      "downs_in_row": test_downs_in_row();
      "downs_in_row_short": test_downs_in_row_short();
      "orphan_read", "orphan_bme", "orphan_peer", "orphan_return": run_orphan(name);
      "stopdown_cpl": test_stopdown_cpl();
      "stopdown_owed": test_stopdown_owed();
      "stopdown_event": test_stopdown_event();
      "stopdown_four": test_stopdown_four();
      "stale_peer_read": test_stale_peer_read();
      "stale_cpl_data": test_stale_cpl_data();
      "stale_owed_sweep": test_stale_owed_sweep();
      "random": test_random();
      default: env.check(1'b0, {"no test named ", name});
    endcase
  endtask

  `include "bn_tests_posted.svh"
  `include "bn_tests_reads.svh"
  `include "bn_tests_regs.svh"
  `include "bn_tests_power.svh"
  `include "bn_tests_reset.svh"
  `include "bn_tests_stopclk.svh"
  `include "bn_tests_refusal.svh"
  `include "bn_tests_egress.svh"
  `include "bn_tests_port.svh"
  `include "bn_tests_meet.svh"
  `include "bn_tests_review.svh"
  `include "bn_tests_down_orphan.svh"
  `include "bn_tests_gaps.svh"
  `include "bn_tests_rules.svh"
  `include "bn_tests_owed.svh"
  `include "bn_tests_local.svh"
  `include "bn_tests_busy.svh"
  `include "bn_tests_stay.svh"
  `include "bn_tests_orphan.svh"
  `include "bn_tests_stopdown.svh"
  `include "bn_tests_stale.svh"
  `include "bn_tests_cut.svh"
  `include "bn_tests_downs.svh"
  `include "bn_random.svh"
endclass

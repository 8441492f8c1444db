// Egress arbiter and output register

module bn_tx_arb
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W   = 512,
    parameter int unsigned NUM_SRC  = 4,
    parameter int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1),
    parameter int unsigned NEED_W   = $clog2(MAX_PAYLOAD_BYTES / 16 + 1)
) (
    input logic clk,
    input logic rst,
    input logic clk_egr,
    input bn_link_e link,

    // Head of each source
    input logic [NUM_SRC-1:0]               head_valid,
    input logic [NUM_SRC-1:0][   HDR_W-1:0] head_hdr,
    input logic [NUM_SRC-1:0][  DATA_W-1:0] head_data,
    input logic [NUM_SRC-1:0]               head_sop,
    input logic [NUM_SRC-1:0]               head_eop,
    input logic [NUM_SRC-1:0][DW_CNT_W-1:0] head_dw_count,
    input logic [NUM_SRC-1:0]               head_internal,
    input logic [NUM_SRC-1:0][  NEED_W-1:0] head_need,

    // Entry behind each head
    input logic [NUM_SRC-1:0]               next_valid,
    input logic [NUM_SRC-1:0][   HDR_W-1:0] next_hdr,
    input logic [NUM_SRC-1:0][  DATA_W-1:0] next_data,
    input logic [NUM_SRC-1:0]               next_sop,
    input logic [NUM_SRC-1:0]               next_eop,
    input logic [NUM_SRC-1:0][DW_CNT_W-1:0] next_dw_count,
    input logic [NUM_SRC-1:0]               next_internal,
    input logic [NUM_SRC-1:0][  NEED_W-1:0] next_need,

    // Sources held back while their discard runs, with a first beat not yet taken withdrawn
    input logic [NUM_SRC-1:0] dropping,

    // Controller transmit stream and credits
    bn_tlp_if.src tx,
    input logic [CRED_HDR_W-1:0] ph_avail,
    input logic [CRED_DATA_W-1:0] pd_avail,
    input logic [CRED_HDR_W-1:0] nph_avail,
    input logic [CRED_HDR_W-1:0] cplh_avail,
    input logic [CRED_DATA_W-1:0] cpld_avail,
    output logic take,
    output bn_class_e take_class,
    output logic [CRED_DATA_W-1:0] take_data,

    // Beats leaving and TLPs open per source
    output logic [NUM_SRC-1:0] taken_src,
    output logic taken_eop,
    output logic [NUM_SRC-1:0] open_src,
    output logic busy,
    output logic held
);

  localparam int unsigned NUM_CHAN = 3;
  // A first beat stays on the port this many cycles before another channel may replace it, and
  // is replaced at most once
  localparam int unsigned SHOW_CYCLES = 16;
  localparam int unsigned SHOW_W = $clog2(SHOW_CYCLES);

  // Source order of every per-source port
  typedef enum logic [1:0] {
    SRC_P   = 2'd0,
    SRC_NP  = 2'd1,
    SRC_CPL = 2'd2,
    SRC_GEN = 2'd3
  } src_e;

  // Entry that a source would load into the output register
  typedef struct packed {
    logic valid;
    logic [HDR_W-1:0] hdr;
    logic [DATA_W-1:0] data;
    logic sop;
    logic eop;
    logic [DW_CNT_W-1:0] dw_count;
    logic [NEED_W-1:0] need;
  } cand_t;

  logic link_l0;
  logic link_down;

  // Output register, control on clk and beat on clk_egr
  logic out_valid;
  src_e out_src;
  logic out_sop;
  logic out_eop;
  logic [NEED_W-1:0] out_need;
  logic in_tlp;
  logic [HDR_W-1:0] out_hdr;
  logic [DATA_W-1:0] out_data;
  logic [DW_CNT_W-1:0] out_dw_count;

  // Registered port state
  logic start_ok_q;
  logic out_shown;
  logic [SHOW_W-1:0] shown_count;
  logic show_done;
  logic first_shown;
  logic [NUM_CHAN-1:0] ready_wait_q;
  logic [NUM_SRC-1:0] withdrawn_q;
  logic port_valid;
  logic [NUM_CHAN-1:0] chan_ready;

  // Arbitration
  logic [1:0] rr_ptr;
  cand_t cand[NUM_SRC];
  logic [NUM_SRC-1:0] cand_internal;
  logic [NUM_SRC-1:0] eligible;
  logic [NUM_SRC-1:0] credit_ok;
  logic sel_any;
  src_e sel_src;
  logic taken;
  logic first_taken;
  logic cancel_first;

  // Output register load
  logic cont_mode;
  logic want_load;
  logic out_load;
  logic other_waiting;
  logic withdraw;
  src_e load_src;
  cand_t load_cand;
  logic out_valid_next;
  logic in_tlp_next;

  // Credits of the first beat on show, per class
  logic [NUM_CHAN-1:0] busy_hdr;
  logic [NEED_W-1:0] busy_data[NUM_CHAN];

  // Nothing leaves while in reset, even in the first cycle of it
  assign link_l0   = !rst && (link == LINK_L0);
  assign link_down = (link == LINK_DOWN);

  function automatic bn_class_e src_class(input src_e src);
    return (src == SRC_P) ? CLS_P : (src == SRC_NP) ? CLS_NP : CLS_CPL;
  endfunction

  function automatic logic [1:0] src_chan(input src_e src);
    return (src == SRC_GEN) ? 2'(SRC_CPL) : 2'(src);
  endfunction

  function automatic logic hdr_fits(input logic [CRED_HDR_W-1:0] hdr_avail, input logic hdr_busy);
    return hdr_avail > CRED_HDR_W'(hdr_busy);
  endfunction

  function automatic logic credits_fit(
      input logic [CRED_HDR_W-1:0] hdr_avail, input logic [CRED_DATA_W-1:0] data_avail,
      input logic hdr_busy, input logic [NEED_W-1:0] data_busy, input logic [NEED_W-1:0] need);
    logic data_fit;
    data_fit = {1'b0, data_avail} >= (CRED_DATA_W + 1)'(data_busy) + (CRED_DATA_W + 1)'(need);
    return hdr_fits(hdr_avail, hdr_busy) && data_fit;
  endfunction

  // Register the link state for the arbiter
  assign chan_ready = {tx.cpl_ready, tx.np_ready, tx.p_ready};

  always_ff @(posedge clk) begin
    if (rst) begin
      start_ok_q <= 1'b0;
    end else begin
      start_ok_q <= (link == LINK_L0);
    end
  end

  // Show a loaded first beat whatever the ready, so that a ready high in any later cycle takes it.
  // A first beat whose source is discarding it is never shown and leaves the register.
  assign cancel_first = out_valid && !in_tlp && dropping[out_src];
  assign out_shown = out_valid && (in_tlp || (start_ok_q && !cancel_first));

  // Keep a started TLP on the port in L1, start new ones only in L0
  assign port_valid = !rst && out_shown && (in_tlp ? !link_down : link_l0);
  assign taken = port_valid && chan_ready[src_chan(out_src)];
  assign first_taken = taken && !in_tlp;

  // Count the cycles a first beat has waited on the port
  assign first_shown = port_valid && !in_tlp;
  assign show_done = (shown_count == SHOW_W'(SHOW_CYCLES - 1));

  always_ff @(posedge clk) begin
    if (rst) begin
      shown_count <= '0;
    end else if (!first_shown || taken) begin
      shown_count <= '0;
    end else if (!show_done) begin
      shown_count <= shown_count + 1'b1;
    end
  end

  // Offer the head, or the entry behind it while the head sits in the output register
  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      if (out_valid && (out_src == src_e'(src))) begin
        cand[src] = '{
            valid: next_valid[src],
            hdr: next_hdr[src],
            data: next_data[src],
            sop: next_sop[src],
            eop: next_eop[src],
            dw_count: next_dw_count[src],
            need: next_need[src]
        };
        cand_internal[src] = next_internal[src];
      end else begin
        cand[src] = '{
            valid: head_valid[src],
            hdr: head_hdr[src],
            data: head_data[src],
            sop: head_sop[src],
            eop: head_eop[src],
            dw_count: head_dw_count[src],
            need: head_need[src]
        };
        cand_internal[src] = head_internal[src];
      end
    end
  end

  // Count a first beat on show as spent, because it can be taken in this cycle. Every earlier
  // take is already out of the egress counts, which bn_credit updates in the cycle after it.
  always_comb begin
    for (int cls = 0; cls < NUM_CHAN; cls++) begin
      busy_hdr[cls]  = out_shown && !in_tlp && (src_class(out_src) == bn_class_e'(cls));
      busy_data[cls] = busy_hdr[cls] ? out_need : '0;
    end
  end

  // Check credits per candidate
  assign credit_ok[SRC_P] = credits_fit(
      ph_avail, pd_avail, busy_hdr[CLS_P], busy_data[CLS_P], cand[SRC_P].need
  );
  assign credit_ok[SRC_NP] = hdr_fits(nph_avail, busy_hdr[CLS_NP]);
  assign credit_ok[SRC_CPL] = credits_fit(
      cplh_avail, cpld_avail, busy_hdr[CLS_CPL], busy_data[CLS_CPL], cand[SRC_CPL].need
  );
  assign credit_ok[SRC_GEN] = credits_fit(
      cplh_avail, cpld_avail, busy_hdr[CLS_CPL], busy_data[CLS_CPL], cand[SRC_GEN].need
  );

  // Find candidates with a first beat and credits, on a channel not waiting for its ready
  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      eligible[src] = cand[src].valid && cand[src].sop && !cand_internal[src] && start_ok_q &&
          credit_ok[src] && !dropping[src] && !ready_wait_q[src_chan(src_e'(src))];
    end
  end

  // Arbitrate round robin, counting a first beat on show as already sent
  always_comb begin
    logic [1:0] base;
    base = (out_shown && !in_tlp) ? 2'(out_src) + 2'd1 : rr_ptr;
    sel_any = 1'b0;
    sel_src = SRC_P;
    for (int offset = NUM_SRC - 1; offset >= 0; offset--) begin
      logic [1:0] index;
      index = base + 2'(offset);
      if (eligible[index]) begin
        sel_any = 1'b1;
        sel_src = src_e'(index);
      end
    end
  end

  // Pick the beat to load, a continuation while a TLP is open or else the arbiter's choice
  assign cont_mode = (out_shown && !out_eop) || (!out_valid && in_tlp);
  assign load_src  = cont_mode ? out_src : sel_src;
  assign load_cand = cand[load_src];

  // Load an empty register
  assign want_load = !out_valid && (in_tlp ? load_cand.valid : sel_any);

  // Withdraw a first beat that has waited SHOW_CYCLES while another channel has a TLP to start,
  // unless it was withdrawn before. The register is emptied and loaded in the next cycle, so that
  // the load select never depends on a ready. A take in the same cycle wins. A generated
  // completion does not count against a forwarded one, because both wait for the same ready.
  always_comb begin
    other_waiting = 1'b0;
    for (int src = 0; src < NUM_SRC; src++) begin
      if (src_chan(src_e'(src)) != src_chan(out_src)) begin
        other_waiting = other_waiting || eligible[src];
      end
    end
  end

  assign withdraw = first_shown && show_done && other_waiting && !withdrawn_q[out_src];

  // Hold a channel back after a withdrawal until its ready has been high, so that a channel
  // whose ready stays low costs the others SHOW_CYCLES once and not at every turn
  always_ff @(posedge clk) begin
    if (rst) begin
      ready_wait_q <= '0;
    end else begin
      for (int chan = 0; chan < NUM_CHAN; chan++) begin
        if (chan_ready[chan]) begin
          ready_wait_q[chan] <= 1'b0;
        end else if (withdraw && (src_chan(out_src) == 2'(chan))) begin
          ready_wait_q[chan] <= 1'b1;
        end
      end
    end
  end

  // Mark a source whose first beat was withdrawn, so that the same TLP stays until taken when it
  // is shown again. It is shown again only after its ready has been high, so a ready that keeps
  // returning high takes it however long each gap is.
  always_ff @(posedge clk) begin
    if (rst) begin
      withdrawn_q <= '0;
    end else if (link_down) begin
      withdrawn_q <= '0;
    end else begin
      for (int src = 0; src < NUM_SRC; src++) begin
        if (dropping[src] || (first_taken && (out_src == src_e'(src)))) begin
          withdrawn_q[src] <= 1'b0;
        end else if (withdraw && (out_src == src_e'(src))) begin
          withdrawn_q[src] <= 1'b1;
        end
      end
    end
  end

  // Compute the next output state
  always_comb begin
    out_valid_next = out_valid;
    in_tlp_next = in_tlp;
    out_load = 1'b0;
    if (link_down) begin
      out_valid_next = 1'b0;
      in_tlp_next = 1'b0;
    end else if (taken) begin
      in_tlp_next = !out_eop;
      out_load = cont_mode ? load_cand.valid : sel_any;
      out_valid_next = out_load;
    end else if (withdraw || cancel_first) begin
      out_valid_next = 1'b0;
    end else if (want_load) begin
      out_load = 1'b1;
      out_valid_next = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
      out_src   <= SRC_P;
      out_sop   <= 1'b0;
      out_eop   <= 1'b0;
      out_need  <= '0;
      in_tlp    <= 1'b0;
      rr_ptr    <= '0;
    end else begin
      out_valid <= out_valid_next;
      in_tlp    <= in_tlp_next;
      if (out_load) begin
        out_src  <= load_src;
        out_sop  <= load_cand.sop;
        out_eop  <= load_cand.eop;
        out_need <= load_cand.need;
      end
      if (first_taken || withdraw) begin
        rr_ptr <= 2'(out_src) + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_egr) begin
    if (out_load) begin
      out_hdr      <= load_cand.hdr;
      out_data     <= load_cand.data;
      out_dw_count <= load_cand.dw_count;
    end
  end

  // Drive the port
  assign tx.hdr = out_hdr;
  assign tx.data = out_data;
  assign tx.sop = out_sop;
  assign tx.eop = out_eop;
  assign tx.dw_count = out_dw_count;
  assign tx.bar = BAR_NONE;
  assign tx.p_valid = port_valid && (out_src == SRC_P);
  assign tx.np_valid = port_valid && (out_src == SRC_NP);
  assign tx.cpl_valid = port_valid && ((out_src == SRC_CPL) || (out_src == SRC_GEN));

  // Spend credits with the first beat
  assign take = first_taken && out_sop;
  assign take_class = src_class(out_src);
  assign take_data = CRED_DATA_W'(out_need);

  // Report what left and what is open to the holding buffers
  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      taken_src[src] = taken && (out_src == src_e'(src));
      open_src[src]  = in_tlp && (out_src == src_e'(src));
    end
  end

  assign taken_eop = taken && out_eop;
  assign busy = out_shown || want_load;
  assign held = out_valid || in_tlp;

endmodule

// Held reset handshake of one crossing half

module bn_ord_hold #(
    parameter int unsigned DRAIN = 0
) (
    input  logic       clk,
    input  logic       rst,
    input  logic       boundary,
    input  logic [1:0] peer_state,
    input  logic       peer_rst,
    input  logic       rst_caught,
    output logic [1:0] state,
    output logic       run,
    output logic       stopping,
    output logic       clear
);

  // Each step changes one bit, so the state crosses as a Gray code
  typedef enum logic [1:0] {
    HOLD_RUN   = 2'b00,
    HOLD_STOP  = 2'b01,
    HOLD_CLEAR = 2'b11,
    HOLD_READY = 2'b10
  } hold_state_e;

  // One spare count keeps the width legal for a drain of zero
  localparam int unsigned DRAIN_W = $clog2(DRAIN + 2);
  localparam logic [1:0] SETTLE_CYCLES = 2'd2;

  hold_state_e state_q;
  hold_state_e state_next;
  hold_state_e peer;
  logic [1:0] peer_sync;
  logic caught_sync;
  logic [1:0] settle_q;
  logic settled;
  logic unseen_q;
  logic peer_also_reset;
  logic peer_trusted;
  logic [DRAIN_W-1:0] drain_q;
  logic drained;
  logic peer_running;
  logic peer_stopped;
  logic peer_leaving;
  logic peer_in_reset;
  logic peer_answers;
  logic counts_idle;

  // Assume the peer still reads the counts and has not seen this side's reset
  // while this side is in reset, so nothing is cleared before its real state
  // has been seen
  bn_sync #(
      .WIDTH      (3),
      .STAGES     (2),
      .RESET_VALUE({1'b1, HOLD_RUN})
  ) u_sync_peer (
      .clk (clk),
      .rst (rst),
      .din ({rst_caught, peer_state}),
      .dout({caught_sync, peer_sync})
  );

  // Count the first cycles out of reset, in which the synchronized peer reset
  // still shows its reset value
  always_ff @(posedge clk) begin
    if (rst) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = (settle_q == SETTLE_CYCLES);

  // Ignore the peer's state after this side's reset until the peer's catch of
  // that reset has cleared. A peer whose clock stopped acts for two edges on
  // what it sampled before the stop, and its catch clears only after it has
  // seen the reset, so none of those steps is taken as an answer. Wait one more
  // cycle, because the catch and the state cross as separate bits.
  always_ff @(posedge clk) begin
    if (rst) begin
      unseen_q <= 1'b1;
    end else if (!caught_sync || peer_also_reset) begin
      unseen_q <= 1'b0;
    end
  end

  // Trust a peer whose own reset overlapped this one, because it has nothing
  // stale to act on
  assign peer_also_reset = settled && peer_rst;
  assign peer_trusted = !unseen_q || peer_also_reset;

  assign peer = hold_state_e'(peer_sync);
  assign peer_running = (peer == HOLD_RUN);
  assign peer_stopped = (peer == HOLD_STOP);
  assign peer_in_reset = (peer == HOLD_STOP) || (peer == HOLD_CLEAR);
  assign peer_answers = peer_in_reset && peer_trusted;

  // Stop also on the peer's synchronized reset, because a peer whose clock stops as its reset
  // asserts never shows STOP. Leaving STOP still waits for the peer's own reset states.
  assign peer_leaving = peer_stopped || peer_rst;
  assign drained = (drain_q == DRAIN_W'(DRAIN));

  // Count the cycles since this half stopped or left its own reset, so work
  // accepted ahead of the stop has left before it runs again, and requests that
  // wait at release can enter before the quiet period. Only RUN waits for the
  // drain, so the peer can run as soon as this half is READY.
  always_ff @(posedge clk) begin
    if (rst || state_q == HOLD_RUN) begin
      drain_q <= '0;
    end else if (!drained) begin
      drain_q <= drain_q + 1'b1;
    end
  end

  // Clear the outgoing counts once the peer is seen in its own reset states.
  // In reset, CLEAR and READY clear them again at once. That changes nothing
  // after a handshake and removes power-up values, which no peer can have read
  // because a peer runs only after seeing this half pass through STOP or CLEAR.
  assign counts_idle = (state_q == HOLD_CLEAR) || (state_q == HOLD_READY);
  assign clear = ((state_q == HOLD_STOP) && peer_answers) || (rst && counts_idle);

  // Reset through the next-state logic
  // The reset value of bit 1 depends on the state. Written as a flop reset, synthesis folded bit 0
  // into a mux on its own output, which a four-state netlist never leaves from power-up.
  always_comb begin
    state_next = state_q;
    if (rst) begin
      // Step back from READY through CLEAR to keep the one-bit rule
      state_next = hold_state_e'({state_q == HOLD_READY, 1'b1});
    end else begin
      case (state_q)
        HOLD_RUN: begin
          if (peer_leaving && boundary) begin
            state_next = HOLD_STOP;
          end
        end
        // Leave STOP only on the peer's own reset states, never on a READY or
        // RUN that may be a value left over from before the peer's clock ran
        HOLD_STOP: begin
          if (peer_answers) begin
            state_next = HOLD_CLEAR;
          end
        end
        // Stay in CLEAR while the peer is in STOP or reset, so the peer can see
        // it. READY comes at least one cycle after the clear, so a peer that
        // samples READY has already sampled the cleared counts.
        HOLD_CLEAR: begin
          if (peer_running) begin
            state_next = HOLD_STOP;
          end else if (!peer_leaving) begin
            state_next = HOLD_READY;
          end
        end
        // Return to CLEAR when the peer starts over. Its synchronized reset
        // arrives a cycle ahead of its STOP.
        HOLD_READY: begin
          if (peer_leaving) begin
            state_next = HOLD_CLEAR;
          end else if (drained && (peer == HOLD_READY || peer_running)) begin
            state_next = HOLD_RUN;
          end
        end
        default: state_next = HOLD_STOP;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    state_q <= state_next;
  end

  assign state = state_q;
  assign run = (state_q == HOLD_RUN);
  assign stopping = (state_q == HOLD_RUN) && peer_leaving;

endmodule

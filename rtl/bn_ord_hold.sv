// Held reset handshake of one crossing half

module bn_ord_hold #(
    parameter int unsigned DRAIN = 0
) (
    input  logic       clk,
    input  logic       rst,
    input  logic       boundary,
    input  logic [1:0] peer_state,
    input  logic       peer_rst,
    input  logic       peer_rst_async,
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

  hold_state_e state_q;
  hold_state_e peer;
  logic [1:0] peer_sync;
  logic [DRAIN_W-1:0] drain_q;
  logic drained;
  logic peer_running;
  logic peer_stopped;
  logic peer_leaving;
  logic peer_in_reset;
  logic peer_rst_caught;
  logic peer_reset;
  logic counts_idle;

  // Assume the peer still reads the counts while this side is in reset, so
  // nothing is cleared before its real state has been seen
  bn_sync #(
      .WIDTH      (2),
      .STAGES     (2),
      .RESET_VALUE(HOLD_RUN)
  ) u_sync_peer (
      .clk (clk),
      .rst (rst),
      .din (peer_state),
      .dout(peer_sync)
  );

  // Catch the peer's reset even when it starts and ends while this clock is
  // stopped. It then shows for two cycles after the clock returns, while the
  // state synchronizer still holds values from before that reset.
  bn_rst_catch u_catch_peer_rst (
      .clk          (clk),
      .rst          (rst),
      .peer_rst     (peer_rst_async),
      .peer_rst_seen(peer_rst_caught)
  );

  assign peer_reset = peer_rst || peer_rst_caught;

  assign peer = hold_state_e'(peer_sync);
  assign peer_running = (peer == HOLD_RUN);
  assign peer_stopped = (peer == HOLD_STOP);
  assign peer_in_reset = (peer == HOLD_STOP) || (peer == HOLD_CLEAR);

  // Stop also on the peer's synchronized reset, because a peer whose clock stops as its reset
  // asserts never shows STOP. Leaving STOP still waits for the peer's own reset states.
  assign peer_leaving = peer_stopped || peer_reset;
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
  assign clear = ((state_q == HOLD_STOP) && peer_in_reset) || (rst && counts_idle);

  always_ff @(posedge clk) begin
    if (rst) begin
      // Step back from READY through CLEAR to keep the one-bit rule
      if (state_q == HOLD_READY) begin
        state_q <= HOLD_CLEAR;
      end else begin
        state_q <= HOLD_STOP;
      end
    end else begin
      case (state_q)
        HOLD_RUN: begin
          if (peer_leaving && boundary) begin
            state_q <= HOLD_STOP;
          end
        end
        // Leave STOP only on the peer's own reset states, never on a READY or
        // RUN that may be a value left over from before the peer's clock ran
        HOLD_STOP: begin
          if (peer_in_reset) begin
            state_q <= HOLD_CLEAR;
          end
        end
        // Stay in CLEAR while the peer is in STOP or reset, so the peer can see
        // it. READY comes at least one cycle after the clear, so a peer that
        // samples READY has already sampled the cleared counts.
        HOLD_CLEAR: begin
          if (peer_running) begin
            state_q <= HOLD_STOP;
          end else if (!peer_leaving) begin
            state_q <= HOLD_READY;
          end
        end
        // Return to CLEAR when the peer starts over. Its synchronized reset
        // arrives a cycle ahead of its STOP.
        HOLD_READY: begin
          if (peer_leaving) begin
            state_q <= HOLD_CLEAR;
          end else if (drained && (peer == HOLD_READY || peer_running)) begin
            state_q <= HOLD_RUN;
          end
        end
        default: state_q <= HOLD_STOP;
      endcase
    end
  end

  assign state = state_q;
  assign run = (state_q == HOLD_RUN);
  assign stopping = (state_q == HOLD_RUN) && peer_leaving;

endmodule

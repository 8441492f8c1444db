// Proof harness of the level catch

module bn_catch_fv #(
    // Take the level from a register of the other clock (1) or let it change
    // in any solver step (0), as a reset that asserts at once
    parameter bit REGISTER = 1'b1,
    parameter bit COVER = 1'b0,
    // The edge counts below are those of three stages, so a shorter chain fails
    parameter int unsigned CATCH_STAGES = 3
) (
    input logic clk_in,
    input logic peer_clk_in,
    input logic any_level,
    input logic step_clk
);

  // Both clocks free, so either can stop for any number of steps
  logic clk;
  logic peer_clk;

  assign clk = clk_in;
  assign peer_clk = peer_clk_in;

  // Reset this side for its first three edges, as bn_rst_sync releases it.
  // The solver begins from these values.
  /* verilator lint_off PROCASSINIT */
  logic [1:0] start_q = '0;
  /* verilator lint_on PROCASSINIT */
  logic rst;

  always_ff @(posedge clk) begin
    if (start_q != 2'd3) start_q <= start_q + 1'b1;
  end

  assign rst = start_q != 2'd3;

  // Level of the other domain
  logic peer_q;
  logic peer_in;

  always_ff @(posedge peer_clk) peer_q <= any_level;

  assign peer_in = REGISTER ? peer_q : any_level;

  logic peer_seen;
  logic peer_held;

  bn_catch #(
      .CATCH_STAGES(CATCH_STAGES)
  ) u_catch (
      .clk      (clk),
      .rst      (rst),
      .peer_in  (peer_in),
      .peer_seen(peer_seen),
      .peer_held(peer_held)
  );

  // Sample every solver step. The proof script makes these flops step with
  // the solver, so the step_clk input itself is never driven. The clock starts
  // high, as the multiclock model of the flops has it, so step 0 has no edge.
  /* verilator lint_off PROCASSINIT */
  logic clk_step_q = 1'b1;
  logic peer_step_q = 1'b0;
  logic seen_step_q = 1'b0;
  logic fallen_q = 1'b0;
  logic [2:0] low_q = '0;
  logic [2:0] low_sampled_q = '0;
  logic [1:0] rise_wait_q = '0;
  logic [2:0] seen_rose_q = '0;
  logic between_q = 1'b0;
  logic pulse_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic clk_edge;
  logic rise;
  logic fall;
  logic seen_rise;
  logic seen_fall;
  logic fallen_d;
  logic [2:0] low_d;
  logic [2:0] low_sampled_d;
  logic [1:0] rise_wait_d;
  logic [2:0] seen_rose_d;
  logic between_d;
  logic pulse_d;

  assign clk_edge  = clk && !clk_step_q;
  assign rise      = peer_in && !peer_step_q;
  assign fall      = !peer_in && peer_step_q;
  assign seen_rise = clk_edge && peer_seen && !seen_step_q;
  assign seen_fall = clk_edge && !peer_seen && seen_step_q;

  // Note whether the level was ever high, so the present low run began with a fall
  assign fallen_d = fallen_q || peer_in;

  // Count the edges of this clock since the level was last high, up to 5, and
  // from step 0 while it has stayed low. An edge in the step of a fall comes
  // before it, because the multiclock model holds a flop in its set through an
  // edge in the step of the release.
  always_comb begin
    low_d = low_q;
    if (peer_in) begin
      low_d = '0;
    end else if (clk_edge && !fall && low_q != 3'd5) begin
      low_d = low_q + 1'b1;
    end
  end

  // Keep the count of the step before the last edge, as the synchronizer
  // samples the chain
  assign low_sampled_d = clk_edge ? low_q : low_sampled_q;

  // Track each rise through the next two edges. An edge in the step of a rise
  // comes before it, because the synchronizer samples the chain of the step before.
  assign rise_wait_d = clk_edge ? {rise_wait_q[0], rise} : {rise_wait_q[1], rise_wait_q[0] || rise};

  // Shift each rise of the seen level through the next three edges
  assign seen_rose_d = clk_edge ? {seen_rose_q[1:0], seen_rise} : seen_rose_q;

  // Note a pulse of the level that rose out of reset after five edges of a low
  // level and fell with no edge in its steps, kept until the level rises again
  assign between_d = rise ? !clk_edge && !rst && low_q == 3'd5 : between_q && !clk_edge;
  assign pulse_d = !rise && (pulse_q || (fall && between_q && !clk_edge));

  always_ff @(posedge step_clk) begin
    clk_step_q    <= clk;
    peer_step_q   <= peer_in;
    seen_step_q   <= peer_seen;
    fallen_q      <= fallen_d;
    low_q         <= low_d;
    low_sampled_q <= low_sampled_d;
    rise_wait_q   <= rise_wait_d;
    seen_rose_q   <= seen_rose_d;
    between_q     <= between_d;
    pulse_q       <= pulse_d;
  end

  // The seen level is high at the second edge after every rise, however
  // short the pulse, and stays high for at least three cycles once it rises
  always_comb begin
    if (clk_edge && rise_wait_q[1]) assert (peer_seen);
    if (clk_edge && seen_rose_q[1:0] != 2'b00) assert (peer_seen);
  end

  // The seen level is high at the second to fourth edges after the level
  // falls and low from the fifth while the level stays low. It falls only
  // once the chain has cleared before the edge before, so a level that rises
  // in the step of the fourth edge or later still lets it fall at the fifth.
  always_comb begin
    if (low_d >= 3'd2 && low_d <= 3'd4) assert (peer_seen);
    if (low_d == 3'd5) assert (!peer_seen);
    if (seen_fall) assert (low_sampled_q >= 3'd3);
  end

  // The chain is set in the step the level rises and clears at the third
  // edge after it falls
  always_comb begin
    if (peer_in) assert (peer_held);
    if (fallen_d && low_d <= 3'd2) assert (peer_held);
    if (low_d >= 3'd3) assert (!peer_held);
  end

  // A pulse between two edges seen for exactly three cycles, a rise and a
  // fall of the level in the step of an edge, and a fall of the seen level
  // after the level has risen again
  if (COVER) begin : g_cover
    always_comb begin
      cover (pulse_q && seen_rise);
      cover (pulse_q && seen_fall && seen_rose_q[2]);
      cover (!rst && rise && clk_edge);
      cover (!rst && fall && clk_edge);
      cover (!rst && seen_fall && peer_in);
    end
  end

endmodule

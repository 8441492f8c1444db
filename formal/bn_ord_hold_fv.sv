// Proof harness of the held reset handshake

module bn_ord_hold_fv #(
    parameter bit ONE_CLOCK = 1'b1,
    parameter bit CLOCK_FAIR = 1'b1,
    parameter int unsigned CLOCK_RATIO_MAX = 3,
    parameter int unsigned HOLD_BOUND = 16,
    // Start a reset only while both halves run
    parameter bit SINGLE = 1'b0,
    parameter bit COVER = 1'b0,
    // Claim that no handshake ends after a reset of the write half (1) or of
    // the read half (2) that the other half never saw, so a failing run shows
    // one that does
    parameter int unsigned RECOVER = 0
) (
    input logic wr_clk_in,
    input logic rd_clk_in,
    input logic any_wr_reset,
    input logic any_rd_reset,
    input logic any_boundary,
    input logic step_clk
);

  localparam logic [1:0] RUN = 2'b00;
  localparam logic [1:0] STOP = 2'b01;
  localparam logic [1:0] CLEAR = 2'b11;
  localparam logic [1:0] READY = 2'b10;

  logic wr_clk;
  logic rd_clk;
  assign wr_clk = wr_clk_in;
  assign rd_clk = ONE_CLOCK ? wr_clk_in : rd_clk_in;

  `include "bn_fv_clocks.svh"

  // Sample every solver step into one register. The proof script makes its
  // flops step with the solver, so the step_clk input itself is never driven.
  // With one clock every step is a clock edge anyway.
  localparam int unsigned STEP_W = 12;

  logic [STEP_W-1:0] step_d;
  /* verilator lint_off PROCASSINIT */
  logic [STEP_W-1:0] step_q = 12'b0101_0000_1111;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge step_clk) step_q <= step_d;

  // Resets after the start at any time
  logic wr_rst;
  logic rd_rst;

  assign wr_rst = (wr_start_q != 2'd3) || any_wr_reset;
  assign rd_rst = (rd_start_q != 2'd3) || any_rd_reset;

  // Release each reset on its own clock only, as bn_rst_sync does. It may
  // assert between edges, and it then lasts until its own clock samples it.
  logic wr_clk_step_q;
  logic rd_clk_step_q;
  logic wr_rst_step_q;
  logic rd_rst_step_q;
  logic wr_edge;
  logic rd_edge;

  assign {wr_clk_step_q, rd_clk_step_q, wr_rst_step_q, rd_rst_step_q} = step_q[3:0];
  assign wr_edge = wr_clk && !wr_clk_step_q;
  assign rd_edge = rd_clk && !rd_clk_step_q;

  // Count the edges of each clock in its reset. The release comes on the third
  // edge or later, because bn_rst_sync releases on the third edge after its input.
  logic [1:0] wr_rst_edges_q;
  logic [1:0] rd_rst_edges_q;

  always_ff @(posedge wr_clk) begin
    if (!wr_rst) begin
      wr_rst_edges_q <= '0;
    end else if (wr_rst_edges_q != 2'd3) begin
      wr_rst_edges_q <= wr_rst_edges_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst) begin
      rd_rst_edges_q <= '0;
    end else if (rd_rst_edges_q != 2'd3) begin
      rd_rst_edges_q <= rd_rst_edges_q + 1'b1;
    end
  end

  // Skip steps in which neither clock moves, because nothing is sampled in them
  if (!ONE_CLOCK) begin : g_release
    always_comb begin
      if (wr_rst_step_q && !wr_rst) assume (wr_edge && wr_rst_edges_q == 2'd3);
      if (rd_rst_step_q && !rd_rst) assume (rd_edge && rd_rst_edges_q == 2'd3);
      assume (wr_clk != wr_clk_step_q || rd_clk != rd_clk_step_q);
    end
  end

  `include "bn_fv_rst_catch.svh"

  // The two halves as bn_ord connects them. The read half's TLP boundary is
  // free, which covers every traffic the read half can see.
  logic [1:0] wr_state;
  logic [1:0] rd_state;
  logic wr_run;
  logic rd_run;

  logic wr_stopping;
  logic rd_stopping;

  // Clears take part in no property
  /* verilator lint_off UNUSEDSIGNAL */
  logic wr_clear;
  logic rd_clear;
  /* verilator lint_on UNUSEDSIGNAL */

  bn_ord_hold #(
      .DRAIN(12)
  ) u_hold_wr (
      .clk           (wr_clk),
      .rst           (wr_rst),
      .boundary      (1'b1),
      .peer_state    (rd_state),
      .peer_rst      (rd_rst_in_wr),
      .rst_caught    (wr_rst_held),
      .state         (wr_state),
      .run           (wr_run),
      .stopping      (wr_stopping),
      .clear         (wr_clear)
  );

  bn_ord_hold u_hold_rd (
      .clk           (rd_clk),
      .rst           (rd_rst),
      .boundary      (any_boundary),
      .peer_state    (wr_state),
      .peer_rst      (wr_rst_in_rd),
      .rst_caught    (rd_rst_held),
      .state         (rd_state),
      .run           (rd_run),
      .stopping      (rd_stopping),
      .clear         (rd_clear)
  );

  // Sample the other half's reset at three edges of each clock
  logic [2:0] rd_rst_at_wr_q;
  logic [2:0] wr_rst_at_rd_q;

  always_ff @(posedge wr_clk) begin
    rd_rst_at_wr_q <= {rd_rst_at_wr_q[1:0], rd_rst};
  end

  always_ff @(posedge rd_clk) begin
    wr_rst_at_rd_q <= {wr_rst_at_rd_q[1:0], wr_rst};
  end

  // Note, for each half, whether the other half was in reset in any solver
  // step since this half's last edge. A reset that starts and ends while a
  // clock is stopped shows only here.
  /* verilator lint_off PROCASSINIT */
  logic [1:0] window_q = 2'b11;
  /* verilator lint_on PROCASSINIT */
  logic [1:0] window_d;
  logic wr_rst_window_q;
  logic rd_rst_window_q;
  logic wr_rst_window_d;
  logic rd_rst_window_d;

  assign {wr_rst_window_q, rd_rst_window_q} = window_q;
  assign wr_rst_window_d = (!rd_edge && wr_rst_window_q) || wr_rst;
  assign rd_rst_window_d = (!wr_edge && rd_rst_window_q) || rd_rst;
  assign window_d = {wr_rst_window_d, rd_rst_window_d};

  always_ff @(posedge step_clk) window_q <= window_d;

  // Track, for each half, whether the other half has passed through CLEAR out
  // of reset since its own last reset and since this half last ran or was
  // reset. Each half samples that flag at its edges with the delay of its
  // state synchronizer, so the flag it sees is the one of the state it acts on.
  logic wr_fresh_q;
  logic rd_fresh_q;
  logic wr_run_step_q;
  logic rd_run_step_q;
  logic wr_fresh_d;
  logic rd_fresh_d;
  logic [2:0] wr_fresh_seen_q;
  logic [2:0] rd_fresh_seen_q;

  assign {wr_fresh_q, rd_fresh_q, wr_run_step_q, rd_run_step_q} = step_q[7:4];

  always_comb begin
    wr_fresh_d = wr_fresh_q;
    if (rd_rst || wr_rst || wr_run) begin
      wr_fresh_d = 1'b0;
    end else if (rd_state == CLEAR) begin
      wr_fresh_d = 1'b1;
    end
    rd_fresh_d = rd_fresh_q;
    if (wr_rst || rd_rst || rd_run) begin
      rd_fresh_d = 1'b0;
    end else if (wr_state == CLEAR) begin
      rd_fresh_d = 1'b1;
    end
  end

  assign step_d = {
    wr_state, rd_state, wr_fresh_d, rd_fresh_d, wr_run, rd_run, wr_clk, rd_clk, wr_rst, rd_rst
  };

  always_ff @(posedge wr_clk) begin
    wr_fresh_seen_q <= {wr_fresh_seen_q[1:0], wr_fresh_d};
  end

  always_ff @(posedge rd_clk) begin
    rd_fresh_seen_q <= {rd_fresh_seen_q[1:0], rd_fresh_d};
  end

  // A half runs again only on an other half that had cleared when it was
  // sampled, and never on one whose reset it sampled at its last three edges.
  // A half's state is free until its first edge applies the start reset. The
  // recovery runs leave these properties to the stopped-clock run.
  if (RECOVER == 0) begin : g_fresh
    always_comb begin
      if (wr_start_q != 2'd0 && wr_run && !wr_run_step_q) begin
        assert (wr_fresh_seen_q[2]);
        assert (rd_rst_at_wr_q != 3'b111);
      end
      if (rd_start_q != 2'd0 && rd_run && !rd_run_step_q) begin
        assert (rd_fresh_seen_q[2]);
        assert (wr_rst_at_rd_q != 3'b111);
      end
    end
  end

  // Note, for each half, a reset of the other half in the steps up to each of
  // its last two edges. The reset catch shows such a reset after the second.
  logic [1:0] wr_rst_caught_rd_q;
  logic [1:0] rd_rst_caught_wr_q;

  always_ff @(posedge rd_clk) begin
    wr_rst_caught_rd_q <= {wr_rst_caught_rd_q[0], wr_rst_window_d};
  end

  always_ff @(posedge wr_clk) begin
    rd_rst_caught_wr_q <= {rd_rst_caught_wr_q[0], rd_rst_window_d};
  end

  // With two clocks, a half that runs stops starting TLPs after its second
  // edge following any reset of the other half, even one that ended while its
  // clock was stopped.
  if (!ONE_CLOCK && RECOVER == 0) begin : g_no_stale
    logic started_both;

    assign started_both = (wr_start_q == 2'd3) && (rd_start_q == 2'd3);

    always_comb begin
      if (started_both && wr_run && rd_rst_caught_wr_q[1]) assert (wr_stopping);
      if (started_both && rd_run && wr_rst_caught_rd_q[1]) assert (rd_stopping);
    end
  end

  // Count the cycles of each clock after the later of the reset release and
  // the read half leaving its running state. A read half that runs again while
  // the write half is stopped must stop once more, at a TLP boundary. The
  // counts stop one past the bound.
  localparam int unsigned COUNT_W = $clog2(HOLD_BOUND + 2);
  localparam logic [COUNT_W-1:0] COUNT_MAX = COUNT_W'(HOLD_BOUND + 1);

  logic handshake;
  logic counting;
  logic rd_stopped_q;
  logic [COUNT_W-1:0] hold_wr_q;
  logic [COUNT_W-1:0] hold_rd_q;

  assign handshake = wr_rst || rd_rst || !wr_run || !rd_run;
  assign counting  = handshake && !wr_rst && !rd_rst && (rd_stopped_q || !rd_run);

  always_ff @(posedge rd_clk) begin
    if (!handshake || (rd_run && wr_state == STOP)) begin
      rd_stopped_q <= 1'b0;
    end else if (!rd_run) begin
      rd_stopped_q <= 1'b1;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (!counting) begin
      hold_wr_q <= '0;
    end else if (hold_wr_q != COUNT_MAX) begin
      hold_wr_q <= hold_wr_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!counting) begin
      hold_rd_q <= '0;
    end else if (hold_rd_q != COUNT_MAX) begin
      hold_rd_q <= hold_rd_q + 1'b1;
    end
  end

  // Begin each reset only between handshakes in the single tasks
  if (SINGLE) begin : g_single
    always_comb begin
      if (wr_rst && !wr_rst_step_q) assume (wr_run && rd_run && !rd_rst && !rd_stopped_q);
      if (rd_rst && !rd_rst_step_q) assume (wr_run && rd_run && !wr_rst && !rd_stopped_q);
    end
  end

  // Both halves run again within the bound. A stopped clock stops the bound.
  logic started;

  assign started = (wr_start_q == 2'd3) && (rd_start_q == 2'd3);

  always_comb begin
    if (CLOCK_FAIR && started) begin
      assert (!(hold_wr_q == COUNT_MAX && hold_rd_q == COUNT_MAX));
    end
  end

  // After a single reset each half steps once through STOP, CLEAR, READY and
  // RUN. It never falls back from CLEAR or READY on its own, and a read half
  // stopped once runs again only with the write half.
  logic [1:0] wr_state_step_q;
  logic [1:0] rd_state_step_q;

  assign {wr_state_step_q, rd_state_step_q} = step_q[11:8];

  always_comb begin
    if (SINGLE && started) begin
      if (!wr_rst_step_q) begin
        assert (!(wr_state_step_q == CLEAR && wr_state == STOP));
        assert (!(wr_state_step_q == READY && wr_state == CLEAR));
      end
      if (!rd_rst_step_q) begin
        assert (!(rd_state_step_q == CLEAR && rd_state == STOP));
        assert (!(rd_state_step_q == READY && rd_state == CLEAR));
      end
      if (rd_stopped_q && rd_run) begin
        assert (wr_state != STOP);
      end
    end
  end

  // The end of the start handshake, and with one clock a reset of each half
  // after the start followed by the end of its handshake. The recovery runs
  // note a whole reset of one half between two edges of the other, while the
  // other runs or is ready.
  if (COVER) begin : g_cover
    logic wr_again_q;
    logic rd_again_q;
    logic wr_unseen_q;
    logic rd_unseen_q;

    always_ff @(posedge rd_clk) begin
      if (!started) begin
        wr_again_q <= 1'b0;
        rd_again_q <= 1'b0;
      end else begin
        if (any_wr_reset) wr_again_q <= 1'b1;
        if (any_rd_reset) rd_again_q <= 1'b1;
      end
    end

    always_ff @(posedge rd_clk) begin
      if (!started) begin
        wr_unseen_q <= 1'b0;
      end else if (wr_rst_window_d && !wr_rst && (rd_run || rd_state == READY)) begin
        wr_unseen_q <= 1'b1;
      end
    end

    always_ff @(posedge wr_clk) begin
      if (!started) begin
        rd_unseen_q <= 1'b0;
      end else if (rd_rst_window_d && !rd_rst && (wr_run || wr_state == READY)) begin
        rd_unseen_q <= 1'b1;
      end
    end

    always_comb begin
      cover (started && !handshake);
      if (ONE_CLOCK) begin
        cover (wr_again_q && !rd_again_q && !handshake);
        cover (rd_again_q && !wr_again_q && !handshake);
        cover (wr_again_q && rd_again_q && !handshake);
      end
      if (RECOVER == 1) assert (!(started && wr_unseen_q && !handshake));
      if (RECOVER == 2) assert (!(started && rd_unseen_q && !handshake));
    end
  end

endmodule

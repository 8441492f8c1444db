// Proof harness of the held reset handshake

module bn_ord_hold_fv #(
    parameter bit ONE_CLOCK = 1'b1,
    parameter bit CLOCK_FAIR = 1'b1,
    parameter int unsigned CLOCK_RATIO_MAX = 3,
    parameter int unsigned HOLD_BOUND = 16,
    // Start a reset only while both halves run
    parameter bit SINGLE = 1'b0,
    parameter bit COVER = 1'b0
) (
    input logic wr_clk_in,
    input logic rd_clk_in,
    input logic any_wr_reset,
    input logic any_rd_reset,
    input logic any_boundary
);

  logic wr_clk;
  logic rd_clk;
  assign wr_clk = wr_clk_in;
  assign rd_clk = ONE_CLOCK ? wr_clk_in : rd_clk_in;

  `include "bn_fv_clocks.svh"

  // Resets after the start at any time
  logic wr_rst;
  logic rd_rst;

  assign wr_rst = (wr_start_q != 2'd3) || any_wr_reset;
  assign rd_rst = (rd_start_q != 2'd3) || any_rd_reset;

  // Synchronize each half's reset into the other clock, as bn_top does
  logic wr_rst_in_rd;
  logic rd_rst_in_wr;

  bn_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync_rd_rst (
      .clk (wr_clk),
      .rst (wr_rst),
      .din (rd_rst),
      .dout(rd_rst_in_wr)
  );

  bn_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync_wr_rst (
      .clk (rd_clk),
      .rst (rd_rst),
      .din (wr_rst),
      .dout(wr_rst_in_rd)
  );

  // The two halves as bn_ord connects them. The read half's TLP boundary is
  // free, which covers every traffic the read half can see.
  logic [1:0] wr_state;
  logic [1:0] rd_state;
  logic wr_run;
  logic rd_run;

  // Stop requests and clears take part in no property
  /* verilator lint_off UNUSEDSIGNAL */
  logic wr_stopping;
  logic rd_stopping;
  logic wr_clear;
  logic rd_clear;
  /* verilator lint_on UNUSEDSIGNAL */

  bn_ord_hold #(
      .SETTLE(8)
  ) u_hold_wr (
      .clk       (wr_clk),
      .rst       (wr_rst),
      .boundary  (1'b1),
      .peer_state(rd_state),
      .peer_rst  (rd_rst_in_wr),
      .state     (wr_state),
      .run       (wr_run),
      .stopping  (wr_stopping),
      .clear     (wr_clear)
  );

  bn_ord_hold #(
      .SETTLE(4)
  ) u_hold_rd (
      .clk       (rd_clk),
      .rst       (rd_rst),
      .boundary  (any_boundary),
      .peer_state(wr_state),
      .peer_rst  (wr_rst_in_rd),
      .state     (rd_state),
      .run       (rd_run),
      .stopping  (rd_stopping),
      .clear     (rd_clear)
  );

  // A reset may last any number of cycles, and in the single task it begins
  // only between handshakes
  logic wr_reset_q;
  logic rd_reset_q;

  always_ff @(posedge wr_clk) begin
    wr_reset_q <= any_wr_reset;
  end

  always_ff @(posedge rd_clk) begin
    rd_reset_q <= any_rd_reset;
  end

  if (SINGLE) begin : g_single
    always_comb begin
      if (any_wr_reset && !wr_reset_q) assume (wr_run && rd_run && !rd_reset_q);
      if (any_rd_reset && !rd_reset_q) assume (wr_run && rd_run && !wr_reset_q);
    end
  end

  // Count the cycles of each clock after the later of the reset release and
  // the read half leaving its running state. A read half that runs again while
  // the write half is stopped must stop once more, at a TLP boundary.
  logic handshake;
  logic counting;
  logic rd_stopped_q;
  logic [5:0] hold_wr_q;
  logic [5:0] hold_rd_q;

  assign handshake = wr_rst || rd_rst || !wr_run || !rd_run;
  assign counting = handshake && !wr_rst && !rd_rst && (rd_stopped_q || !rd_run);

  always_ff @(posedge rd_clk) begin
    if (!handshake || (rd_run && wr_state == 2'b01)) begin
      rd_stopped_q <= 1'b0;
    end else if (!rd_run) begin
      rd_stopped_q <= 1'b1;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (!counting) begin
      hold_wr_q <= '0;
    end else if (hold_wr_q != 6'h3F) begin
      hold_wr_q <= hold_wr_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!counting) begin
      hold_rd_q <= '0;
    end else if (hold_rd_q != 6'h3F) begin
      hold_rd_q <= hold_rd_q + 1'b1;
    end
  end

  // Both halves run again within the bound
  always_ff @(posedge rd_clk) begin
    if (wr_start_q == 2'd3 && rd_start_q == 2'd3) begin
      assert (!(hold_wr_q > 6'(HOLD_BOUND) && hold_rd_q > 6'(HOLD_BOUND)));
    end
  end

  // A reset of each half after the start, followed by the end of its handshake
  if (COVER) begin : g_cover
    logic wr_again_q;
    logic rd_again_q;

    always_ff @(posedge rd_clk) begin
      if (rd_start_q != 2'd3) begin
        wr_again_q <= 1'b0;
        rd_again_q <= 1'b0;
      end else begin
        if (any_wr_reset) wr_again_q <= 1'b1;
        if (any_rd_reset) rd_again_q <= 1'b1;
      end
    end

    always_ff @(posedge rd_clk) begin
      cover (wr_again_q && !handshake);
      cover (rd_again_q && !handshake);
      cover (wr_again_q && rd_again_q && !handshake);
    end
  end

endmodule

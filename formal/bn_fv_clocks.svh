// Clocks and start reset of the crossing proofs

// Keep both clocks running with a bounded ratio. Each half counts its own
// edges since it last saw the other clock's toggle bit change.
if (!ONE_CLOCK && CLOCK_FAIR) begin : g_clock_fair
  logic wr_toggle_q = 1'b0;
  logic rd_toggle_q = 1'b0;
  logic wr_seen_q = 1'b0;
  logic rd_seen_q = 1'b0;
  logic [3:0] wr_edges_q = '0;
  logic [3:0] rd_edges_q = '0;

  always_ff @(posedge wr_clk) begin
    wr_toggle_q <= !wr_toggle_q;
    wr_seen_q   <= rd_toggle_q;
    wr_edges_q  <= (rd_toggle_q != wr_seen_q) ? '0 : wr_edges_q + 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    rd_toggle_q <= !rd_toggle_q;
    rd_seen_q   <= wr_toggle_q;
    rd_edges_q  <= (wr_toggle_q != rd_seen_q) ? '0 : rd_edges_q + 1'b1;
  end

  always_comb begin
    assume (wr_edges_q < 4'(CLOCK_RATIO_MAX));
    assume (rd_edges_q < 4'(CLOCK_RATIO_MAX));
  end
end

// Reset both halves at the start. The solver begins from these values.
/* verilator lint_off PROCASSINIT */
logic [1:0] wr_start_q = '0;
logic [1:0] rd_start_q = '0;
/* verilator lint_on PROCASSINIT */

always_ff @(posedge wr_clk) begin
  if (wr_start_q != 2'd3) wr_start_q <= wr_start_q + 1'b1;
end

always_ff @(posedge rd_clk) begin
  if (rd_start_q != 2'd3) rd_start_q <= rd_start_q + 1'b1;
end

// Reset catches of the crossing proofs

// Catch each half's reset in the other clock, as bn_top does
logic wr_rst_in_rd;
logic rd_rst_in_wr;
logic wr_rst_held;
logic rd_rst_held;

bn_catch u_catch_rd_rst (
    .clk      (wr_clk),
    .rst      (wr_rst),
    .peer_in  (rd_rst),
    .peer_seen(rd_rst_in_wr),
    .peer_held(rd_rst_held)
);

bn_catch u_catch_wr_rst (
    .clk      (rd_clk),
    .rst      (rd_rst),
    .peer_in  (wr_rst),
    .peer_seen(wr_rst_in_rd),
    .peer_held(wr_rst_held)
);

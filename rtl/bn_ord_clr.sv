// Cleared flags of waiting entries

module bn_ord_clr #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned SEQ_W = 5,
    localparam int unsigned IDX_W = $clog2(DEPTH),
    localparam int unsigned CW = $clog2(DEPTH) + 1
) (
    input logic clk,
    input logic rst,

    // Arrival of published entries
    input  logic [   CW-1:0] published,
    output logic             order_re,
    output logic [IDX_W-1:0] order_raddr,
    input  logic [2*SEQ_W:0] order_rdata,
    output logic [   CW-1:0] arrived,

    // Departing posted writes
    input logic             sent_step,
    input logic [SEQ_W-1:0] sent_next,

    // Head of the queue
    input  logic             retire,
    input  logic [IDX_W-1:0] head_idx,
    output logic             head_cleared
);

  logic [CW-1:0] requested_q;
  logic [CW-1:0] arrived_q;
  logic [IDX_W-1:0] request_idx_q;
  logic install_q;
  logic [IDX_W-1:0] install_idx_q;
  logic [DEPTH-1:0] cleared_q;
  logic [DEPTH-1:0] waiting_q;
  logic [SEQ_W-1:0] snap_q[DEPTH];

  logic install_wait;
  logic [SEQ_W-1:0] install_anchor;
  logic [SEQ_W-1:0] install_snap;
  logic [SEQ_W-1:0] anchor_ahead;
  logic [SEQ_W-1:0] snap_behind;
  logic install_passed;

  // Read the order word of each published entry, one per cycle
  assign order_re = (published != requested_q);
  assign order_raddr = request_idx_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      requested_q <= '0;
      arrived_q <= '0;
      request_idx_q <= '0;
      install_q <= 1'b0;
      install_idx_q <= '0;
    end else begin
      install_q <= order_re;
      if (order_re) begin
        requested_q   <= requested_q + 1'b1;
        request_idx_q <= (request_idx_q == IDX_W'(DEPTH - 1)) ? '0 : request_idx_q + 1'b1;
        install_idx_q <= request_idx_q;
      end
      if (install_q) begin
        arrived_q <= arrived_q + 1'b1;
      end
    end
  end

  assign arrived = arrived_q;

  // Measure the snapshot from the posted count at write time, because a stale IDO
  // snapshot can lie more than half the sequence space behind the sent count. The
  // compare includes this cycle's departing write.
  assign {install_wait, install_anchor, install_snap} = order_rdata;
  assign anchor_ahead = install_anchor - sent_next;
  assign snap_behind = install_anchor - install_snap;
  assign install_passed = anchor_ahead[SEQ_W-1] || (anchor_ahead <= snap_behind);

  // Set by arrival or by the parallel compare with each departing write
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (rst) begin
        cleared_q[entry] <= 1'b0;
        waiting_q[entry] <= 1'b0;
        snap_q[entry] <= '0;
      end else if (install_q && install_idx_q == IDX_W'(entry)) begin
        cleared_q[entry] <= !install_wait || install_passed;
        waiting_q[entry] <= install_wait && !install_passed;
        snap_q[entry] <= install_snap;
      end else if (retire && head_idx == IDX_W'(entry)) begin
        cleared_q[entry] <= 1'b0;
        waiting_q[entry] <= 1'b0;
      end else if (sent_step && waiting_q[entry] && snap_q[entry] == sent_next) begin
        cleared_q[entry] <= 1'b1;
        waiting_q[entry] <= 1'b0;
      end
    end
  end

  // Selection reads the registered flag
  assign head_cleared = cleared_q[head_idx];

endmodule

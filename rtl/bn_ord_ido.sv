// Last posted write per requester

module bn_ord_ido
  import bn_pkg::*;
#(
    parameter int unsigned NUM_RIDS = 32,
    parameter int unsigned SEQ_W = 5,
    localparam int unsigned ENTRY_IDX_W = $clog2(NUM_RIDS + 1)
) (
    input  logic                   clk,
    input  logic                   rst,
    input  logic                   p_write,
    input  logic                   p_rid_hit,
    // Table indices are sized for the largest table
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  RID_IDX_W-1:0] p_rid_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   tbl_wr,
    input  logic [      SEQ_W-1:0] sent_count,
    output logic [      SEQ_W-1:0] p_count,
    input  logic                   np_rid_hit,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  RID_IDX_W-1:0] np_rid_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   np_pending,
    output logic [      SEQ_W-1:0] np_seq,
    input  logic                   cpl_rid_hit,
    input  logic [ENTRY_IDX_W-1:0] cpl_rid_idx,
    output logic                   cpl_pending,
    output logic [      SEQ_W-1:0] cpl_seq
);

  // The entry after the table collects misses and carries the miss barrier
  localparam int unsigned NUM_ENTRIES = NUM_RIDS + 1;
  localparam logic [ENTRY_IDX_W-1:0] MISS_IDX = ENTRY_IDX_W'(NUM_RIDS);

  logic [SEQ_W-1:0] p_count_q;
  logic [SEQ_W-1:0] p_count_next;
  logic [SEQ_W-1:0] seen_q;
  logic [SEQ_W-1:0] seen_next;
  logic seen_step;
  logic [NUM_ENTRIES-1:0] pending_q;
  logic [SEQ_W-1:0] seq_q[NUM_ENTRIES];
  logic [ENTRY_IDX_W-1:0] write_idx;
  logic [ENTRY_IDX_W-1:0] np_idx;

  assign p_count_next = p_count_q + SEQ_W'(p_write);
  assign write_idx = p_rid_hit ? ENTRY_IDX_W'(p_rid_idx) : MISS_IDX;

  // Follow the sent count one step at a time so no equality is skipped
  assign seen_step = (seen_q != sent_count);
  assign seen_next = seen_q + SEQ_W'(seen_step);

  always_ff @(posedge clk) begin
    if (rst) begin
      p_count_q <= '0;
      seen_q    <= '0;
    end else begin
      p_count_q <= p_count_next;
      seen_q    <= seen_next;
    end
  end

  // Mark, clear by parallel compare, rewrite the table
  for (genvar entry = 0; entry < NUM_ENTRIES; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (rst) begin
        pending_q[entry] <= 1'b0;
        seq_q[entry] <= '0;
      end else if (tbl_wr) begin
        pending_q[entry] <= (p_count_next != seen_next);
        seq_q[entry] <= p_count_next;
      end else if (p_write && write_idx == ENTRY_IDX_W'(entry)) begin
        pending_q[entry] <= 1'b1;
        seq_q[entry] <= p_count_next;
      end else if (seen_step && seq_q[entry] == seen_next) begin
        pending_q[entry] <= 1'b0;
      end
    end
  end

  // Lookups
  assign np_idx = np_rid_hit ? ENTRY_IDX_W'(np_rid_idx) : MISS_IDX;
  assign np_pending = pending_q[np_idx];
  assign np_seq = seq_q[np_idx];
  assign cpl_pending = pending_q[cpl_rid_hit?cpl_rid_idx : MISS_IDX];
  assign cpl_seq = seq_q[cpl_rid_hit?cpl_rid_idx : MISS_IDX];

  assign p_count = p_count_q;

endmodule

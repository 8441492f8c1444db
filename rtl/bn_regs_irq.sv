// MSI-X requests with coalescing

module bn_regs_irq
  import bn_pkg::*;
(
    input logic clk,
    input logic rst,

    // Events
    input logic [NUM_DOORBELLS-1:0] db_event,
    input logic [NUM_DOORBELLS-1:0] db_mask,
    input logic msg_event,
    input logic link_event,
    input logic err_event,

    // Settings
    input logic [NUM_DOORBELLS-1:0][MSIX_VEC_W-1:0] vec_map,
    input logic [15:0] coalesce,

    // Controller request
    output logic                  msix_valid,
    output logic [MSIX_VEC_W-1:0] msix_vector,
    input  logic                  msix_ready,
    output logic                  msix_pending
);

  localparam int unsigned NUM_SOURCES = NUM_DOORBELLS + 3;
  localparam int unsigned SRC_MSG = NUM_DOORBELLS;
  localparam int unsigned SRC_LINK = NUM_DOORBELLS + 1;
  localparam int unsigned SRC_ERR = NUM_DOORBELLS + 2;
  localparam int unsigned SRC_IDX_W = $clog2(NUM_SOURCES);

  logic [NUM_SOURCES-1:0] source_event;
  logic [NUM_SOURCES-1:0] masked;
  logic [NUM_SOURCES-1:0][MSIX_VEC_W-1:0] source_vector;
  logic [NUM_SOURCES-1:0] pending_q;
  logic [NUM_SOURCES-1:0] held;
  logic [NUM_SOURCES-1:0] eligible;
  logic [NUM_SOURCES-1:0] above_last;
  logic [NUM_SOURCES-1:0] match;
  logic [NUM_SOURCES-1:0][15:0] hold_q;

  logic valid_q;
  logic [MSIX_VEC_W-1:0] vector_q;
  logic [SRC_IDX_W-1:0] last_q;
  logic sent;

  logic pick_valid;
  logic [SRC_IDX_W-1:0] pick;

  // Map sources to vectors
  assign source_event = {err_event, link_event, msg_event, db_event};
  assign masked = {3'b000, db_mask};

  always_comb begin
    for (int index = 0; index < NUM_DOORBELLS; index++) begin
      source_vector[index] = vec_map[index];
    end
    source_vector[SRC_MSG]  = VEC_MSG;
    source_vector[SRC_LINK] = VEC_LINK;
    source_vector[SRC_ERR]  = VEC_ERR;
  end

  // Merge sources that share the sent vector and start their hold-off together
  assign sent = valid_q && msix_ready;

  for (genvar index = 0; index < NUM_SOURCES; index++) begin : g_source
    assign match[index] = (source_vector[index] == vector_q);
    assign held[index]  = (hold_q[index] != '0);

    always_ff @(posedge clk) begin
      if (rst) begin
        pending_q[index] <= 1'b0;
        hold_q[index] <= '0;
      end else begin
        if (source_event[index]) begin
          pending_q[index] <= 1'b1;
        end else if (sent && match[index]) begin
          pending_q[index] <= 1'b0;
        end
        if (sent && match[index]) begin
          hold_q[index] <= coalesce;
        end else if (held[index]) begin
          hold_q[index] <= hold_q[index] - 16'd1;
        end
      end
    end
  end

  assign eligible = pending_q & ~masked & ~held;

  // Rotate priority past the source sent last
  always_comb begin
    for (int index = 0; index < NUM_SOURCES; index++) begin
      above_last[index] = (SRC_IDX_W'(index) > last_q);
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int index = NUM_SOURCES - 1; index >= 0; index--) begin
      if (eligible[index]) begin
        pick_valid = 1'b1;
        pick = SRC_IDX_W'(index);
      end
    end
    for (int index = NUM_SOURCES - 1; index >= 0; index--) begin
      if (eligible[index] && above_last[index]) begin
        pick = SRC_IDX_W'(index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q  <= 1'b0;
      vector_q <= '0;
      last_q   <= '0;
    end else if (sent) begin
      valid_q <= 1'b0;
    end else if (!valid_q && pick_valid) begin
      valid_q  <= 1'b1;
      vector_q <= source_vector[pick];
      last_q   <= pick;
    end
  end

  assign msix_valid   = valid_q;
  assign msix_vector  = vector_q;
  assign msix_pending = valid_q || |(pending_q & ~masked);

endmodule

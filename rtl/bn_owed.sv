// Owed reads of one side's hosts

module bn_owed #(
    parameter int unsigned HOLD_CYCLES = 2,
    // Internal reads that y's transmit unit can hold: its non-posted holding buffer (four slots)
    // and the hand-off register toward the register file, with room to spare
    parameter int unsigned INT_MAX = 7
) (
    // Requester side x
    input  logic clk_x,
    input  logic rst_x,
    // Read slots of the crossing toward y, held in its write half
    input  logic np_claimed,
    // y's reset caught in x's clock, whose status is not trusted meanwhile
    input  logic peer_rst_in_x,
    output logic owed,

    // Serving side y
    input logic clk_y,
    input logic rst_y,
    // Reads waiting in the read half of the crossing toward y
    input logic np_queued,
    // Tags in use and completions stored or owed in bn_npt
    input logic tags_busy,
    input logic cpl_held,
    // Internal reads taken by y's transmit unit, handed to y's register file, and dropped there
    // (reported in the cycle after the drop)
    input logic int_take,
    input logic int_given,
    input logic int_dropped,
    // An answer of y's register file waits for the crossing toward x
    input logic int_answer
);

  localparam int unsigned INT_W = $clog2(INT_MAX + 1);
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES + 1);

  logic [ INT_W-1:0] int_count_q;
  logic              work_y;
  logic              work_y_q;
  logic              owed_y_q;
  logic              owed_y_sync;
  logic              work_x;
  logic [HOLD_W-1:0] hold_q;

  // Count peer register reads inside y's transmit unit
  always_ff @(posedge clk_y) begin
    if (rst_y) begin
      int_count_q <= '0;
    end else begin
      int_count_q <= int_count_q + INT_W'(int_take) - INT_W'(int_given) - INT_W'(int_dropped);
    end
  end

  // Combine y's stages
  // A read moves from one stage to the next in the same cycle, or one cycle later where a stage
  // reports through a register, so the combined level also spans a one-cycle gap. It crosses as
  // one registered bit.
  assign work_y = np_queued || tags_busy || cpl_held || (int_count_q != '0) || int_answer;

  always_ff @(posedge clk_y) begin
    if (rst_y) begin
      work_y_q <= 1'b0;
      owed_y_q <= 1'b0;
    end else begin
      work_y_q <= work_y;
      owed_y_q <= work_y || work_y_q;
    end
  end

  bn_sync #(
      .WIDTH(1)
  ) u_sync (
      .clk (clk_x),
      .rst (rst_x),
      .din (owed_y_q),
      .dout(owed_y_sync)
  );

  // Hold x busy across hand-offs between terms that cross apart
  // Where one term takes over from another that crosses by a separate synchronizer, the two
  // overlap in their own clock, but either synchronizer can take a cycle longer to resolve. Two
  // cycles cover that one and leave one cycle of margin.
  assign work_x = np_claimed || (owed_y_sync && !peer_rst_in_x);

  always_ff @(posedge clk_x) begin
    if (rst_x) begin
      hold_q <= '0;
    end else if (work_x) begin
      hold_q <= HOLD_W'(HOLD_CYCLES);
    end else if (hold_q != '0) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  assign owed = work_x || (hold_q != '0);

endmodule

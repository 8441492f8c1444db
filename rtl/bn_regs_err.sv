// Error counters and report queue

module bn_regs_err
  import bn_pkg::*;
#(
    parameter  int unsigned REPORT_DEPTH = 4,
    localparam int unsigned NUM_COUNTERS = 6
) (
    input logic clk,
    input logic rst,

    // Error events
    input logic local_valid,
    input bn_err_e local_kind,
    input logic [HDR_W-1:0] local_hdr,
    input bn_err_evt_t npt_err,
    input logic egress_drop,
    input logic egress_lost,

    // Register access
    input  logic [NUM_COUNTERS-1:0]       count_clear,
    input  logic                          overflow_clear,
    output logic [NUM_COUNTERS-1:0][31:0] count,
    output logic                          overflow,
    output logic                          logged,

    // Report port
    output logic             err_valid,
    output logic [      2:0] err_type,
    output logic [HDR_W-1:0] err_hdr,
    input  logic             err_ready
);

  localparam int unsigned PTR_W = $clog2(REPORT_DEPTH);
  localparam int unsigned FILL_W = $clog2(REPORT_DEPTH + 1);
  localparam int unsigned INC_W = 2;

  // Counter order follows the register offsets
  localparam int unsigned IDX_UR = 0;
  localparam int unsigned IDX_MALFORMED = 1;
  localparam int unsigned IDX_POISONED = 2;
  localparam int unsigned IDX_PEER_DROP = 3;
  localparam int unsigned IDX_UNEXP_CPL = 4;
  localparam int unsigned IDX_TIMEOUT = 5;

  typedef struct packed {
    bn_err_e kind;
    logic [HDR_W-1:0] hdr;
  } report_t;

  logic local_valid_q;
  report_t local_q;
  logic npt_valid_q;
  report_t npt_q;
  logic drop_q;
  logic lost_q;

  logic [NUM_COUNTERS-1:0][INC_W-1:0] increment;
  logic [NUM_COUNTERS-1:0][31:0] count_q;

  report_t report_mem[REPORT_DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [FILL_W-1:0] fill;
  logic [FILL_W-1:0] space;
  logic accept_local;
  logic accept_npt;
  logic lost;
  logic pop;
  logic overflow_q;

  function automatic int unsigned counter_of(input bn_err_e kind);
    case (kind)
      ERR_UR: return IDX_UR;
      ERR_MALFORMED: return IDX_MALFORMED;
      ERR_POISONED: return IDX_POISONED;
      ERR_UNEXP_CPL: return IDX_UNEXP_CPL;
      ERR_CPL_TIMEOUT: return IDX_TIMEOUT;
      default: return IDX_PEER_DROP;
    endcase
  endfunction

  // Register the events
  always_ff @(posedge clk) begin
    if (rst) begin
      local_valid_q <= 1'b0;
      npt_valid_q   <= 1'b0;
      drop_q        <= 1'b0;
      lost_q        <= 1'b0;
    end else begin
      local_valid_q <= local_valid;
      npt_valid_q   <= npt_err.valid;
      drop_q        <= egress_drop;
      lost_q        <= egress_lost;
    end
  end

  always_ff @(posedge clk) begin
    if (local_valid) begin
      local_q <= '{kind: local_kind, hdr: local_hdr};
    end
    if (npt_err.valid) begin
      npt_q <= '{kind: npt_err.kind, hdr: npt_err.hdr};
    end
  end

  // Count per kind
  always_comb begin
    increment = '0;
    if (local_valid_q) begin
      increment[counter_of(local_q.kind)] = increment[counter_of(local_q.kind)] + INC_W'(1);
    end
    if (npt_valid_q) begin
      increment[counter_of(npt_q.kind)] = increment[counter_of(npt_q.kind)] + INC_W'(1);
    end
    if (drop_q) begin
      increment[IDX_PEER_DROP] = increment[IDX_PEER_DROP] + INC_W'(1);
    end
    if (lost_q) begin
      increment[IDX_PEER_DROP] = increment[IDX_PEER_DROP] + INC_W'(1);
    end
  end

  // Saturate at all ones, and count an event that meets a clear
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    logic [32:0] sum;
    logic [31:0] base;

    assign base = count_clear[index] ? '0 : count_q[index];
    assign sum  = {1'b0, base} + 33'(increment[index]);

    always_ff @(posedge clk) begin
      if (rst) begin
        count_q[index] <= '0;
      end else begin
        count_q[index] <= sum[32] ? '1 : sum[31:0];
      end
    end
  end

  assign count = count_q;

  // Queue reports through two write ports
  assign space = FILL_W'(REPORT_DEPTH) - fill;
  assign accept_local = local_valid_q && (space != '0);
  assign accept_npt = npt_valid_q && (space > FILL_W'(accept_local));
  assign lost = (local_valid_q && !accept_local) || (npt_valid_q && !accept_npt);
  assign pop = err_valid && err_ready;

  always_ff @(posedge clk) begin
    if (accept_local) begin
      report_mem[write_ptr] <= local_q;
    end
    if (accept_npt) begin
      report_mem[write_ptr+PTR_W'(accept_local)] <= npt_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      fill       <= '0;
      overflow_q <= 1'b0;
    end else begin
      write_ptr <= write_ptr + PTR_W'(accept_local) + PTR_W'(accept_npt);
      if (pop) begin
        read_ptr <= read_ptr + PTR_W'(1);
      end
      fill <= fill + FILL_W'(accept_local) + FILL_W'(accept_npt) - FILL_W'(pop);
      // A lost report sets the flag even when software clears it in the same cycle
      if (lost) begin
        overflow_q <= 1'b1;
      end else if (overflow_clear) begin
        overflow_q <= 1'b0;
      end
    end
  end

  assign overflow = overflow_q;
  assign logged = local_valid_q || npt_valid_q;

  assign err_valid = (fill != '0);
  assign err_type = report_mem[read_ptr].kind;
  assign err_hdr = report_mem[read_ptr].hdr;

endmodule

// Transmit holding buffer

module bn_tx_hold
  import bn_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned HDR_DEPTH = 2,
    parameter int unsigned PAYLOAD_W = 512,
    parameter int unsigned DW_CNT_W = 5,
    parameter int unsigned NEED_W = 6,
    parameter bit TAGGED = 1'b0
) (
    input logic clk,
    input logic rst,
    input logic clk_egr,

    // Write side
    input  logic                 push,
    input  logic [    HDR_W-1:0] push_hdr,
    input  logic [PAYLOAD_W-1:0] push_data,
    input  logic                 push_sop,
    input  logic                 push_eop,
    input  logic [ DW_CNT_W-1:0] push_dw_count,
    input  logic                 push_internal,
    input  logic [   NEED_W-1:0] push_need,
    output logic                 full,

    // Checks on held reads, used by a tagged buffer only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [TAG_IDX_W-1:0] push_tag,
    input  logic                 kill,
    input  logic [ MAX_TAGS-1:0] tag_live,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [TAG_IDX_W-1:0] head_tag,
    output logic                 head_killed,
    output logic                 head_dead,

    // Head entry
    input  logic                 pop,
    output logic                 head_valid,
    output logic [    HDR_W-1:0] head_hdr,
    output logic [PAYLOAD_W-1:0] head_data,
    output logic                 head_sop,
    output logic                 head_eop,
    output logic [ DW_CNT_W-1:0] head_dw_count,
    output logic                 head_internal,
    output logic [   NEED_W-1:0] head_need,

    // Entry behind the head
    output logic                 next_valid,
    output logic [    HDR_W-1:0] next_hdr,
    output logic [PAYLOAD_W-1:0] next_data,
    output logic                 next_sop,
    output logic                 next_eop,
    output logic [ DW_CNT_W-1:0] next_dw_count,
    output logic                 next_internal,
    output logic [   NEED_W-1:0] next_need
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned HDR_PTR_W = $clog2(HDR_DEPTH);
  localparam int unsigned HDR_COUNT_W = $clog2(HDR_DEPTH + 1);

  typedef struct packed {
    logic sop;
    logic eop;
    logic [DW_CNT_W-1:0] dw_count;
    logic internal;
    logic [NEED_W-1:0] need;
  } entry_ctrl_t;

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] next_ptr;
  logic [COUNT_W-1:0] count;
  logic [HDR_PTR_W-1:0] hdr_write_ptr;
  logic [HDR_PTR_W-1:0] hdr_read_ptr;
  logic [HDR_PTR_W-1:0] hdr_next_ptr;
  logic [HDR_COUNT_W-1:0] hdr_count;
  logic push_open;
  logic hdr_push;
  logic hdr_pop;

  logic [HDR_W-1:0] hdr_mem[HDR_DEPTH];
  logic [PAYLOAD_W-1:0] data_mem[DEPTH];
  entry_ctrl_t ctrl_mem[DEPTH];

  // Keep one header per TLP, taken with its first beat and freed with its last
  assign hdr_push = push && push_sop;
  assign hdr_pop  = pop && head_eop;

  // Advance pointers and occupancy
  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr     <= '0;
      read_ptr      <= '0;
      count         <= '0;
      hdr_write_ptr <= '0;
      hdr_read_ptr  <= '0;
      hdr_count     <= '0;
      push_open     <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + PTR_W'(1);
        push_open <= !push_eop;
      end
      if (pop) begin
        read_ptr <= read_ptr + PTR_W'(1);
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
      if (hdr_push) begin
        hdr_write_ptr <= (hdr_write_ptr == HDR_PTR_W'(HDR_DEPTH - 1)) ? '0 : hdr_write_ptr + 1'b1;
      end
      if (hdr_pop) begin
        hdr_read_ptr <= hdr_next_ptr;
      end
      hdr_count <= hdr_count + HDR_COUNT_W'(hdr_push) - HDR_COUNT_W'(hdr_pop);
    end
  end

  // Store beats on the gated clock
  always_ff @(posedge clk_egr) begin
    if (hdr_push) begin
      hdr_mem[hdr_write_ptr] <= push_hdr;
    end
    if (push) begin
      data_mem[write_ptr] <= push_data;
      ctrl_mem[write_ptr] <= '{
          sop: push_sop,
          eop: push_eop,
          dw_count: push_dw_count,
          internal: push_internal,
          need: push_need
      };
    end
  end

  // Refuse a first beat while every header slot is taken
  assign full = (count == COUNT_W'(DEPTH)) || (!push_open && (hdr_count == HDR_COUNT_W'(HDR_DEPTH)));
  assign next_ptr = read_ptr + PTR_W'(1);
  assign hdr_next_ptr = (hdr_read_ptr == HDR_PTR_W'(HDR_DEPTH - 1)) ? '0 : hdr_read_ptr + 1'b1;

  // Expose the head and the entry behind it
  assign head_valid = (count != '0);
  assign head_hdr = hdr_mem[hdr_read_ptr];
  assign head_data = data_mem[read_ptr];
  assign head_sop = ctrl_mem[read_ptr].sop;
  assign head_eop = ctrl_mem[read_ptr].eop;
  assign head_dw_count = ctrl_mem[read_ptr].dw_count;
  assign head_internal = ctrl_mem[read_ptr].internal;
  assign head_need = ctrl_mem[read_ptr].need;

  assign next_valid = (count > COUNT_W'(1));
  assign next_hdr = head_eop ? hdr_mem[hdr_next_ptr] : hdr_mem[hdr_read_ptr];
  assign next_data = data_mem[next_ptr];
  assign next_sop = ctrl_mem[next_ptr].sop;
  assign next_eop = ctrl_mem[next_ptr].eop;
  assign next_dw_count = ctrl_mem[next_ptr].dw_count;
  assign next_internal = ctrl_mem[next_ptr].internal;
  assign next_need = ctrl_mem[next_ptr].need;

  // Mark held reads that must not leave
  // Both marks are sticky. A kill covers every entry held or pushed while it is high, and a
  // dead mark stays after the tag is freed and granted to a later read.
  if (TAGGED) begin : g_marks
    // Packed, so that synthesis keeps the reset on every bit rather than making a memory
    logic [DEPTH-1:0][TAG_IDX_W-1:0] tag_q;
    logic [DEPTH-1:0] killed_q;
    logic [DEPTH-1:0] dead_q;

    always_ff @(posedge clk) begin
      if (rst) begin
        tag_q    <= '0;
        killed_q <= '0;
        dead_q   <= '0;
      end else begin
        for (int index = 0; index < DEPTH; index++) begin
          if (push && write_ptr == PTR_W'(index)) begin
            tag_q[index] <= push_tag;
            killed_q[index] <= kill;
            dead_q[index] <= !tag_live[push_tag];
          end else begin
            killed_q[index] <= killed_q[index] || kill;
            dead_q[index]   <= dead_q[index] || !tag_live[tag_q[index]];
          end
        end
      end
    end

    assign head_tag = tag_q[read_ptr];
    assign head_killed = killed_q[read_ptr];
    assign head_dead = dead_q[read_ptr];
  end else begin : g_no_marks
    assign head_tag = '0;
    assign head_killed = 1'b0;
    assign head_dead = 1'b0;
  end

endmodule

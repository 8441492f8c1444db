// Generated completion queue

module bn_tx_gen
  import bn_pkg::*;
#(
    parameter int unsigned GEN_SLOTS = 4,
    parameter int unsigned DW_CNT_W = 5,
    parameter int unsigned NEED_W = 6
) (
    input logic clk,
    input logic rst,
    input logic [15:0] func_id,

    // Classified headers and slot reservations
    bn_hdr_if.dst hdr_in,
    bn_slot_if.giver gen_slot,

    // Register read responses
    input  logic                  rsp_valid,
    input  logic [     HDR_W-1:0] rsp_hdr,
    input  logic [REG_DATA_W-1:0] rsp_data,
    input  logic [  DW_CNT_W-1:0] rsp_dw_count,
    output logic                  rsp_ready,

    // Head toward the arbiter
    input  logic                  pop,
    output logic                  head_valid,
    output logic [     HDR_W-1:0] head_hdr,
    output logic [REG_DATA_W-1:0] head_data,
    output logic [  DW_CNT_W-1:0] head_dw_count,
    output logic [    NEED_W-1:0] head_need,

    // Entry behind the head
    output logic                  next_valid,
    output logic [     HDR_W-1:0] next_hdr,
    output logic [REG_DATA_W-1:0] next_data,
    output logic [  DW_CNT_W-1:0] next_dw_count,
    output logic [    NEED_W-1:0] next_need,

    output logic slots_used
);

  localparam int unsigned PTR_W = $clog2(GEN_SLOTS);
  localparam int unsigned COUNT_W = $clog2(GEN_SLOTS + 1);

  typedef struct packed {
    logic [HDR_W-1:0] hdr;
    logic [REG_DATA_W-1:0] data;
    logic [DW_CNT_W-1:0] dw_count;
  } gen_entry_t;

  gen_entry_t entry_mem[GEN_SLOTS];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] next_ptr;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] used;

  logic np_seen;
  logic ur_push;
  logic slot_return;
  logic rsp_push;
  logic [4:0] req_type;
  logic [LEN_W:0] req_len_dw;
  logic [11:0] read_bytes;
  logic [11:0] atomic_bytes;
  logic [11:0] ur_byte_count;
  logic [HDR_W-1:0] ur_cpl;
  logic [HDR_W-1:0] ur_hdr;
  logic [PTR_W-1:0] rsp_ptr;
  logic [6:0] lower_addr;
  logic mem_read;

  // Classify non-posted headers
  assign np_seen = hdr_in.valid && (hdr_in.meta.cls == CLS_NP);
  assign ur_push = np_seen && (hdr_in.meta.route == ROUTE_GEN_UR);
  assign slot_return = np_seen && (hdr_in.meta.route != ROUTE_GEN_UR) &&
      (hdr_in.meta.route != ROUTE_LOCAL);

  // Build the Unsupported Request completion
  assign mem_read = (hdr_type(hdr_in.hdr) == TYPE_MEM) || (hdr_type(hdr_in.hdr) == TYPE_MEM_LK);
  assign lower_addr = mem_read ? 7'(hdr_addr(hdr_in.hdr)) : 7'd0;

  // Size the byte count by request type
  assign req_type = hdr_type(hdr_in.hdr);
  assign req_len_dw = hdr_len_dw(hdr_in.hdr);
  // A 4 KB byte count wraps to zero, as the field encodes it
  assign read_bytes = 12'(read_byte_count(
      req_len_dw, hdr_first_be(hdr_in.hdr), hdr_last_be(hdr_in.hdr)
  ));
  // A CAS carries two operands, so its operand size is half its payload
  assign atomic_bytes = (req_type == TYPE_CAS) ? 12'({req_len_dw, 1'b0}) : 12'({req_len_dw, 2'b00});

  always_comb begin
    unique case (req_type)
      TYPE_MEM, TYPE_MEM_LK: ur_byte_count = read_bytes;
      TYPE_FETCH_ADD, TYPE_SWAP, TYPE_CAS: ur_byte_count = atomic_bytes;
      default: ur_byte_count = 12'd4;
    endcase
  end

  assign ur_cpl = cpl_make(
      1'b0,
      CPL_UR,
      func_id,
      ur_byte_count,
      hdr_req_id(
          hdr_in.hdr
      ),
      hdr_req_tag(
          hdr_in.hdr
      ),
      lower_addr,
      10'd0,
      hdr_tc(
          hdr_in.hdr
      ),
      {
        hdr_ido(hdr_in.hdr), hdr_in.hdr[13:12]
      }
  );

  // Answer a locked read with CplLk, which differs from Cpl in the lowest type bit alone
  assign ur_hdr = ur_cpl | (HDR_W'(req_type == TYPE_MEM_LK) << 24);

  // Take every response, the slots bound the queue
  assign rsp_ready = !rst;
  assign rsp_push = rsp_valid && rsp_ready;
  assign rsp_ptr = write_ptr + PTR_W'(ur_push);

  always_ff @(posedge clk) begin
    if (ur_push) begin
      entry_mem[write_ptr] <= '{hdr: ur_hdr, data: '0, dw_count: '0};
    end
    if (rsp_push) begin
      entry_mem[rsp_ptr] <= '{hdr: rsp_hdr, data: rsp_data, dw_count: rsp_dw_count};
    end
  end

  // Track the queue and the slots
  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
      used      <= '0;
    end else begin
      write_ptr <= write_ptr + PTR_W'(ur_push) + PTR_W'(rsp_push);
      if (pop) begin
        read_ptr <= read_ptr + PTR_W'(1);
      end
      count <= count + COUNT_W'(ur_push) + COUNT_W'(rsp_push) - COUNT_W'(pop);
      used  <= used + COUNT_W'(gen_slot.take) - COUNT_W'(slot_return) - COUNT_W'(pop);
    end
  end

  assign gen_slot.avail = !rst && (used != COUNT_W'(GEN_SLOTS));
  assign slots_used = (used != '0);

  // Present the head
  assign head_valid = (count != '0);
  assign head_hdr = entry_mem[read_ptr].hdr;
  assign head_data = entry_mem[read_ptr].data;
  assign head_dw_count = entry_mem[read_ptr].dw_count;
  assign head_need = NEED_W'(hdr_has_data(entry_mem[read_ptr].hdr));

  // Present the entry behind it
  assign next_ptr = read_ptr + PTR_W'(1);
  assign next_valid = (count > COUNT_W'(1));
  assign next_hdr = entry_mem[next_ptr].hdr;
  assign next_data = entry_mem[next_ptr].data;
  assign next_dw_count = entry_mem[next_ptr].dw_count;
  assign next_need = NEED_W'(hdr_has_data(entry_mem[next_ptr].hdr));

endmodule

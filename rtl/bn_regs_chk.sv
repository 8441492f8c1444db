// bn_regs assertions

module bn_regs_chk
  import bn_pkg::*;
#(
    parameter int unsigned DATA_W = 512
) (
    input logic clk,
    input logic rst,

    // MSI-X and error report
    input logic msix_valid,
    input logic msix_ready,
    input logic [MSIX_VEC_W-1:0] msix_vector,
    input logic err_valid,
    input logic err_ready,
    input logic [2:0] err_type,
    input logic [HDR_W-1:0] err_hdr,
    input logic [2:0] err_fill,

    // Responses
    input logic rsp_valid,
    input logic rsp_ready,
    input logic [HDR_W-1:0] rsp_hdr,
    input logic [DATA_W-1:0] rsp_data,
    input logic local_rd,
    input logic int_cpl_valid,
    input logic int_cpl_ready,
    input logic [HDR_W-1:0] int_cpl_hdr,
    input logic [DATA_W-1:0] int_cpl_data,

    // Response slots
    input logic peer_rd,
    input logic slot_take,
    input logic slot_avail,
    input logic [1:0] slots_used,
    input logic [1:0] int_fill
);

  // Sideband requests are held until taken
  a_msix_hold :
  assert property (@(posedge clk) disable iff (rst)
      (msix_valid && !msix_ready) |=> msix_valid && $stable(
      msix_vector
  ));
  a_err_hold :
  assert property (@(posedge clk) disable iff (rst)
      (err_valid && !err_ready) |=> err_valid && $stable(
      err_type
  ) && $stable(
      err_hdr
  ));
  a_err_fill :
  assert property (@(posedge clk) disable iff (rst) err_fill <= 3'd4);

  // Responses are held until taken and never overwritten
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (rst)
      (rsp_valid && !rsp_ready) |=> rsp_valid && $stable(
      rsp_hdr
  ) && $stable(
      rsp_data
  ));
  a_rsp_room :
  assert property (@(posedge clk) disable iff (rst) (rsp_valid && !rsp_ready) |-> !local_rd);
  a_int_cpl_hold :
  assert property (@(posedge clk) disable iff (rst)
      (int_cpl_valid && !int_cpl_ready) |=> int_cpl_valid && $stable(
      int_cpl_hdr
  ) && $stable(
      int_cpl_data
  ));

  // Every peer read arrives with a slot reserved for its answer
  a_slot_take :
  assert property (@(posedge clk) disable iff (rst) slot_take |-> slot_avail);
  a_slot_bound :
  assert property (@(posedge clk) disable iff (rst) slots_used <= 2'd2);
  a_slot_reserved :
  assert property (@(posedge clk) disable iff (rst) peer_rd |-> int_fill < slots_used);
  a_fill_bound :
  assert property (@(posedge clk) disable iff (rst) int_fill <= slots_used);

endmodule

bind bn_regs bn_regs_chk #(
    .DATA_W(DATA_W)
) u_bn_regs_chk (
    .clk          (clk),
    .rst          (rst),
    .msix_valid   (msix_valid),
    .msix_ready   (msix_ready),
    .msix_vector  (msix_vector),
    .err_valid    (err_valid),
    .err_ready    (err_ready),
    .err_type     (err_type),
    .err_hdr      (err_hdr),
    .err_fill     (3'(u_err.fill)),
    .rsp_valid    (rsp_out.valid),
    .rsp_ready    (rsp_out.ready),
    .rsp_hdr      (rsp_out.hdr),
    .rsp_data     (rsp_out.data),
    .local_rd     (local_rd),
    .int_cpl_valid(int_cpl_out.valid),
    .int_cpl_ready(int_cpl_out.ready),
    .int_cpl_hdr  (int_cpl_out.hdr),
    .int_cpl_data (int_cpl_out.data),
    .peer_rd      (peer_rd),
    .slot_take    (int_rd_slot.take),
    .slot_avail   (int_rd_slot.avail),
    .slots_used   (int_slots_used),
    .int_fill     (int_fill)
);

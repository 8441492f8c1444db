// Controller-side signals of one bridge side

// The controller model drives and reads these through a virtual interface
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface bn_tb_side_if #(
    parameter int unsigned DATA_W = 512
) (
    input logic clk
);
  import bn_pkg::*;

  localparam int unsigned DW_CNT_W = $clog2(DATA_W / DW_BITS + 1);

  logic                   rst_n;

  // Clock run control, cleared by a test to stop the clock low
  logic                   clk_run = 1'b1;

  // Receive stream
  logic [      HDR_W-1:0] rx_hdr;
  logic [     DATA_W-1:0] rx_data;
  logic                   rx_sop;
  logic                   rx_eop;
  logic [   DW_CNT_W-1:0] rx_dw_count;
  logic [            2:0] rx_bar;
  logic                   rx_p_valid;
  logic                   rx_p_ready;
  logic                   rx_np_valid;
  logic                   rx_np_ready;
  logic                   rx_cpl_valid;
  logic                   rx_cpl_ready;

  // Transmit stream
  logic [      HDR_W-1:0] tx_hdr;
  logic [     DATA_W-1:0] tx_data;
  logic                   tx_sop;
  logic                   tx_eop;
  logic [   DW_CNT_W-1:0] tx_dw_count;
  logic                   tx_p_valid;
  logic                   tx_p_ready;
  logic                   tx_np_valid;
  logic                   tx_np_ready;
  logic                   tx_cpl_valid;
  logic                   tx_cpl_ready;

  // Transmit credit limits
  logic [ CRED_HDR_W-1:0] cred_ph_limit;
  logic [CRED_DATA_W-1:0] cred_pd_limit;
  logic [ CRED_HDR_W-1:0] cred_nph_limit;
  logic [CRED_DATA_W-1:0] cred_npd_limit;
  logic [ CRED_HDR_W-1:0] cred_cplh_limit;
  logic [CRED_DATA_W-1:0] cred_cpld_limit;
  logic                   cred_ph_inf;
  logic                   cred_pd_inf;
  logic                   cred_nph_inf;
  logic                   cred_npd_inf;
  logic                   cred_cplh_inf;
  logic                   cred_cpld_inf;

  // Sideband
  logic [            1:0] link_state;
  logic                   l1_permit;
  logic                   wake;
  logic                   msix_valid;
  logic [ MSIX_VEC_W-1:0] msix_vector;
  logic                   msix_ready;
  logic                   err_valid;
  logic [            2:0] err_type;
  logic [      HDR_W-1:0] err_hdr;
  logic                   err_ready;
  logic [           15:0] func_id;
  logic                   bus_master_en;
  logic [            2:0] max_payload;
  logic [            2:0] max_read_req;
  logic                   ro_en;
  logic                   ido_en;
  logic                   tag10_en;

  // Datapath clock enables, observed for the power measurement
  logic                   ing_en;
  logic                   egr_en;
  logic                   rst;
  logic                   quarantine;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */

// Register fields read by the datapath of one side

interface bn_cfg_if #(
    parameter int unsigned NUM_SEGS = 32,
    parameter int unsigned NUM_RIDS = 32
);
  import bn_pkg::*;

  // Controls
  logic fwd_en;
  logic bar2_en;
  logic bar4_en;
  logic poison_drop;
  logic rid_check_en;

  // BAR2 direct window
  logic [63:12] bar2_xlat;
  logic [31:0] bar2_limit;
  logic [5:0] bar2_size_log2;

  // BAR4 segmented window
  logic [5:0] bar4_size_log2;
  logic [NUM_SEGS-1:0] seg_en;
  logic [NUM_SEGS-1:0][63:12] seg_base;

  // Requester-ID table
  logic [NUM_RIDS-1:0] rid_valid;
  logic [NUM_RIDS-1:0][15:0] rid_value;

  // Completion timeout and power management
  logic [23:0] cpl_timeout_prescale;
  logic [7:0] l1_hyst;

  // A held admission or translation register write has committed
  logic tbl_wr_commit;

  // The requester-ID table was written
  logic rid_tbl_wr;

  modport regs(
      output fwd_en,
      output bar2_en,
      output bar4_en,
      output poison_drop,
      output rid_check_en,
      output bar2_xlat,
      output bar2_limit,
      output bar2_size_log2,
      output bar4_size_log2,
      output seg_en,
      output seg_base,
      output rid_valid,
      output rid_value,
      output cpl_timeout_prescale,
      output l1_hyst,
      output tbl_wr_commit,
      output rid_tbl_wr
  );

  modport user(
      input fwd_en,
      input bar2_en,
      input bar4_en,
      input poison_drop,
      input rid_check_en,
      input bar2_xlat,
      input bar2_limit,
      input bar2_size_log2,
      input bar4_size_log2,
      input seg_en,
      input seg_base,
      input rid_valid,
      input rid_value,
      input cpl_timeout_prescale,
      input l1_hyst,
      input tbl_wr_commit,
      input rid_tbl_wr
  );
endinterface

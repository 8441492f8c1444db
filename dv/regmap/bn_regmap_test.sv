// Register header against the RTL package

module bn_regmap_test;
  import bn_pkg::*;

  import "DPI-C" function int bn_regmap_lookup(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int bn_regmap_indexed(
    input string name,
    input int unsigned index,
    output int unsigned value
  );
  import "DPI-C" function int bn_regmap_uncompared();
  import "DPI-C" function string bn_regmap_uncompared_name(input int position);

  localparam int unsigned DWORD_BYTES = DW_BITS / 8;

  // Values the specification's register tables give and no RTL file holds
  localparam int unsigned SEG_ENTRY_DWORDS = 2;
  localparam int unsigned HELD_TABLE_END = 'h800;
  localparam int unsigned SPEC_ID_VALUE = 'h424E0100;
  localparam int unsigned SPEC_BAR_LOG2_RESET = 20;
  localparam int unsigned SPEC_L1_HYST_RESET = 32;
  localparam longint unsigned SPEC_CLOCK_HZ = 450_000_000;
  localparam longint unsigned SPEC_TIMEOUT_US = 10_000;
  localparam int unsigned SPEC_TIMEOUT_TICKS = 8;
  localparam int unsigned SPEC_CAP_FIELD_W = 8;
  localparam int unsigned SPEC_COALESCE_W = 16;

  // Field widths taken from the register interface
  bn_cfg_if #(
      .NUM_SEGS(MAX_SEGS),
      .NUM_RIDS(MAX_RIDS)
  ) cfg ();

  int unsigned passed;
  int unsigned failed;

  function automatic void record(input bit ok, input string text);
    if (ok) begin
      passed++;
      $display("PASS %s", text);
    end else begin
      failed++;
      $display("FAIL %s", text);
    end
  endfunction

  // Compare one plain macro with its expected value
  function automatic void compare(input string name, input int unsigned expected,
                                  input string source);
    int unsigned actual;
    if (bn_regmap_lookup(name, actual) == 0) begin
      record(1'b0, $sformatf("%s is missing from the header", name));
    end else begin
      record(actual == expected, $sformatf(
             "%s header 0x%08h, %s 0x%08h", name, actual, source, expected));
    end
  endfunction

  // Compare one table macro at one index
  function automatic void compare_indexed(input string name, input int unsigned index,
                                          input int unsigned expected);
    int unsigned actual;
    if (bn_regmap_indexed(name, index, actual) == 0) begin
      record(1'b0, $sformatf("%s(%0d) is missing from the header", name, index));
    end else begin
      record(actual == expected, $sformatf(
             "%s(%0d) header 0x%08h, expected 0x%08h", name, index, actual, expected));
    end
  endfunction

  // Compare a field's shift and mask
  function automatic void compare_field(input string name, input int unsigned shift,
                                        input int unsigned width, input string source);
    int unsigned mask;
    mask = 32'(((64'd1 << width) - 64'd1) << shift);
    compare({name, "_SHIFT"}, shift, source);
    compare({name, "_MASK"}, mask, source);
  endfunction

  // Read a macro for a layout check
  function automatic int unsigned header_value(input string name);
    int unsigned value;
    void'(bn_regmap_lookup(name, value));
    return value;
  endfunction

  function automatic int unsigned header_entry(input string name, input int unsigned index);
    int unsigned value;
    void'(bn_regmap_indexed(name, index, value));
    return value;
  endfunction

  function automatic int unsigned max_bit(input int unsigned field_mask);
    int unsigned result;
    result = 0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (field_mask[bit_index]) begin
        result = bit_index;
      end
    end
    return result;
  endfunction

  initial begin
    int unsigned uncompared;
    passed = 0;
    failed = 0;

    // Check geometry and sizes
    $display("regmap: geometry and sizes");
    compare("BN_NTB_BAR0_BYTES", BAR0_BYTES, "package");
    compare("BN_NTB_PEER_BASE", 32'(REG_PEER_BASE), "package");
    compare("BN_NTB_NUM_DOORBELLS", NUM_DOORBELLS, "package");
    compare("BN_NTB_NUM_SPADS", NUM_SPADS, "package");
    compare("BN_NTB_NUM_MSGS", NUM_MSGS, "package");

    // Check register offsets
    $display("regmap: register offsets");
    compare("BN_NTB_ID", 32'(REG_ID), "package");
    compare("BN_NTB_CAP", 32'(REG_CAP), "package");
    compare("BN_NTB_CTRL", 32'(REG_CTRL), "package");
    compare("BN_NTB_STATUS", 32'(REG_STATUS), "package");
    compare("BN_NTB_BAR2_XLAT_LO", 32'(REG_BAR2_XLAT_LO), "package");
    compare("BN_NTB_BAR2_XLAT_HI", 32'(REG_BAR2_XLAT_HI), "package");
    compare("BN_NTB_BAR2_LIMIT", 32'(REG_BAR2_LIMIT), "package");
    compare("BN_NTB_BAR_SIZE", 32'(REG_BAR_SIZE), "package");
    compare("BN_NTB_CPL_TIMEOUT", 32'(REG_CPL_TIMEOUT), "package");
    compare("BN_NTB_L1_HYST", 32'(REG_L1_HYST), "package");
    compare("BN_NTB_COALESCE", 32'(REG_COALESCE), "package");
    compare("BN_NTB_ERR_STATUS", 32'(REG_ERR_STATUS), "package");
    compare("BN_NTB_CNT_UR", 32'(REG_CNT_UR), "package");
    compare("BN_NTB_CNT_MALFORMED", 32'(REG_CNT_MALFORMED), "package");
    compare("BN_NTB_CNT_POISONED", 32'(REG_CNT_POISONED), "package");
    compare("BN_NTB_CNT_PEER_DROP", 32'(REG_CNT_PEER_DROP), "package");
    compare("BN_NTB_CNT_UNEXP_CPL", 32'(REG_CNT_UNEXP_CPL), "package");
    compare("BN_NTB_CNT_TIMEOUT", 32'(REG_CNT_TIMEOUT), "package");
    compare("BN_NTB_DB_STATUS", 32'(REG_DB_STATUS), "package");
    compare("BN_NTB_DB_MASK", 32'(REG_DB_MASK), "package");
    compare("BN_NTB_DB_MASK_SET", 32'(REG_DB_MASK_SET), "package");
    compare("BN_NTB_DB_MASK_CLR", 32'(REG_DB_MASK_CLR), "package");
    compare("BN_NTB_MSG_STATUS", 32'(REG_MSG_STATUS), "package");
    compare("BN_NTB_PEER_DB_SET", 32'(REG_PEER_DB_SET), "package");

    // Check table bases and strides
    $display("regmap: table bases and strides");
    compare("BN_NTB_VEC_MAP_BASE", 32'(REG_VEC_MAP), "package");
    compare("BN_NTB_VEC_MAP_STRIDE", DWORD_BYTES, "package");
    compare("BN_NTB_SPAD_BASE", 32'(REG_SPAD), "package");
    compare("BN_NTB_SPAD_STRIDE", DWORD_BYTES, "package");
    compare("BN_NTB_MSG_IN_BASE", 32'(REG_MSG_IN), "package");
    compare("BN_NTB_MSG_IN_STRIDE", DWORD_BYTES, "package");
    compare("BN_NTB_SEG_BASE", 32'(REG_SEG_TABLE), "package");
    compare("BN_NTB_SEG_STRIDE", SEG_ENTRY_DWORDS * DWORD_BYTES, "specification");
    compare("BN_NTB_RID_BASE", 32'(REG_RID_TABLE), "package");
    compare("BN_NTB_RID_STRIDE", DWORD_BYTES, "package");
    compare("BN_NTB_PEER_SPAD_BASE", 32'(REG_PEER_SPAD), "package");
    compare("BN_NTB_PEER_SPAD_STRIDE", DWORD_BYTES, "package");
    compare("BN_NTB_PEER_MSG_BASE", 32'(REG_PEER_MSG), "package");
    compare("BN_NTB_PEER_MSG_STRIDE", DWORD_BYTES, "package");

    // Check every table entry
    $display("regmap: table entries");
    for (int unsigned index = 0; index < NUM_DOORBELLS; index++) begin
      compare_indexed("BN_NTB_VEC_MAP", index, 32'(REG_VEC_MAP) + DWORD_BYTES * index);
    end
    for (int unsigned index = 0; index < NUM_SPADS; index++) begin
      compare_indexed("BN_NTB_SPAD", index, 32'(REG_SPAD) + DWORD_BYTES * index);
      compare_indexed("BN_NTB_PEER_SPAD", index, 32'(REG_PEER_SPAD) + DWORD_BYTES * index);
    end
    for (int unsigned index = 0; index < NUM_MSGS; index++) begin
      compare_indexed("BN_NTB_MSG_IN", index, 32'(REG_MSG_IN) + DWORD_BYTES * index);
      compare_indexed("BN_NTB_PEER_MSG", index, 32'(REG_PEER_MSG) + DWORD_BYTES * index);
    end
    for (int unsigned index = 0; index < MAX_SEGS; index++) begin
      compare_indexed("BN_NTB_SEG_LO", index,
                      32'(REG_SEG_TABLE) + SEG_ENTRY_DWORDS * DWORD_BYTES * index);
      compare_indexed("BN_NTB_SEG_HI", index,
                      32'(REG_SEG_TABLE) + SEG_ENTRY_DWORDS * DWORD_BYTES * index + DWORD_BYTES);
    end
    for (int unsigned index = 0; index < MAX_RIDS; index++) begin
      compare_indexed("BN_NTB_RID", index, 32'(REG_RID_TABLE) + DWORD_BYTES * index);
    end

    // Check that full-size tables do not overlap
    $display("regmap: table layout");
    record(header_entry("BN_NTB_VEC_MAP", NUM_DOORBELLS - 1) < header_value("BN_NTB_SPAD_BASE"),
           "vector map ends below the scratchpads");
    record(header_entry("BN_NTB_SPAD", NUM_SPADS - 1) < header_value("BN_NTB_MSG_IN_BASE"),
           "scratchpads end below the inbound messages");
    record(header_entry("BN_NTB_MSG_IN", NUM_MSGS - 1) < header_value("BN_NTB_SEG_BASE"),
           "inbound messages end below the segment table");
    record(header_entry("BN_NTB_SEG_HI", MAX_SEGS - 1) < header_value("BN_NTB_RID_BASE"), $sformatf(
           "%0d segments end below the requester-ID table", MAX_SEGS));
    record(header_entry("BN_NTB_RID", MAX_RIDS - 1) < HELD_TABLE_END, $sformatf(
           "%0d requester-ID entries end inside the held table range", MAX_RIDS));
    record(HELD_TABLE_END <= header_value("BN_NTB_PEER_BASE"),
           "local registers end below the peer region");
    record(header_entry("BN_NTB_PEER_SPAD", NUM_SPADS - 1) < header_value("BN_NTB_PEER_MSG_BASE"),
           "peer scratchpads end below the peer messages");
    record(header_entry("BN_NTB_PEER_MSG", NUM_MSGS - 1) < header_value("BN_NTB_BAR0_BYTES"),
           "peer messages end inside BAR0");

    // Check register fields
    $display("regmap: register fields");
    compare_field("BN_NTB_CAP_NUM_SEGS", 0, SPEC_CAP_FIELD_W, "specification");
    compare_field("BN_NTB_CAP_NUM_RIDS", 8, SPEC_CAP_FIELD_W, "specification");
    compare_field("BN_NTB_CAP_MAX_TAG", 16, SPEC_CAP_FIELD_W, "specification");
    compare_field("BN_NTB_CTRL_FWD_EN", CTRL_FWD_EN, 1, "package");
    compare_field("BN_NTB_CTRL_BAR2_EN", CTRL_BAR2_EN, 1, "package");
    compare_field("BN_NTB_CTRL_BAR4_EN", CTRL_BAR4_EN, 1, "package");
    compare_field("BN_NTB_CTRL_POISON_DROP", CTRL_POISON_DROP, 1, "package");
    compare_field("BN_NTB_CTRL_RID_CHECK_EN", CTRL_RID_CHECK_EN, 1, "package");
    compare_field("BN_NTB_STATUS_LINK", 0, $bits(bn_link_e), "package");
    compare_field("BN_NTB_STATUS_PEER_DOWN", $bits(bn_link_e), 1, "specification");
    compare_field("BN_NTB_BAR2_XLAT_LO_BASE", $low(cfg.bar2_xlat), 32 - $low(cfg.bar2_xlat),
                  "interface");
    compare_field("BN_NTB_BAR_SIZE_BAR2_LOG2", 0, $bits(cfg.bar2_size_log2), "interface");
    compare_field("BN_NTB_BAR_SIZE_BAR4_LOG2", 8, $bits(cfg.bar4_size_log2), "interface");
    compare_field("BN_NTB_CPL_TIMEOUT_PRESCALE", 0, $bits(cfg.cpl_timeout_prescale), "interface");
    compare_field("BN_NTB_L1_HYST_CYCLES", 0, $bits(cfg.l1_hyst), "interface");
    compare_field("BN_NTB_COALESCE_CYCLES", 0, SPEC_COALESCE_W, "specification");
    compare_field("BN_NTB_ERR_STATUS_OVERFLOW", 0, 1, "specification");
    compare_field("BN_NTB_MSG_STATUS_FULL", 0, NUM_MSGS, "package");
    compare_field("BN_NTB_VEC_MAP_VECTOR", 0, MSIX_VEC_W, "package");
    compare_field("BN_NTB_SEG_LO_EN", 0, 1, "specification");
    compare_field("BN_NTB_SEG_LO_BASE", $low(cfg.seg_base[0]), 32 - $low(cfg.seg_base[0]),
                  "interface");
    compare_field("BN_NTB_RID_ID", 0, $bits(cfg.rid_value[0]), "interface");
    compare_field("BN_NTB_RID_VALID", 31, 1, "specification");

    // Check that the fields hold the largest swept sizes
    record(max_bit(header_value("BN_NTB_CAP_NUM_SEGS_MASK")) - header_value(
           "BN_NTB_CAP_NUM_SEGS_SHIFT") + 1 >= $clog2(MAX_SEGS + 1),
           "CAP.NUM_SEGS holds the largest segment count");
    record(max_bit(header_value("BN_NTB_CAP_NUM_RIDS_MASK")) - header_value(
           "BN_NTB_CAP_NUM_RIDS_SHIFT") + 1 >= $clog2(MAX_RIDS + 1),
           "CAP.NUM_RIDS holds the largest table size");
    record(max_bit(header_value("BN_NTB_CAP_MAX_TAG_MASK")) - header_value(
           "BN_NTB_CAP_MAX_TAG_SHIFT") + 1 >= $clog2(MAX_TAGS),
           "CAP.MAX_TAG holds the largest tag number");
    record((header_value("BN_NTB_STATUS_LINK_MASK") & header_value("BN_NTB_STATUS_PEER_DOWN_MASK"
           )) == 0, "STATUS fields do not overlap");
    record((header_value("BN_NTB_BAR_SIZE_BAR2_LOG2_MASK") & header_value(
           "BN_NTB_BAR_SIZE_BAR4_LOG2_MASK")) == 0, "BAR_SIZE fields do not overlap");
    record((header_value("BN_NTB_SEG_LO_EN_MASK") & header_value("BN_NTB_SEG_LO_BASE_MASK")) == 0,
           "SEG_LO fields do not overlap");
    record((header_value("BN_NTB_RID_ID_MASK") & header_value("BN_NTB_RID_VALID_MASK")) == 0,
           "RID fields do not overlap");

    // Check link states, vectors and error types
    $display("regmap: encodings");
    compare("BN_NTB_LINK_L0", 32'(LINK_L0), "package");
    compare("BN_NTB_LINK_L1", 32'(LINK_L1), "package");
    compare("BN_NTB_LINK_DOWN", 32'(LINK_DOWN), "package");
    compare("BN_NTB_VEC_MSG", 32'(VEC_MSG), "package");
    compare("BN_NTB_VEC_LINK", 32'(VEC_LINK), "package");
    compare("BN_NTB_VEC_ERR", 32'(VEC_ERR), "package");
    compare("BN_NTB_ERR_UR", 32'(ERR_UR), "package");
    compare("BN_NTB_ERR_MALFORMED", 32'(ERR_MALFORMED), "package");
    compare("BN_NTB_ERR_POISONED", 32'(ERR_POISONED), "package");
    compare("BN_NTB_ERR_UNEXP_CPL", 32'(ERR_UNEXP_CPL), "package");
    compare("BN_NTB_ERR_CPL_TIMEOUT", 32'(ERR_CPL_TIMEOUT), "package");
    compare("BN_NTB_ERR_PEER_DROP", 32'(ERR_PEER_DROP), "package");

    // Check reset values
    $display("regmap: reset values");
    compare("BN_NTB_ID_VALUE", SPEC_ID_VALUE, "specification");
    compare("BN_NTB_CTRL_RESET", 32'd1 << CTRL_RID_CHECK_EN, "package");
    compare("BN_NTB_BAR_SIZE_RESET", (SPEC_BAR_LOG2_RESET << header_value(
            "BN_NTB_BAR_SIZE_BAR2_LOG2_SHIFT")) | (SPEC_BAR_LOG2_RESET << header_value(
            "BN_NTB_BAR_SIZE_BAR4_LOG2_SHIFT")), "specification");
    compare("BN_NTB_CPL_TIMEOUT_RESET",
            32'(SPEC_CLOCK_HZ * SPEC_TIMEOUT_US / 1_000_000 / SPEC_TIMEOUT_TICKS), "specification");
    compare("BN_NTB_L1_HYST_RESET", SPEC_L1_HYST_RESET, "specification");

    // Fail on any header macro that nothing compared
    uncompared = bn_regmap_uncompared();
    for (int position = 0; position < int'(uncompared); position++) begin
      record(1'b0, $sformatf("%s is never compared", bn_regmap_uncompared_name(position)));
    end

    $finish;
  end

  // Print the summary after the simulator's own finish message
  final begin
    $display("%0d passed, %0d failed", passed, failed);
  end

endmodule

// Reference model check against the translation vectors

module bn_tb_ref_check;
  import bn_pkg::*;
  import bn_tb_pkg::*;

  initial begin
    bn_ref_model model;
    bn_tlp tlp;
    bn_pred pred;
    logic [127:0] words[0:191];
    // The kind field and the padding of a setup word are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    logic [127:0] setup_word;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [HDR_W-1:0] mask;
    string vectors;
    int unsigned count;
    int unsigned passed;
    int unsigned failed;
    if (!$value$plusargs("VECTORS=%s", vectors)) vectors = "dv/tests/cases/xlat_vectors.hex";
    foreach (words[i]) words[i] = '0;
    $readmemh(vectors, words);
    count = 0;
    while (count < 64 && words[3*count+1] != '0) count++;
    passed = 0;
    failed = (count == 0) ? 1 : 0;

    // Set up the model as the top-level test does
    model = new(32, 32, 64);
    model.side[1].cfg.func_id = 16'h0200;
    model.side[1].cfg.max_payload = 3'd2;
    model.side[1].cfg.max_read_req = 3'd5;
    model.side[1].cfg.ro_en = 1'b1;
    model.side[1].cfg.ido_en = 1'b1;
    model.reg_write(0, REG_BAR2_LIMIT, 32'h0010_0000);
    model.reg_write(0, REG_RID_TABLE, 32'h8000_1234);
    model.reg_write(0, REG_CTRL, 32'h17);

    // Compare each translated header
    for (int unsigned i = 0; i < count; i++) begin
      setup_word = words[3*i];
      if (setup_word[119:112] == 2) begin
        model.reg_write(0, REG_BAR2_XLAT_LO, setup_word[31:0]);
        model.reg_write(0, REG_BAR2_XLAT_HI, setup_word[63:32]);
      end else begin
        model.reg_write(0, REG_SEG_TABLE + 13'(8 * setup_word[111:104]) + 13'd4, setup_word[63:32]);
        model.reg_write(0, REG_SEG_TABLE + 13'(8 * setup_word[111:104]), {setup_word[31:12], 12'h001
                        });
      end
      tlp = new();
      tlp.hdr = words[3*i+1];
      tlp.bar = 3'(setup_word[119:112]);
      if (tlp.cls() == CLS_P) tlp.fill(i);
      pred = model.predict(0, tlp);
      mask = pred.tag_masked ? bn_scoreboard::tag_mask() : '1;
      if (pred.route == ROUTE_FWD && ((pred.out.hdr ^ words[3*i+2]) & mask) == 0) begin
        passed++;
        $display("vector %0d passed: %032x", i, words[3*i+2]);
      end else begin
        failed++;
        $display("vector %0d FAILED: route %0d, model %032x, expected %032x", i, pred.route,
                 pred.out == null ? '0 : pred.out.hdr, words[3*i+2]);
      end
    end
    $display("ref_xlat: %0d vectors, %0d passed, %0d failed", count, passed, failed);
    if (failed != 0) $fatal(1, "ref_xlat failed");
    $display("PASSED ref_xlat");
    $finish;
  end
endmodule

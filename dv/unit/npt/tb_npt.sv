// Non-posted tracker unit testbench

module tb_npt
  import bn_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 64,
    parameter int unsigned DATA_W = 512,
    parameter int unsigned RUN_THROUGHPUT = 1
);

  localparam int unsigned CBUF_BYTES = 32768;
  localparam int unsigned NP_DEPTH = 8;
  localparam int unsigned DW_PER_BEAT = DATA_W / 32;
  localparam int unsigned DW_CNT_W = $clog2(DW_PER_BEAT + 1);
  localparam int unsigned BEATS_PER_CHUNK = 512 / DATA_W;
  localparam int unsigned CBUF_CHUNKS = CBUF_BYTES / 64;
  localparam logic [23:0] RESET_PRESCALE = 24'd8;
  localparam int unsigned AGE_TICKS = 8;
  localparam logic [15:0] BRIDGE_ID = 16'h0100;
  localparam logic [15:0] COMPLETER_ID = 16'h0c00;
  // Completer latency of 1.5 us and the x8 link's payload rate, in 450 MHz cycles
  localparam int unsigned LINK_LATENCY = 675;
  localparam real LINK_BYTES_PER_CYCLE = 31.67;

  // Clocks and reset
  bit clk;
  logic rst;
  logic clk_ing;
  logic clk_egr;
  logic ing_req;
  logic egr_req;
  logic link_contain;
  logic requester_down;
  logic quarantine;
  logic tags_busy;
  logic cpl_held;
  bn_err_evt_t err;
  longint cycle;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  bn_clk_gate u_gate_ing (
      .clk    (clk),
      .en     (ing_req || rst),
      .test_en(1'b0),
      .gclk   (clk_ing)
  );

  bn_clk_gate u_gate_egr (
      .clk    (clk),
      .en     (egr_req || rst),
      .test_en(1'b0),
      .gclk   (clk_egr)
  );

  bn_cfg_if cfg ();
  bn_npt_alloc_if alloc ();
  bn_beat_if #(.DATA_W(DATA_W)) cpl_in ();
  bn_beat_if #(.DATA_W(DATA_W)) cpl_out ();

  bn_npt #(
      .DATA_W        (DATA_W),
      .NUM_TAGS      (NUM_TAGS),
      .CBUF_BYTES    (CBUF_BYTES),
      .NP_DEPTH      (NP_DEPTH),
      .RESET_PRESCALE(RESET_PRESCALE)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .clk_ing       (clk_ing),
      .clk_egr       (clk_egr),
      .regs_cfg      (cfg.user),
      .func_id       (BRIDGE_ID),
      .link_contain  (link_contain),
      .requester_down(requester_down),
      .alloc         (alloc.npt),
      .cpl_in        (cpl_in.dst),
      .cpl_out       (cpl_out.src),
      .quarantine    (quarantine),
      .tags_busy     (tags_busy),
      .cpl_held      (cpl_held),
      .err           (err),
      .ing_req       (ing_req),
      .egr_req       (egr_req)
  );

  // Reference model of the reads
  typedef struct {
    int serial;
    logic [15:0] req_id;
    logic [9:0] orig_tag;
    longint addr;
    int len;
    logic [3:0] first_be;
    logic [3:0] last_be;
    logic [2:0] tc;
    logic [2:0] attr;
    int bytes;
    int first_byte;
    int remaining;
    int lines_left;
    int hdrs_left;
    int bridge_tag;
    bit orphan;
    bit active;
  } read_t;

  typedef struct {
    bit synth;
    logic [2:0] status;
    bit has_data;
    bit poisoned;
    int length;
    int byte_count;
    int lower_addr;
    logic [2:0] tc;
    logic [2:0] attr;
    logic [31:0] words[$];
  } expect_t;

  typedef struct {
    logic [HDR_W-1:0] hdr;
    logic [DATA_W-1:0] data;
    logic sop;
    logic eop;
    int dw_count;
  } beat_t;

  typedef struct {
    longint due;
    int serial;
  } pending_t;

  typedef enum int {
    OUT_STORE,
    OUT_DROP,
    OUT_DISCARD
  } outcome_e;

  read_t reads[int];
  int tag_owner[int];
  expect_t expected[int][$];
  int next_serial = 1;
  int expect_unexp = 0;
  int expect_timeout = 0;
  int seen_unexp;
  int seen_timeout;
  int modeled_timeouts;
  int expect_timeout_tags[int];
  int seen_timeout_tags[int];
  int errors = 0;
  int passed = 0;
  int failed = 0;
  longint payload_out;
  longint completions_out;
  longint reset_end_cycle;

  // Outputs of reads whose fate a test decides afterwards
  bit capture_mode = 1'b0;
  logic [HDR_W-1:0] captured[int][$];

  // Bytes of a read from its length and byte enables
  function automatic int request_bytes(int len, logic [3:0] first_be, logic [3:0] last_be);
    int low;
    int high;
    if (first_be == 4'h0) return 1;
    low = 0;
    while (!first_be[low]) low++;
    if (len == 1) begin
      high = 3;
      while (!first_be[high]) high--;
      return high - low + 1;
    end
    high = 3;
    while (!last_be[high]) high--;
    return 4 * (len - 1) - low + high + 1;
  endfunction

  function automatic int first_skip(logic [3:0] first_be);
    int low;
    if (first_be == 4'h0) return 0;
    low = 0;
    while (!first_be[low]) low++;
    return low;
  endfunction

  // 64-byte blocks touched by the dword span of a read
  function automatic int request_chunks(longint addr, int len);
    longint start;
    longint stop;
    start = addr & ~longint'(3);
    stop  = start + 4 * len - 1;
    return int'((stop >> 6) - (start >> 6) + 1);
  endfunction

  function automatic logic [7:0] pattern(int serial, longint address);
    return 8'(serial * 131 + int'(address) * 7 + int'(address >> 8) + 3);
  endfunction

  function automatic int key_of(logic [15:0] req_id, logic [9:0] orig_tag);
    return int'({req_id, orig_tag});
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("  error at cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("FAIL (stopped after %0d errors)", errors);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "too many errors");
    end
  endfunction

  // Port drivers
  logic alloc_valid_r = 1'b0;
  logic alloc_refuse_r = 1'b0;
  logic cancel_r = 1'b0;
  logic [TAG_IDX_W-1:0] cancel_tag_r = '0;
  logic sent_r = 1'b0;
  logic [TAG_IDX_W-1:0] sent_tag_r = '0;
  logic [HDR_W-1:0] alloc_hdr_r = '0;
  logic link_contain_r = 1'b0;
  logic requester_down_r = 1'b0;
  logic out_ready_r;
  int out_ready_pct = 100;
  logic [23:0] prescale_r = 24'd1024;
  logic rst_r = 1'b1;
  beat_t send_q[$];
  bit rate_limit = 1'b0;
  real link_credit;

  assign alloc.valid = alloc_valid_r;
  assign alloc.refuse = alloc_refuse_r;
  assign alloc.hdr = alloc_hdr_r;
  assign alloc.cancel = cancel_r;
  assign alloc.cancel_tag = cancel_tag_r;
  assign alloc.tx_cancel = 1'b0;
  assign alloc.tx_cancel_tag = '0;
  assign alloc.tx_sent = sent_r;
  assign alloc.tx_sent_tag = sent_tag_r;
  assign link_contain = link_contain_r;
  assign requester_down = requester_down_r;
  assign rst = rst_r;
  assign cfg.cpl_timeout_prescale = prescale_r;
  assign cfg.fwd_en = 1'b0;
  assign cfg.bar2_en = 1'b0;
  assign cfg.bar4_en = 1'b0;
  assign cfg.poison_drop = 1'b0;
  assign cfg.rid_check_en = 1'b0;
  assign cfg.bar2_xlat = '0;
  assign cfg.bar2_limit = '0;
  assign cfg.bar2_size_log2 = '0;
  assign cfg.bar4_size_log2 = '0;
  assign cfg.seg_en = '0;
  assign cfg.seg_base = '0;
  assign cfg.rid_valid = '0;
  assign cfg.rid_value = '0;
  assign cfg.l1_hyst = '0;
  assign cfg.tbl_wr_commit = 1'b0;
  assign cfg.rid_tbl_wr = 1'b0;

  // Completer link: a beat goes out only when ready was high the cycle before
  initial
    forever begin
      @(posedge clk);
      if (rate_limit)
        link_credit = (link_credit < 128.0) ? link_credit + LINK_BYTES_PER_CYCLE : link_credit;
      if (!rst && cpl_in.ready && send_q.size() != 0 && (!rate_limit || link_credit >= 64.0)) begin
        beat_t beat;
        beat = send_q.pop_front();
        if (rate_limit) link_credit -= (beat.dw_count == 0) ? 16.0 : 4.0 * beat.dw_count;
        cpl_in.valid <= 1'b1;
        cpl_in.hdr <= beat.hdr;
        cpl_in.data <= beat.data;
        cpl_in.sop <= beat.sop;
        cpl_in.eop <= beat.eop;
        cpl_in.dw_count <= DW_CNT_W'(beat.dw_count);
      end else begin
        cpl_in.valid <= 1'b0;
      end
    end

  assign cpl_in.meta = '0;

  // Requester side backpressure
  always @(posedge clk) begin
    out_ready_r <= ($urandom_range(99) < out_ready_pct);
  end

  assign cpl_out.ready = out_ready_r;

  // Non-posted slots held by refusals, kept as bn_ord keeps them
  int held_slots = 0;

  always @(posedge clk) begin
    if (rst || requester_down) begin
      held_slots <= 0;
    end else begin
      if (alloc.refuse_done && held_slots == 0) fail("refusal reported sent with no slot held");
      if (int'(u_dut.u_drain.refuse_count_q) != held_slots)
        fail($sformatf("%0d refusals queued against %0d slots held", u_dut.u_drain.refuse_count_q,
                       held_slots));
      held_slots <= held_slots + int'(alloc.valid && alloc.ready && alloc.refuse) -
          int'(alloc.refuse_done);
    end
  end

  // Output monitor and scoreboard
  beat_t out_beats[$];

  initial
    forever begin
      @(posedge clk);
      if (!rst && cpl_out.valid && cpl_out.ready) begin
        beat_t beat;
        beat.hdr = cpl_out.hdr;
        beat.data = cpl_out.data;
        beat.sop = cpl_out.sop;
        beat.eop = cpl_out.eop;
        beat.dw_count = int'(cpl_out.dw_count);
        if (beat.sop != (out_beats.size() == 0)) fail("output framing broken");
        if (cpl_out.meta.orig_req_id != cpl_req_id(
                cpl_out.hdr
            ) || cpl_out.meta.orig_tag != cpl_tag(
                cpl_out.hdr
            ) || cpl_out.meta.cls != CLS_CPL) begin
          fail("output meta does not carry the original IDs");
        end
        out_beats.push_back(beat);
        payload_out += 4 * beat.dw_count;
        if (beat.eop) begin
          completions_out++;
          check_output();
          out_beats.delete();
        end
      end
    end

  // Event trace for debugging a failing test
  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && !rst) begin
      if (alloc.valid && alloc.ready)
        $display("%0d grant tag %0d refuse %0d", cycle, alloc.tag, alloc.refuse);
      if (cpl_in.valid)
        $display(
            "%0d in sop %0d eop %0d tag %0d dw %0d",
            cycle,
            cpl_in.sop,
            cpl_in.eop,
            cpl_tag(
                cpl_in.hdr
            ),
            cpl_in.dw_count
        );
      if (cpl_out.valid && cpl_out.ready)
        $display(
            "%0d out sop %0d eop %0d tag %h status %0d dw %0d",
            cycle,
            cpl_out.sop,
            cpl_out.eop,
            cpl_tag(
                cpl_out.hdr
            ),
            cpl_status(
                cpl_out.hdr
            ),
            cpl_out.dw_count
        );
      if (err.valid) $display("%0d err %0d", cycle, err.kind);
      if (alloc.valid && !alloc.ready && cycle % 1000 == 0) begin
        $display("%0d alloc waiting: free lines %0d hdrs %0d head %0d tail %0d", cycle,
                 u_dut.u_tags.free_lines_q, u_dut.u_tags.free_hdrs_q, u_dut.u_tags.free_head_q,
                 u_dut.u_tags.free_tail_q);
      end
    end
  end

  // Error events, each carrying a completion header
  initial
    forever begin
      @(posedge clk);
      if (!rst && err.valid) begin
        if (hdr_type(err.hdr) != TYPE_CPL) fail("error report without a completion header");
        if (err.kind == ERR_UNEXP_CPL) begin
          seen_unexp++;
        end else if (err.kind == ERR_CPL_TIMEOUT) begin
          seen_timeout++;
          if (cpl_status(err.hdr) != CPL_CA) fail("timeout report without its Completer Abort");
          if (cpl_req_id(err.hdr) != BRIDGE_ID) fail("timeout report without the bridge ID");
          if (int'(cpl_tag(err.hdr)) >= int'(NUM_TAGS)) fail("timeout report without a bridge tag");
          seen_timeout_tags[int'(cpl_tag(err.hdr))]++;
        end else begin
          fail($sformatf("unexpected error kind %0d", err.kind));
        end
      end
    end

  function automatic void check_output();
    logic [HDR_W-1:0] hdr;
    int key;
    expect_t exp;
    int word_count;
    hdr = out_beats[0].hdr;
    key = key_of(cpl_req_id(hdr), cpl_tag(hdr));
    if (capture_mode && (!expected.exists(key) || expected[key].size() == 0)) begin
      captured[key].push_back(hdr);
      return;
    end
    if (!expected.exists(key) || expected[key].size() == 0) begin
      fail($sformatf("completion for req %h tag %h not expected", cpl_req_id(hdr), cpl_tag(hdr)));
      return;
    end
    exp = expected[key].pop_front();
    if (cpl_status(hdr) != exp.status)
      fail($sformatf("status %0d, expected %0d", cpl_status(hdr), exp.status));
    if (cpl_byte_count(hdr) != 12'(exp.byte_count)) begin
      fail($sformatf("byte count %0d, expected %0d", cpl_byte_count(hdr), exp.byte_count));
    end
    if (int'(cpl_lower_addr(hdr)) != exp.lower_addr) begin
      fail($sformatf("lower address %h, expected %h", cpl_lower_addr(hdr), exp.lower_addr));
    end
    if (hdr_has_data(hdr) != exp.has_data || hdr_type(hdr) != TYPE_CPL)
      fail("wrong format or type");
    if (hdr_tc(hdr) != exp.tc || {hdr[18], hdr[13:12]} != exp.attr)
      fail("wrong traffic class or attributes");
    if (hdr_ep(hdr) != exp.poisoned) fail("poisoned bit not kept");
    if (exp.synth && cpl_completer_id(hdr) != 16'd0) fail("synthesized completer ID");
    if (!exp.synth && cpl_completer_id(hdr) != COMPLETER_ID) fail("completer ID changed");
    word_count = 0;
    foreach (out_beats[index]) begin
      if (index != 0 && out_beats[index].sop) fail("sop inside a TLP");
      for (int word = 0; word < out_beats[index].dw_count; word++) begin
        if (word_count >= exp.words.size()) begin
          fail("more payload than expected");
          return;
        end
        if (out_beats[index].data[32*word+:32] != exp.words[word_count]) begin
          fail($sformatf(
               "payload dword %0d is %h, expected %h",
               word_count,
               out_beats[index].data[32*word+:32],
               exp.words[word_count]
               ));
          return;
        end
        word_count++;
      end
      if (!out_beats[index].eop && out_beats[index].dw_count != DW_PER_BEAT)
        fail("short beat inside a TLP");
    end
    if (word_count != exp.words.size())
      fail($sformatf("payload %0d dwords, expected %0d", word_count, exp.words.size()));
    if (exp.has_data && int'(hdr_len_dw(hdr)) != exp.length) fail("length changed");
  endfunction

  function automatic expect_t synth_expect(logic [2:0] status, int byte_count, int first_byte,
                                           read_t read);
    expect_t exp;
    exp.synth = 1'b1;
    exp.status = status;
    exp.has_data = 1'b0;
    exp.poisoned = 1'b0;
    exp.length = 0;
    exp.byte_count = byte_count & 4095;
    exp.lower_addr = first_byte & 127;
    exp.tc = read.tc;
    exp.attr = read.attr;
    exp.words.delete();
    return exp;
  endfunction

  // Build a read request header
  function automatic logic [HDR_W-1:0] read_header(read_t read);
    logic [HDR_W-1:0] hdr;
    hdr = '0;
    hdr[31:29] = FMT_4DW_ND;
    hdr[28:24] = TYPE_MEM;
    hdr[23] = read.orig_tag[9];
    hdr[22:20] = read.tc;
    hdr[19] = read.orig_tag[8];
    hdr[18] = read.attr[2];
    hdr[13:12] = read.attr[1:0];
    hdr[9:0] = 10'(read.len);
    hdr[63:48] = read.req_id;
    hdr[47:40] = read.orig_tag[7:0];
    hdr[39:36] = read.last_be;
    hdr[35:32] = read.first_be;
    hdr[95:64] = 32'(read.addr >> 32);
    hdr[127:98] = 30'(read.addr >> 2);
    return hdr;
  endfunction

  function automatic read_t make_read(logic [15:0] req_id, logic [9:0] orig_tag, longint addr,
                                      int len, logic [3:0] first_be, logic [3:0] last_be);
    read_t read;
    read.serial = next_serial++;
    read.req_id = req_id;
    read.orig_tag = orig_tag;
    read.addr = addr & ~longint'(3);
    read.len = len;
    read.first_be = first_be;
    read.last_be = last_be;
    read.tc = 3'(read.serial % 8);
    read.attr = 3'(read.serial % 5);
    read.bytes = request_bytes(len, first_be, last_be);
    read.first_byte = int'(read.addr & 4095) + first_skip(first_be);
    read.remaining = read.bytes;
    read.hdrs_left = request_chunks(read.addr, len);
    read.lines_left = read.hdrs_left * BEATS_PER_CHUNK;
    read.bridge_tag = -1;
    read.orphan = 1'b0;
    read.active = 1'b0;
    return read;
  endfunction

  // Present a read to the tracker and wait for its grant
  task automatic issue(inout read_t read, input int max_wait = 100000, input bit must_grant = 1'b1);
    int waited;
    bit granted;
    int granted_tag;
    alloc_hdr_r = read_header(read);
    alloc_refuse_r = 1'b0;
    alloc_valid_r = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      granted = alloc.ready && alloc.valid;
      granted_tag = int'(alloc.tag);
      waited++;
    end while (!granted && waited < max_wait);
    #1;
    alloc_valid_r = 1'b0;
    if (!granted) begin
      if (must_grant) fail("read never granted");
      return;
    end
    read.bridge_tag = granted_tag;
    if (tag_owner.exists(read.bridge_tag))
      fail($sformatf("tag %0d granted while still owned", read.bridge_tag));
    read.active = 1'b1;
    read.orphan = requester_down_r;
    tag_owner[read.bridge_tag] = read.serial;
    reads[read.serial] = read;
  endtask

  // Present a refused read once a non-posted slot is free, giving up after max_wait cycles unless
  // it is 0
  bit refuse_taken;
  int refuse_waited;

  task automatic issue_refused(read_t read, input int max_wait = 0);
    expect_t exp;
    refuse_waited = 0;
    refuse_taken  = 1'b0;
    while (held_slots >= int'(NP_DEPTH) && !requester_down_r &&
           (max_wait == 0 || refuse_waited < max_wait)) begin
      @(posedge clk);
      #1;
      refuse_waited++;
    end
    if (held_slots >= int'(NP_DEPTH) && !requester_down_r) return;
    alloc_hdr_r = read_header(read);
    alloc_refuse_r = 1'b1;
    alloc_valid_r = 1'b1;
    do begin
      @(posedge clk);
      refuse_taken = alloc.ready && alloc.valid;
      refuse_waited++;
    end while (!refuse_taken && (max_wait == 0 || refuse_waited < max_wait));
    #1;
    alloc_valid_r  = 1'b0;
    alloc_refuse_r = 1'b0;
    if (!refuse_taken || requester_down_r) return;
    exp = synth_expect(CPL_UR, read.bytes, read.first_byte, read);
    expected[key_of(read.req_id, read.orig_tag)].push_back(exp);
  endtask

  // Queue one completion on the link and predict what the tracker does with it
  task automatic complete(int serial, int first, int count, logic [2:0] status = CPL_SC,
                          bit poisoned = 1'b0, int bc_override = -1, int bridge_tag = -1,
                          bit predict = 1'b1);
    read_t read;
    logic [HDR_W-1:0] hdr;
    int length;
    int start_dw;
    int byte_count;
    int carried;
    int lines;
    bit has_data;
    bit fits;
    outcome_e outcome;
    logic [31:0] words[$];
    expect_t exp;
    read = reads[serial];
    has_data = (status == CPL_SC);
    byte_count = (bc_override >= 0) ? bc_override : read.bytes - (first - read.first_byte);
    start_dw = first >> 2;
    length = has_data ? ((first + count + 3) >> 2) - start_dw : 0;
    hdr = cpl_make(
        has_data,
        status,
        COMPLETER_ID,
        12'(byte_count),
        BRIDGE_ID,
        10'((bridge_tag >= 0) ? bridge_tag : read.bridge_tag),
        7'(first),
        10'(length),
        read.tc,
        read.attr
    );
    hdr[14] = poisoned;
    for (int word = 0; word < length; word++) begin
      logic [31:0] value;
      int byte_address;
      byte_address = 4 * (start_dw + word);
      for (int lane = 0; lane < 4; lane++) begin
        value[8*lane+:8] = pattern(serial, longint'(byte_address) + longint'(lane));
      end
      words.push_back(value);
    end

    // Send the beats
    for (int beat = 0; beat == 0 || beat * DW_PER_BEAT < length; beat++) begin
      beat_t item;
      item.hdr = hdr;
      item.data = '0;
      item.sop = (beat == 0);
      item.dw_count = (length - beat * DW_PER_BEAT > int'(DW_PER_BEAT)) ? DW_PER_BEAT : length - beat * DW_PER_BEAT;
      item.eop = (beat + 1) * DW_PER_BEAT >= length;
      for (int word = 0; word < item.dw_count; word++)
      item.data[32*word+:32] = words[beat*DW_PER_BEAT+word];
      send_q.push_back(item);
    end
    if (!predict) return;

    // Predict its fate
    carried = (byte_count <= 4 * length - (first & 3)) ? byte_count : 4 * length - (first & 3);
    lines   = (length + DW_PER_BEAT - 1) / DW_PER_BEAT;
    if (!read.active || (bridge_tag >= 0 && bridge_tag != read.bridge_tag)) begin
      fits = 1'b0;
    end else if (has_data) begin
      fits = carried <= read.remaining && lines <= read.lines_left && read.hdrs_left > 0;
    end else begin
      fits = read.hdrs_left > 0;
    end
    if (!fits) outcome = OUT_DROP;
    else if (read.orphan) outcome = OUT_DISCARD;
    else outcome = OUT_STORE;
    // A completion of an orphaned read is discarded without a report
    if (outcome == OUT_DROP) expect_unexp++;
    if (outcome == OUT_STORE) begin
      exp = synth_expect(status, byte_count, first, read);
      exp.synth = 1'b0;
      exp.has_data = has_data;
      exp.poisoned = poisoned;
      exp.length = length;
      exp.words = words;
      expected[key_of(read.req_id, read.orig_tag)].push_back(exp);
      read.lines_left -= lines;
      read.hdrs_left -= 1;
    end
    if (outcome != OUT_DROP) begin
      if (has_data) read.remaining -= carried;
      if (!has_data || read.remaining == 0) release_tag(read);
    end
    reads[serial] = read;
  endtask

  function automatic void release_tag(inout read_t read);
    read.active = 1'b0;
    tag_owner.delete(read.bridge_tag);
  endfunction

  // Send a read's data split at every boundary of the given size, 0 for one completion
  task automatic complete_split(int serial, int boundary);
    int position;
    int stop;
    int next;
    position = reads[serial].first_byte;
    stop = position + reads[serial].bytes;
    while (position < stop) begin
      next = (boundary == 0) ? stop : ((position / boundary) + 1) * boundary;
      if (next > stop) next = stop;
      complete(serial, position, next - position);
      position = next;
    end
  endtask

  // A synthesized completion owed for whatever the read still expects
  function automatic void expect_synth(int serial, logic [2:0] status, bit timeout);
    read_t   read;
    expect_t exp;
    read = reads[serial];
    if (timeout) begin
      expect_timeout++;
      modeled_timeouts++;
      expect_timeout_tags[read.bridge_tag]++;
    end
    if (!read.orphan) begin
      exp =
          synth_expect(status, read.remaining, read.first_byte + read.bytes - read.remaining, read);
      expected[key_of(read.req_id, read.orig_tag)].push_back(exp);
    end
    read.active   = 1'b0;
    reads[serial] = read;
  endfunction

  function automatic int pending_expected();
    int total;
    total = 0;
    foreach (expected[key]) total += expected[key].size();
    return total;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // Wait for the link and the output to go quiet
  task automatic settle(int limit = 20000);
    int waited;
    waited = 0;
    while ((send_q.size() != 0 || pending_expected() != 0) && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(20);
    if (pending_expected() != 0)
      fail($sformatf("%0d completions never came out", pending_expected()));
  endtask

  task automatic check_errors();
    if (seen_unexp != expect_unexp)
      fail($sformatf("%0d unexpected-completion reports, expected %0d", seen_unexp, expect_unexp));
    if (seen_timeout != expect_timeout)
      fail($sformatf("%0d timeout reports, expected %0d", seen_timeout, expect_timeout));

    // Compare the tags only where every timeout was predicted read by read
    if (modeled_timeouts != expect_timeout) return;
    foreach (expect_timeout_tags[tag]) begin
      if (!seen_timeout_tags.exists(tag) || seen_timeout_tags[tag] != expect_timeout_tags[tag])
        fail($sformatf("timeout reports of bridge tag %0d differ from the model", tag));
    end
    foreach (seen_timeout_tags[tag]) begin
      if (!expect_timeout_tags.exists(tag))
        fail($sformatf("timeout report of bridge tag %0d, which never timed out", tag));
    end
  endtask

  // Reset the tracker and the model, then wait out the post-reset quarantine
  task automatic reset_dut(bit wait_quarantine = 1'b1);
    rst_r = 1'b1;
    alloc_valid_r = 1'b0;
    send_q.delete();
    wait_cycles(4);
    rst_r = 1'b0;
    reset_end_cycle = cycle;
    alloc_valid_r = 1'b1;
    alloc_refuse_r = 1'b0;
    reads.delete();
    tag_owner.delete();
    expected.delete();
    out_beats.delete();
    @(posedge clk);
    if (alloc.ready) fail("read granted in the first cycle after reset");
    #1;
    alloc_valid_r = 1'b0;
    if (!quarantine) fail("quarantine low after reset");
    if (wait_quarantine) wait_quarantine_end();
  endtask

  task automatic wait_quarantine_end();
    int waited;
    waited = 0;
    alloc_refuse_r = 1'b0;
    while (quarantine && waited < 100000) begin
      if (alloc.ready) fail("tag offered during the post-reset quarantine");
      wait_cycles(1);
      waited++;
    end
    waited = int'(cycle - reset_end_cycle);
    if (waited > int'(RESET_PRESCALE) * (AGE_TICKS + 1) + 4) fail("post-reset quarantine too long");
    if (waited < int'(RESET_PRESCALE) * AGE_TICKS - 4) fail("post-reset quarantine too short");
    wait_cycles(NUM_TAGS + 4);
  endtask

  task automatic begin_test(string name);
    $display("running %s (NUM_TAGS %0d, DATA_W %0d)", name, NUM_TAGS, DATA_W);
    errors = 0;
    expect_unexp = 0;
    expect_timeout = 0;
    seen_unexp = 0;
    seen_timeout = 0;
    modeled_timeouts = 0;
    expect_timeout_tags.delete();
    seen_timeout_tags.delete();
    out_ready_pct = 100;
    prescale_r = 24'd1024;
    reset_dut();
  endtask

  task automatic end_test(string name);
    settle();
    check_errors();
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endtask

  `include "npt_tests.svh"

  initial begin
    run_tests();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "npt unit tests failed");
    $finish;
  end

endmodule

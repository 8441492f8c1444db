// Directed and random tests of bn_npt, included by tb_npt

function automatic logic [3:0] random_first_be(int len);
  logic [3:0] value;
  if (len == 1) begin
    int low;
    int high;
    low   = $urandom_range(3);
    high  = $urandom_range(3, low);
    value = '0;
    for (int lane = low; lane <= high; lane++) value[lane] = 1'b1;
    return value;
  end
  return 4'hf << $urandom_range(3);
endfunction

function automatic logic [3:0] random_last_be(int len);
  if (len == 1) return 4'h0;
  return 4'hf >> $urandom_range(3);
endfunction

// Tags freed by the model after their quarantine has run out
function automatic void forget_tags();
  int stale[$];
  foreach (tag_owner[tag]) begin
    if (!reads[tag_owner[tag]].active) stale.push_back(tag);
  end
  foreach (stale[index]) tag_owner.delete(stale[index]);
endfunction

task automatic test_small_reads();
  read_t read;
  int serials[$];
  logic [3:0] first_bes[$];
  begin_test("small_reads");
  prescale_r = 24'd16;

  // One to three bytes at every offset, and zero-length
  first_bes = '{
      4'b0001,
      4'b0010,
      4'b0100,
      4'b1000,
      4'b0011,
      4'b0110,
      4'b1100,
      4'b0111,
      4'b1110,
      4'b1111,
      4'b0000
  };
  foreach (first_bes[index]) begin
    read = make_read(16'h0011, 10'(index), 64'h2000 + 64'(index * 8), 1, first_bes[index], 4'h0);
    issue(read);
    complete_split(read.serial, 0);
  end

  // Partial first and last dwords, one completion and split at 64 bytes
  read = make_read(16'h0011, 10'h40, 64'h3004, 2, 4'b1000, 4'b0001);
  issue(read);
  complete_split(read.serial, 0);
  read = make_read(16'h0011, 10'h41, 64'h303c, 3, 4'b1111, 4'b0011);
  issue(read);
  complete_split(read.serial, 64);
  read = make_read(16'h0011, 10'h42, 64'h3010, 17, 4'b1110, 4'b0111);
  issue(read);
  complete_split(read.serial, 0);
  read = make_read(16'h0011, 10'h43, 64'h3214, 40, 4'b1100, 4'b0001);
  issue(read);
  complete_split(read.serial, 64);
  settle();

  // A tag that was not freed would time out here and send a Completer Abort
  wait_cycles(16 * 10);
  end_test("small_reads");
endtask

task automatic test_large_reads();
  read_t read;
  begin_test("large_reads");
  read = make_read(16'h0022, 10'h001, 64'h1_0000_0000, 1024, 4'hf, 4'hf);
  issue(read);
  complete_split(read.serial, 64);
  read = make_read(16'h0022, 10'h002, 64'h1_0000_1000, 1024, 4'hf, 4'hf);
  issue(read);
  complete_split(read.serial, 128);
  read = make_read(16'h0022, 10'h003, 64'h1_0000_2000, 1024, 4'hf, 4'hf);
  issue(read);
  complete_split(read.serial, 0);
  read = make_read(16'h0022, 10'h004, 64'h0000_3fc4, 15, 4'he, 4'h3);
  issue(read);
  complete_split(read.serial, 64);
  read = make_read(16'h0022, 10'h005, 64'h0000_5004, 128, 4'h8, 4'h1);
  issue(read);
  complete_split(read.serial, 128);
  end_test("large_reads");
endtask

task automatic test_interleaved();
  read_t read;
  int serials[$];
  int position[$];
  int stop[$];
  bit busy;
  begin_test("interleaved");
  out_ready_pct = 70;
  for (int index = 0; index < 6 && index < int'(NUM_TAGS); index++) begin
    read =
        make_read(16'h0033, 10'(index), 64'h8000 + 64'(index * 4096 + index * 4), 128, 4'hf, 4'hf);
    issue(read);
    serials.push_back(read.serial);
    position.push_back(read.first_byte);
    stop.push_back(read.first_byte + read.bytes);
  end

  // Round robin over the reads, one 64-byte completion at a time
  do begin
    busy = 1'b0;
    foreach (serials[index]) begin
      if (position[index] < stop[index]) begin
        int next;
        next = ((position[index] / 64) + 1) * 64;
        if (next > stop[index]) next = stop[index];
        complete(serials[index], position[index], next - position[index]);
        position[index] = next;
        busy = 1'b1;
      end
    end
  end while (busy);
  end_test("interleaved");
endtask

task automatic test_all_tags_busy();
  read_t read;
  read_t extra;
  int serials[$];
  int freed_tag;
  int victim;
  begin_test("all_tags_busy");
  for (int index = 0; index < int'(NUM_TAGS); index++) begin
    read = make_read(16'h0044, 10'(index), 64'h10000 + 64'(index * 64), 1, 4'hf, 4'h0);
    issue(read);
    serials.push_back(read.serial);
  end
  if (!tags_busy) fail("tags_busy low with every tag in use");

  // The next read waits until one tag ends, and gets exactly that tag
  victim = serials[NUM_TAGS/2];
  freed_tag = reads[victim].bridge_tag;
  extra = make_read(16'h0044, 10'h3ff, 64'h20000, 1, 4'hf, 4'h0);
  fork
    issue(extra);
    begin
      wait_cycles(60);
      if (reads.exists(extra.serial)) fail("read granted with every tag busy");
      complete_split(victim, 0);
    end
  join
  if (reads[extra.serial].bridge_tag != freed_tag) fail("freed tag not reused");
  foreach (serials[index]) begin
    if (serials[index] != victim) complete_split(serials[index], 0);
  end
  complete_split(extra.serial, 0);
  settle();
  if (tags_busy) fail("tags_busy high after every read ended");
  end_test("all_tags_busy");
endtask

task automatic test_buffer_full();
  read_t read;
  read_t extra;
  int serials[$];
  int reads_needed;
  longint release_cycle;
  longint grant_cycle;
  begin_test("buffer_full");
  out_ready_pct = 0;
  reads_needed  = CBUF_CHUNKS / 64;

  // Fill every line with 4 KB reads, or with as many as there are tags
  for (int index = 0; index < reads_needed && index < int'(NUM_TAGS) - 1; index++) begin
    read = make_read(16'h0055, 10'(index), 64'h40000 + 64'(index * 4096), 1024, 4'hf, 4'hf);
    issue(read);
    serials.push_back(read.serial);
  end
  if (serials.size() == reads_needed) begin
    complete_split(serials[0], 64);
    wait_cycles(100);
    // The output pipeline can take a few lines even while stalled, so ask for more
    extra = make_read(16'h0055, 10'h3fe, 64'h80000, 128, 4'hf, 4'hf);
    release_cycle = 0;
    fork
      begin
        issue(extra);
        grant_cycle = cycle;
      end
      begin
        wait_cycles(200);
        release_cycle = cycle;
        out_ready_pct = 100;
      end
    join
    if (grant_cycle <= release_cycle) fail("read granted while every line was reserved or stored");
    complete_split(extra.serial, 0);
  end else begin
    complete_split(serials[0], 64);
    out_ready_pct = 100;
  end
  for (int index = 1; index < serials.size(); index++) complete_split(serials[index], 128);
  end_test("buffer_full");
endtask

task automatic test_status();
  read_t read;
  begin_test("status");

  // Unsuccessful completions end the read and pass through
  read = make_read(16'h0066, 10'h001, 64'h6000, 8, 4'hf, 4'hf);
  issue(read);
  complete(read.serial, read.first_byte, 0, CPL_UR);
  read = make_read(16'h0066, 10'h002, 64'h6100, 8, 4'hf, 4'hf);
  issue(read);
  complete(read.serial, read.first_byte, 0, CPL_CA);
  read = make_read(16'h0066, 10'h003, 64'h6200, 64, 4'hf, 4'hf);
  issue(read);
  complete(read.serial, read.first_byte, 64);
  complete(read.serial, read.first_byte + 64, 0, CPL_UR);

  // A poisoned completion is counted and forwarded with EP set
  read = make_read(16'h0066, 10'h004, 64'h6300, 32, 4'hf, 4'hf);
  issue(read);
  complete(read.serial, read.first_byte, 64, CPL_SC, 1'b1);
  complete(read.serial, read.first_byte + 64, 64);

  // The ended tags take nothing more
  complete(read.serial, read.first_byte, 64);
  end_test("status");
endtask

task automatic test_unexpected();
  read_t read;
  read_t ghost;
  begin_test("unexpected");

  // A tag never granted
  ghost = make_read(16'h0077, 10'h100, 64'h7000, 1, 4'hf, 4'h0);
  ghost.bridge_tag = NUM_TAGS - 1;
  reads[ghost.serial] = ghost;
  complete(ghost.serial, ghost.first_byte, 4);

  // A tag outside the table
  read = make_read(16'h0077, 10'h101, 64'h7100, 1, 4'hf, 4'h0);
  issue(read);
  complete(read.serial, read.first_byte, 4, CPL_SC, 1'b0, -1, 1023);

  // More bytes than expected, more lines than reserved, then the real one
  complete(read.serial, read.first_byte, 8);
  complete(read.serial, read.first_byte, 4, CPL_SC, 1'b0, 4);
  read = make_read(16'h0077, 10'h102, 64'h7200, 16, 4'hf, 4'hf);
  issue(read);
  complete(read.serial, read.first_byte, 128, CPL_SC, 1'b0, 64);
  complete(read.serial, read.first_byte, 32);
  complete(read.serial, read.first_byte + 32, 64);
  complete(read.serial, read.first_byte + 32, 32);
  end_test("unexpected");
endtask

// A completion sent around the cycle its read times out: either the completion
// is taken and nothing is synthesized, or the read times out and the completion
// is dropped. A completion matched in the very cycle of the timeout wins.
task automatic test_timeout_race();
  read_t read;
  int serials[$];
  int won;
  int lost;
  int race_hits;
  int race_serials[$];
  int key;
  int period;
  int last_beat;
  begin_test("timeout_race");

  // Aim the sweep at the last beat, where a completion changes its tag
  last_beat = (16 + int'(DW_PER_BEAT) - 1) / int'(DW_PER_BEAT) - 1;
  period = 8;
  prescale_r = 24'(period);
  capture_mode = 1'b1;
  captured.delete();
  won = 0;
  lost = 0;
  race_hits = 0;
  fork
    begin : probe
      forever begin
        @(posedge clk);
        if (u_dut.update_valid && u_dut.u_tags.age_q[u_dut.update_tag] == 4'(AGE_TICKS)) begin
          race_hits++;
          race_serials.push_back(serials[serials.size()-1]);
        end
      end
    end
    begin
      for (
          int delay = int'(AGE_TICKS - 1) * period - 4;
          delay < int'(AGE_TICKS + 1) * period + 4;
          delay++
      ) begin
        read = make_read(16'h0088, 10'(delay), 64'h9000, 16, 4'hf, 4'hf);
        issue(read);
        serials.push_back(read.serial);
        wait_cycles(delay - last_beat);
        complete(read.serial, read.first_byte, 64, CPL_SC, 1'b0, -1, -1, 1'b0);
        wait_cycles(int'(2 * AGE_TICKS + 2) * period + last_beat);
        tag_owner.delete(read.bridge_tag);
      end
      wait_cycles(64);
    end
  join_any
  disable probe;

  foreach (serials[index]) begin
    read = reads[serials[index]];
    key  = key_of(read.req_id, read.orig_tag);
    if (!captured.exists(key) || captured[key].size() != 1) begin
      fail($sformatf("read %0d gave no single outcome", index));
    end else if (cpl_status(captured[key][0]) == CPL_SC) begin
      won++;
    end else if (cpl_status(
            captured[key][0]
        ) == CPL_CA && cpl_byte_count(
            captured[key][0]
        ) == 12'd64) begin
      lost++;
    end else begin
      fail($sformatf("read %0d ended with status %0d", index, cpl_status(captured[key][0])));
    end
  end
  foreach (race_serials[index]) begin
    read = reads[race_serials[index]];
    key  = key_of(read.req_id, read.orig_tag);
    if (captured.exists(
            key
        ) && captured[key].size() != 0 && cpl_status(
            captured[key][0]
        ) != CPL_SC) begin
      fail("timeout beat a completion matched in the same cycle");
    end
  end
  $display("  completion won %0d, timeout won %0d, same-cycle races %0d", won, lost, race_hits);
  if (won == 0 || lost == 0) fail("sweep did not reach both sides of the timeout");
  if (race_hits == 0) fail("no completion met its timeout in the same cycle");
  expect_unexp   = lost;
  expect_timeout = lost;
  capture_mode   = 1'b0;
  forget_tags();
  end_test("timeout_race");
endtask

task automatic test_late_after_timeout();
  read_t read;
  read_t late;
  int old_tag;
  int seen_old;
  longint quarantine_end;
  int period;
  begin_test("late_after_timeout");
  period = 16;
  prescale_r = 24'(period);
  late = make_read(16'h0099, 10'h001, 64'ha000, 32, 4'hf, 4'hf);
  issue(late);
  old_tag = late.bridge_tag;
  expect_synth(late.serial, CPL_CA, 1'b1);
  settle();

  // The late completion meets a quarantined tag
  complete(late.serial, late.first_byte, 128);
  wait_cycles(20);

  // No read gets the tag while it is quarantined
  quarantine_end = cycle + 5 * period;
  for (int index = 0; index < 2 * int'(NUM_TAGS) && cycle < quarantine_end; index++) begin
    read = make_read(16'h0099, 10'(16 + index), 64'hb000 + 64'(index * 64), 16, 4'hf, 4'hf);
    issue(read);
    if (read.bridge_tag == old_tag) fail("timed-out tag reused inside its quarantine");
    complete_split(read.serial, 0);
  end
  settle();

  // After the quarantine it returns behind the other free tags
  wait_cycles(int'(AGE_TICKS + 2) * period);
  forget_tags();
  seen_old = -1;
  for (int index = 0; index < int'(NUM_TAGS); index++) begin
    read = make_read(16'h0099, 10'(512 + index), 64'hc000 + 64'(index * 64), 16, 4'hf, 4'hf);
    issue(read);
    if (read.bridge_tag == old_tag) seen_old = index;
    complete_split(read.serial, 0);
  end
  if (seen_old != int'(NUM_TAGS) - 1)
    fail($sformatf("quarantined tag came back at grant %0d", seen_old));
  end_test("late_after_timeout");
endtask

task automatic test_leak_then_burst();
  read_t read;
  int serials[$];
  int chunks_each;
  int period;
  begin_test("leak_then_burst");
  period = 16;
  out_ready_pct = 80;

  // Failed, unaligned and refused reads
  for (int index = 0; index < 300; index++) begin
    read = make_read(16'h00aa, 10'(index), 64'hd000 + 64'(index * 128), 8, 4'hf, 4'hf);
    issue(read);
    complete(read.serial, read.first_byte, 0, (index % 2 != 0) ? CPL_UR : CPL_CA);
  end
  for (int index = 0; index < 600; index++) begin
    read = make_read(16'h00ab, 10'(index), 64'he03c + 64'(index * 128), 2, 4'hf, 4'hf);
    issue(read);
    complete(read.serial, read.first_byte, read.bytes);
  end
  for (int index = 0; index < 40; index++) begin
    issue_refused(make_read(16'h00ac, 10'(index), 64'hf000, 4, 4'hf, 4'hf));
  end
  settle();

  // Reads that time out with a stored partial
  prescale_r = 24'(period);
  for (int index = 0; index < 8 && index < int'(NUM_TAGS); index++) begin
    read = make_read(16'h00ad, 10'(index), 64'h1_0000 + 64'(index * 512), 128, 4'hf, 4'hf);
    issue(read);
    complete(read.serial, read.first_byte, 64);
    expect_synth(read.serial, CPL_CA, 1'b1);
  end
  settle();
  wait_cycles(int'(AGE_TICKS + 2) * period + 2 * int'(NUM_TAGS));
  forget_tags();
  prescale_r = 24'd1024;
  wait_cycles(4);

  // Every tag and every line must be free again
  chunks_each = CBUF_CHUNKS / NUM_TAGS;
  for (int index = 0; index < int'(NUM_TAGS); index++) begin
    read = make_read(16'h00ae, 10'(index), 64'h2_0000 + 64'(index * 4096), chunks_each * 16, 4'hf,
                     4'hf);
    issue(read, 50);
    serials.push_back(read.serial);
  end
  foreach (serials[index]) complete_split(serials[index], 64);
  end_test("leak_then_burst");
endtask

task automatic test_link_down();
  read_t read;
  int serials[$];
  int late[$];
  int period;
  int count;
  begin_test("link_down");
  period = 32;
  prescale_r = 24'(period);
  count = (NUM_TAGS < 8) ? NUM_TAGS : 6;
  for (int index = 0; index < count; index++) begin
    read = make_read(16'h00bb, 10'(index), 64'h3_0000 + 64'(index * 4096), 64, 4'hf, 4'hf);
    issue(read);
    serials.push_back(read.serial);
  end

  // Partial completions sit in the buffer behind a stalled output
  out_ready_pct = 0;
  complete_split(serials[0], 64);
  complete(serials[1], reads[serials[1]].first_byte, 64);
  complete(serials[2], reads[serials[2]].first_byte, 64);
  complete(serials[2], reads[serials[2]].first_byte + 64, 64);
  wait_cycles(40);

  // The link drops and every outstanding read is owed an Unsupported Request
  link_contain_r = 1'b1;
  foreach (serials[index]) begin
    if (reads[serials[index]].active) begin
      expect_synth(serials[index], CPL_UR, 1'b0);
      late.push_back(serials[index]);
    end
  end
  wait_cycles(20);

  // New reads still get tags, never an owed one, and are flushed at once
  for (int index = 0; index < 2; index++) begin
    read = make_read(16'h00bb, 10'(32 + index), 64'h4_0000, 16, 4'hf, 4'hf);
    issue(read, 200);
    if (reads.exists(read.serial)) begin
      expect_synth(read.serial, CPL_UR, 1'b0);
      late.push_back(read.serial);
    end
  end
  issue_refused(make_read(16'h00bb, 10'h3f0, 64'h4_1000, 4, 4'hf, 4'hf));

  // Owed tags stay out of the free list however long the output stalls
  wait_cycles(int'(2 * AGE_TICKS + 4) * period);
  for (int index = 0; index < 4; index++) begin
    read = make_read(16'h00bb, 10'(40 + index), 64'h4_2000, 16, 4'hf, 4'hf);
    issue(read, 100, 1'b0);
    if (reads.exists(read.serial)) begin
      expect_synth(read.serial, CPL_UR, 1'b0);
      late.push_back(read.serial);
    end else if (tag_owner.size() < NUM_TAGS) begin
      fail("free tag not granted during the flush");
    end
  end
  if (!cpl_held) fail("cpl_held low with completions owed");
  out_ready_pct = 60;
  settle();
  link_contain_r = 1'b0;

  // Completions that come back later are dropped
  foreach (late[index]) complete(late[index], reads[late[index]].first_byte, 64);
  settle();
  wait_cycles(int'(AGE_TICKS + 2) * period + 2 * int'(NUM_TAGS));
  forget_tags();
  for (int index = 0; index < int'(NUM_TAGS); index++) begin
    read = make_read(16'h00bc, 10'(index), 64'h5_0000 + 64'(index * 64), 16, 4'hf, 4'hf);
    issue(read, 200);
    complete_split(read.serial, 0);
  end
  end_test("link_down");
endtask

// Hold a non-posted slot per refusal until its completion leaves, with the output stalled before
// and through a link down, and return every held slot when the requester leaves
task automatic test_refuse_slots();
  int done_count;
  int first_done;
  int offered;
  int sent_before;
  begin_test("refuse_slots");
  out_ready_pct = 0;
  done_count = 0;
  sent_before = completions_out;
  fork
    forever begin
      @(posedge clk);
      if (alloc.refuse_done) done_count++;
    end
  join_none

  // Refusals outside containment take every slot while nothing leaves
  for (int index = 0; index < int'(NP_DEPTH); index++) begin
    issue_refused(make_read(16'h00ad, 10'(index), 64'he_0000, 4, 4'hf, 4'hf), 1);
    if (!refuse_taken) fail($sformatf("refusal %0d not taken in the cycle it was offered", index));
  end
  wait_cycles(20);
  first_done = done_count;
  $display("  %0d of %0d refusals passed on with the output stalled", first_done, NP_DEPTH);
  if (first_done >= int'(NP_DEPTH)) fail("every refusal left with the output stalled");

  // A link down refuses into the slots that are left, each in the cycle it is offered
  link_contain_r = 1'b1;
  offered = int'(NP_DEPTH) - held_slots;
  for (int index = 0; index < offered; index++) begin
    issue_refused(make_read(16'h00ae, 10'(index), 64'he_0000, 4, 4'hf, 4'hf), 1);
    if (!refuse_taken) fail($sformatf("refusal %0d under containment not taken at once", index));
  end
  wait_cycles(20);
  if (held_slots != int'(NP_DEPTH) || done_count != first_done)
    fail($sformatf("%0d slots held and %0d returned with the output stalled", held_slots,
                   done_count - first_done));

  // Each completion that leaves frees a slot for the next refusal
  out_ready_pct = 100;
  for (int index = 0; index < int'(NP_DEPTH); index++) begin
    issue_refused(make_read(16'h00af, 10'(index), 64'he_0000, 4, 4'hf, 4'hf), 200);
    if (!refuse_taken) fail($sformatf("refusal %0d never found a free slot", index));
  end
  settle();
  offered += 2 * int'(NP_DEPTH);
  if (completions_out - sent_before != offered)
    fail($sformatf("%0d UR completions out, not %0d", completions_out - sent_before, offered));
  if (done_count != offered || held_slots != 0)
    fail($sformatf("%0d slots returned and %0d held after %0d refusals left", done_count,
                   held_slots, offered));

  // The requester leaves with refusals held, which are dropped without a report
  out_ready_pct = 0;
  for (int index = 0; index < int'(NP_DEPTH); index++) begin
    issue_refused(make_read(16'h00b0, 10'(index), 64'he_0000, 4, 4'hf, 4'hf), 1);
  end
  wait_cycles(10);
  done_count = 0;
  requester_down_r = 1'b1;
  expected.delete();
  wait_cycles(10);
  requester_down_r = 1'b0;
  link_contain_r = 1'b0;
  out_ready_pct = 100;
  wait_cycles(40);
  if (done_count != 0) fail("a dropped refusal was reported sent");
  if (held_slots != 0 || u_dut.u_drain.refuse_count_q != '0)
    fail("refusals still held after the requester left");
  disable fork;
  end_test("refuse_slots");
endtask

// Refuse a whole non-posted queue of reads during a link-down flush while the output toward the
// requester is stalled, then time the delivery of every owed completion
task automatic test_refuse_during_flush();
  read_t read;
  int serials[$];
  int count;
  int bound;
  int waited;
  longint start;
  begin_test("refuse_during_flush");
  prescale_r = 24'd4096;
  count = (NUM_TAGS < 40) ? NUM_TAGS : 40;
  for (int index = 0; index < count; index++) begin
    read = make_read(16'h00ab, 10'(index), 64'hb_0000 + 64'(index * 512), 128, 4'hf, 4'hf);
    issue(read);
    serials.push_back(read.serial);
  end

  // Store a few completions behind the stalled output
  out_ready_pct = 0;
  for (int index = 0; index < 4; index++) begin
    complete(serials[index], reads[serials[index]].first_byte, 64);
  end
  wait_cycles(40);

  // Flush every tag with the output still stalled
  link_contain_r = 1'b1;
  foreach (serials[index]) expect_synth(serials[index], CPL_UR, 1'b0);
  wait_cycles(4);

  // Every queued read is refused without waiting for the output
  start = cycle;
  for (int index = 0; index < int'(NP_DEPTH); index++) begin
    read = make_read(16'h00ac, 10'(index), 64'hc_0000, 4, 4'hf, 4'hf);
    issue_refused(read, 4);
    if (!refuse_taken) fail($sformatf("refusal %0d not taken with the output stalled", index));
  end
  $display("  %0d refusals taken in %0d cycles with the output stalled", NP_DEPTH, cycle - start);

  // Deliver every owed completion within the delivery bound of ready cycles
  bound = int'(CBUF_CHUNKS + NUM_TAGS + NP_DEPTH) + 32;
  out_ready_pct = 100;
  waited = 0;
  while (pending_expected() != 0 && waited < 10 * bound) begin
    wait_cycles(1);
    waited++;
  end
  $display("  %0d owed completions delivered in %0d cycles (bound %0d)", count + 4 + NP_DEPTH,
           waited, bound);
  if (waited > bound) fail("owed completions delivered past the bound");
  settle();
  link_contain_r = 1'b0;
  end_test("refuse_during_flush");
endtask

task automatic test_requester_down();
  read_t read;
  int old[$];
  int fresh[$];
  int period;
  begin_test("requester_down");
  period = 64;
  prescale_r = 24'(period);
  out_ready_pct = 0;
  for (int index = 0; index < 4; index++) begin
    read = make_read(16'h00cc, 10'(index), 64'h6_0000 + 64'(index * 4096), 64, 4'hf, 4'hf);
    issue(read);
    old.push_back(read.serial);
  end
  complete_split(old[0], 64);
  complete(old[1], reads[old[1]].first_byte, 64);
  wait_cycles(40);

  // The requester goes away: nothing stored or owed for it may come out
  requester_down_r = 1'b1;
  expected.delete();
  foreach (old[index]) begin
    read = reads[old[index]];
    read.orphan = 1'b1;
    reads[old[index]] = read;
  end
  wait_cycles(10);
  issue_refused(make_read(16'h00cc, 10'h3f0, 64'h4_1000, 4, 4'hf, 4'hf));
  wait_cycles(10);
  requester_down_r = 1'b0;
  wait_cycles(5);
  out_ready_pct = 100;

  // Back in L0 it reuses the same original tags
  for (int index = 0; index < 4; index++) begin
    read = make_read(16'h00cc, 10'(index), 64'h7_0000 + 64'(index * 4096), 64, 4'hf, 4'hf);
    issue(read);
    fresh.push_back(read.serial);
  end

  // Late completions of the old reads end their tags without reaching the requester
  complete(old[1], reads[old[1]].first_byte + 64, 192);
  complete_split(old[2], 64);
  expect_synth(old[3], CPL_CA, 1'b1);
  foreach (fresh[index]) complete_split(fresh[index], 128);
  settle();
  wait_cycles(int'(AGE_TICKS + 3) * period);
  end_test("requester_down");
endtask

// Cancel reads that were granted but never left: a tag in use ends once with a UR completion, a
// cancel after its timeout or a second cancel changes nothing, and an orphaned tag ends silently
task automatic test_cancel_held();
  read_t read;
  int serials[$];
  int tags[$];
  int period;
  int early_stops;
  begin_test("cancel_held");
  period = 64;
  prescale_r = 24'(period);
  early_stops = 0;
  for (int index = 0; index < 3; index++) begin
    read = make_read(16'h00c1, 10'(index), 64'hc_0000 + 64'(index * 4096), 64, 4'hf, 4'hf);
    issue(read);
    serials.push_back(read.serial);
    tags.push_back(read.bridge_tag);
  end
  wait_cycles(2);
  foreach (tags[index]) begin
    if (!alloc.tag_live[tags[index]]) fail($sformatf("tag %0d in use but not live", tags[index]));
  end
  if (!tags_busy) fail("tags_busy low with reads outstanding");

  // Count every timeout that was not announced in the cycle before
  fork
    forever begin
      @(posedge clk);
      foreach (tags[index]) begin
        if (u_dut.u_tags.age_q[tags[index]] == 4'(AGE_TICKS) && alloc.tag_live[tags[index]])
          early_stops++;
      end
    end
  join_none

  // A cancelled tag sends its UR completion once
  expect_synth(serials[0], CPL_UR, 1'b0);
  cancel_tag_r = TAG_IDX_W'(tags[0]);
  cancel_r = 1'b1;
  wait_cycles(1);
  cancel_r = 1'b0;
  if (alloc.tag_live[tags[0]]) fail("cancelled tag still live");
  wait_cycles(5);
  cancel_r = 1'b1;
  wait_cycles(1);
  cancel_r = 1'b0;
  settle();

  // A read that times out is not cancelled again
  expect_synth(serials[1], CPL_CA, 1'b1);
  expect_synth(serials[2], CPL_CA, 1'b1);
  wait_cycles(int'(AGE_TICKS + 1) * period);
  if (alloc.tag_live[tags[1]] || alloc.tag_live[tags[2]]) fail("timed-out tag still live");
  cancel_tag_r = TAG_IDX_W'(tags[1]);
  cancel_r = 1'b1;
  wait_cycles(1);
  cancel_r = 1'b0;
  settle();

  // An orphaned tag ends without a completion or a timeout report
  read = make_read(16'h00c1, 10'h3, 64'hc_4000, 64, 4'hf, 4'hf);
  issue(read);
  serials.push_back(read.serial);
  tags.push_back(read.bridge_tag);
  requester_down_r = 1'b1;
  read = reads[serials[3]];
  read.orphan = 1'b1;
  reads[serials[3]] = read;
  wait_cycles(4);
  expect_synth(serials[3], CPL_UR, 1'b0);
  cancel_tag_r = TAG_IDX_W'(tags[3]);
  cancel_r = 1'b1;
  wait_cycles(1);
  cancel_r = 1'b0;
  wait_cycles(10);
  requester_down_r = 1'b0;
  settle();
  disable fork;
  if (early_stops != 0) fail($sformatf("%0d cycles with a timing-out tag still live", early_stops));

  // Every tag comes back exactly once after its quarantine
  wait_cycles(int'(AGE_TICKS + 3) * period);
  forget_tags();
  serials.delete();
  for (int index = 0; index < int'(NUM_TAGS); index++) begin
    read = make_read(16'h00c2, 10'(index), 64'hd_0000 + 64'(index * 64), 16, 4'hf, 4'hf);
    issue(read, 200);
    serials.push_back(read.serial);
  end
  foreach (serials[index]) complete_split(serials[index], 0);
  end_test("cancel_held");
endtask

// A read taken at the port restarts its tag age. Reads leave one tick after the grant, in the
// cycle that steps the age from 7 to the limit, and in the cycle the age reaches the limit. Each
// times out 7 to 8 ticks after it left, a read that never leaves times out 7 to 8 ticks after its
// grant, and a completion past the first window of a read that left late is still taken.
task automatic test_age_restart();
  read_t read;
  int period;
  int tag;
  int reports;
  int waited;
  longint granted;
  longint start;
  longint elapsed;
  string start_name;
  begin_test("age_restart");
  period = 16;
  prescale_r = 24'(period);
  for (int round = 0; round < 5; round++) begin
    read = make_read(16'h00d1, 10'(round), 64'he_0000 + 64'(round * 4096), 16, 4'hf, 4'hf);
    issue(read);
    tag = read.bridge_tag;
    granted = cycle;
    start = granted;

    // Wait for the departure point of this round
    waited = 0;
    case (round)
      0: wait_cycles(period);
      1: begin
        while ((u_dut.u_tags.age_q[tag] != 4'(AGE_TICKS - 1) || !u_dut.tick) && waited < 20000)
        begin
          wait_cycles(1);
          waited++;
        end
      end
      2, 4: begin
        while (u_dut.u_tags.age_q[tag] != 4'(AGE_TICKS) && waited < 20000) begin
          wait_cycles(1);
          waited++;
        end
      end
      default: ;
    endcase

    // Take the read at the port
    if (round != 3) begin
      sent_tag_r = TAG_IDX_W'(tag);
      sent_r = 1'b1;
      wait_cycles(1);
      sent_r = 1'b0;
      start  = cycle;
      if (u_dut.u_tags.age_q[tag] != '0) fail($sformatf("round %0d: age not restarted", round));
      if (!alloc.tag_live[tag]) fail($sformatf("round %0d: tag not live after it left", round));
      $display("  round %0d: read left %0d cycles after its grant", round, start - granted);
    end

    // Answer the last read after its first window, or wait for the timeout
    reports = seen_timeout;
    if (round == 4) begin
      wait_cycles(5 * period);
      complete_split(read.serial, 0);
      settle();
      if (seen_timeout != reports) fail("read that left late timed out before its completion");
    end else begin
      expect_synth(read.serial, CPL_CA, 1'b1);
      waited = 0;
      while (seen_timeout == reports && waited < 20 * period) begin
        wait_cycles(1);
        waited++;
      end
      elapsed = cycle - start;
      start_name = (round == 3) ? "grant" : "departure";
      $display("  round %0d: timeout reported %0d cycles after the %s", round, elapsed, start_name);
      if (elapsed < longint'((AGE_TICKS - 1) * period) ||
          elapsed > longint'(AGE_TICKS * period + 6)) begin
        fail($sformatf("round %0d: timeout %0d cycles after the age started", round, elapsed));
      end
      settle();
    end
  end
  end_test("age_restart");
endtask

task automatic test_reset_owed();
  read_t read;
  read_t saved[$];
  begin_test("reset_owed");
  for (int index = 0; index < 4 && index < int'(NUM_TAGS); index++) begin
    read = make_read(16'h00dd, 10'(index), 64'h8_0000 + 64'(index * 4096), 128, 4'hf, 4'hf);
    issue(read);
    saved.push_back(read);
  end
  complete(saved[0].serial, saved[0].first_byte, 64);
  wait_cycles(3);

  // Reset with completions owed, and a read offered in the first cycle after it
  alloc_hdr_r = read_header(saved[0]);
  reset_dut(1'b0);

  // Late completions meet quarantined tags
  foreach (saved[index]) begin
    read = saved[index];
    read.active = 1'b0;
    reads[read.serial] = read;
    complete(read.serial, read.first_byte, 64);
  end
  wait_cycles(20);
  if (!quarantine) fail("quarantine ended too early");
  wait_quarantine_end();
  foreach (saved[index]) complete(saved[index].serial, saved[index].first_byte + 64, 64);
  settle();
  for (int index = 0; index < 4; index++) begin
    read = make_read(16'h00dd, 10'(16 + index), 64'h9_0000 + 64'(index * 4096), 128, 4'hf, 4'hf);
    issue(read);
    complete_split(read.serial, 64);
  end
  end_test("reset_owed");
endtask

task automatic test_random_backpressure();
  read_t read;
  int open[$];
  int position[int];
  int boundary[int];
  begin_test("random_backpressure");
  out_ready_pct = 55;
  for (int index = 0; index < 400; index++) begin
    int len;
    if ($urandom_range(9) == 0) begin
      issue_refused(make_read(16'h00ee, 10'(index), 64'ha_0000, 1, 4'hf, 4'h0));
      continue;
    end
    len = ($urandom_range(3) == 0) ? $urandom_range(128, 1) : $urandom_range(8, 1);
    read = make_read(
        16'h00ee,
        10'(index),
        64'ha_0000 + 64'($urandom_range(
            63
        ) * 4) + 64'(index * 4096 % 65536),
        len,
        random_first_be(
            len
        ),
        random_last_be(
            len)
    );
    issue(read);
    open.push_back(read.serial);
    position[read.serial] = read.first_byte;
    boundary[read.serial] = ($urandom_range(2) == 0) ? 0 : (($urandom_range(1) != 0) ? 64 : 128);

    // Answer a random open read piece by piece
    while (open.size() > 6 || (open.size() != 0 && $urandom_range(
        2
    ) == 0)) begin
      int pick;
      int serial;
      int stop;
      int next;
      pick = $urandom_range(open.size() - 1);
      serial = open[pick];
      stop = reads[serial].first_byte + reads[serial].bytes;
      next = (boundary[serial] == 0) ? stop : ((position[serial] / boundary[serial]) + 1) * boundary[serial];
      if (next > stop) next = stop;
      complete(serial, position[serial], next - position[serial]);
      position[serial] = next;
      if (next == stop) open.delete(pick);
    end
  end
  foreach (open[index]) begin
    int serial;
    serial = open[index];
    complete(serial, position[serial],
             reads[serial].first_byte + reads[serial].bytes - position[serial]);
  end
  end_test("random_backpressure");
endtask

// 512-byte reads against a completer 1.5 us away at link rate
task automatic test_throughput();
  pending_t pending[$];
  longint start_cycle;
  longint start_bytes;
  int window;
  real ratio;
  bit stop;
  bit issuer_done;
  int issued;
  begin_test("throughput");
  prescale_r = 24'd4096;
  rate_limit = 1'b1;
  link_credit = 0.0;
  stop = 1'b0;
  issuer_done = 1'b0;
  issued = 0;
  window = 20000;
  fork
    begin
      while (!stop) begin
        read_t read;
        int slot;
        slot = (issued % 256) * 512;
        read = make_read(16'h00f0, 10'(issued), 64'h10_0000 + longint'(slot), 128, 4'hf, 4'hf);
        issue(read, 1000000);
        pending.push_back('{due: cycle + longint'(LINK_LATENCY), serial: read.serial});
        issued++;
      end
      issuer_done = 1'b1;
    end
    begin
      while (!issuer_done) begin
        @(posedge clk);
        while (pending.size() != 0 && pending[0].due <= cycle) begin
          complete_split(pending[0].serial, 256);
          void'(pending.pop_front());
        end
      end
    end
    begin
      wait_cycles(3000);
      start_cycle = cycle;
      start_bytes = payload_out;
      wait_cycles(window);
      ratio = real'(payload_out - start_bytes) / (LINK_BYTES_PER_CYCLE * real'(cycle - start_cycle));
      $display("  completion payload %0.1f%% of link rate, %0d reads issued", 100.0 * ratio,
               issued);
      if (ratio < 0.90) fail("read throughput under 90% of the link completion rate");
      stop = 1'b1;
    end
  join
  foreach (pending[index]) complete_split(pending[index].serial, 256);
  rate_limit = 1'b0;
  end_test("throughput");
endtask

// Random reads, completions, link drops, requester departures and resets, checked
// by the bound assertions while running and by a full-buffer burst at the end
task automatic test_chaos();
  read_t read;
  int recent[$];
  int period;
  int chunks_each;
  int serials[$];
  int granted_count;
  int reset_count;
  longint output_count;
  begin_test("chaos");
  granted_count = 0;
  reset_count = 0;
  output_count = completions_out;
  period = 8;
  prescale_r = 24'(period);
  capture_mode = 1'b1;
  for (int step_index = 0; step_index < 3000; step_index++) begin
    int choice;
    choice = $urandom_range(99);
    if (choice < 35) begin
      int len;
      len = $urandom_range(128, 1);
      read = make_read(
          16'h0abc,
          10'(step_index),
          64'hc_0000 + 64'($urandom_range(
              63
          ) * 4),
          len,
          random_first_be(
              len
          ),
          random_last_be(
              len)
      );
      issue(read, 4, 1'b0);
      if (reads.exists(read.serial)) begin
        granted_count++;
        tag_owner.delete(read.bridge_tag);
        recent.push_back(read.serial);
        if (recent.size() > 24) void'(recent.pop_front());
      end
    end else if (choice < 80 && recent.size() != 0) begin
      int serial;
      int first;
      int count;
      serial = recent[$urandom_range(recent.size()-1)];
      read   = reads[serial];
      first  = read.first_byte + 4 * $urandom_range(read.bytes / 4);
      count  = $urandom_range(read.first_byte + read.bytes - first + 8, 1);
      complete(serial, first, count, ($urandom_range(19) == 0) ? CPL_UR : CPL_SC, 1'b0, -1, -1,
               1'b0);
    end else if (choice < 85) begin
      issue_refused(make_read(16'h0abd, 10'(step_index), 64'hd_0000, 2, 4'hf, 4'hf));
      expected.delete();
    end else if (choice < 90) begin
      out_ready_pct = $urandom_range(100);
    end else if (choice < 93) begin
      link_contain_r = !link_contain_r;
    end else if (choice < 96) begin
      requester_down_r = !requester_down_r;
    end else if (choice < 97) begin
      link_contain_r   = 1'b0;
      requester_down_r = 1'b0;
      reset_dut();
      reset_count++;
      prescale_r = 24'(period);
      recent.delete();
    end else begin
      wait_cycles($urandom_range(40));
    end
    wait_cycles(1);
  end

  $display("  %0d reads granted, %0d completions out, %0d dropped, %0d timed out, %0d resets",
           granted_count, completions_out - output_count, seen_unexp, seen_timeout, reset_count);

  // Let every read end, time out and leave quarantine
  link_contain_r = 1'b0;
  requester_down_r = 1'b0;
  out_ready_pct = 100;
  wait_cycles(int'(3 * AGE_TICKS + 4) * period + 4 * int'(NUM_TAGS) + 2000);
  if (cpl_held || tags_busy) fail("tracker still busy after every read ended");
  capture_mode = 1'b0;
  reads.delete();
  tag_owner.delete();
  expected.delete();
  prescale_r = 24'd1024;
  wait_cycles(4);

  // Every tag and every line must be free again
  chunks_each = CBUF_CHUNKS / NUM_TAGS;
  for (int index = 0; index < int'(NUM_TAGS); index++) begin
    read = make_read(16'h0abe, 10'(index), 64'h2_0000 + 64'(index * 4096), chunks_each * 16, 4'hf,
                     4'hf);
    issue(read, 50);
    serials.push_back(read.serial);
  end
  foreach (serials[index]) complete_split(serials[index], 64);
  expect_unexp   = seen_unexp;
  expect_timeout = seen_timeout;
  end_test("chaos");
endtask

task automatic run_tests();
  string only;
  if (!$value$plusargs("test=%s", only)) only = "";
  if (only == "" || only == "small_reads") test_small_reads();
  if (only == "" || only == "large_reads") test_large_reads();
  if (only == "" || only == "interleaved") test_interleaved();
  if (only == "" || only == "all_tags_busy") test_all_tags_busy();
  if (only == "" || only == "buffer_full") test_buffer_full();
  if (only == "" || only == "status") test_status();
  if (only == "" || only == "unexpected") test_unexpected();
  if (only == "" || only == "timeout_race") test_timeout_race();
  if (only == "" || only == "late_after_timeout") test_late_after_timeout();
  if (only == "" || only == "leak_then_burst") test_leak_then_burst();
  if (only == "" || only == "link_down") test_link_down();
  if (only == "" || only == "refuse_during_flush") test_refuse_during_flush();
  if (only == "" || only == "refuse_slots") test_refuse_slots();
  if (only == "" || only == "requester_down") test_requester_down();
  if (only == "" || only == "cancel_held") test_cancel_held();
  if (only == "" || only == "age_restart") test_age_restart();
  if (only == "" || only == "reset_owed") test_reset_owed();
  if (only == "" || only == "random_backpressure") test_random_backpressure();
  if (only == "" || only == "chaos") test_chaos();
  if ((only == "" && RUN_THROUGHPUT != 0) || only == "throughput") test_throughput();
endtask

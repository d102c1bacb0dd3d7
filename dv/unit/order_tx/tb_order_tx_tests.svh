// Scenarios of the order builder's unit testbench

logic [EPOCH_W-1:0] epoch_now;

task automatic check_sent_done(input int unsigned from_done, input int unsigned sent);
  int unsigned count;
  count = 0;
  for (int i = from_done; i < dones.size(); i++) if (!dones[i].aborted) count++;
  if (count != sent) fail($sformatf("%0d orders completed, %0d expected", count, sent));
endtask

// An order on an idle port shows its start word LAT_ORDER_TX cycles after its push
task automatic test_idle_latency();
  int unsigned push_cycle;
  int unsigned start_cycle;
  int unsigned done_before;
  tbt_order_entry_t entry;
  for (int i = 0; i < 12; i++) begin
    int unsigned starts_before;
    wait_idle();
    starts_before = starts.size();
    done_before = dones.size();
    entry = make_entry(i % (num_bodies - 1), i % SESSIONS, random_qty(), $urandom(), epoch_now,
                       1'b0, i);
    void'(add_expect(entry, "sent"));
    push_one(entry, push_cycle);
    if (!(ord_all_queue[0].valid && ord_all_queue[0].instrument == entry.instrument)) begin
      fail("pushed entry not in the queue one cycle after its push");
    end
    if (ord_risk_free != ($bits(ord_risk_free))'(ORDER_QUEUE_DEPTH - 1)) begin
      fail("free slots not updated after a push");
    end
    wait_start(starts_before, start_cycle);
    if (start_cycle != push_cycle + LAT_ORDER_TX) begin
      fail($sformatf("start word %0d cycles after the push", start_cycle - push_cycle));
    end
    while (dones.size() == done_before) @(negedge clk);
    if (done_cycles[done_before] != ends[ends.size()-1]) begin
      fail("completion not in the cycle of the last FCS byte");
    end
    if (dones[done_before].aborted || dones[done_before].instrument != entry.instrument
        || dones[done_before].qty != entry.qty || dones[done_before].pair != entry.pair) begin
      fail("wrong completion record");
    end
    verdict(epoch_now, 1'b1);
    epoch_now++;
  end
  wait_idle();
  foreach (samples[i]) begin
    if (samples[i] != STAMP_W'(LAT_TICK_TO_TRADE)) fail($sformatf("sample %0d cycles", samples[i]));
  end
  if (samples.size() != 12) fail("missing tick-to-trade samples");
  if (count_events(EVT_ORDER_SENT) != 12) fail("missing order sent events");
endtask

// Full queue, then frames 18 words apart
task automatic test_back_to_back();
  tbt_order_entry_t entries[$];
  int unsigned push_cycle;
  int unsigned first_push;
  int unsigned starts_before;
  starts_before = starts.size();
  for (int round = 0; round < 2; round++) begin
    entries.delete();
    for (int lane = 0; lane < 2 * NUM_LANES; lane++) begin
      tbt_order_entry_t entry;
      entry = make_entry(
          $urandom_range(
              0, num_bodies - 2
          ),
          $urandom_range(
              0, SESSIONS - 1
          ),
          random_qty(),
          $urandom(),
          epoch_now,
          1'b0,
          lane
      );
      entries.push_back(entry);
      void'(add_expect(entry, "sent"));
    end
    push_orders(entries, push_cycle);
    if (round == 0) first_push = push_cycle;
  end
  if (ord_risk_free != 0) fail("queue not full after 16 pushes");
  verdict(epoch_now, 1'b1);
  epoch_now++;
  wait_idle();
  if (starts.size() - starts_before != 16) fail("not every order started");
  if (starts[starts_before] != first_push + LAT_ORDER_TX) fail("first order late");
  for (int i = starts_before + 1; i < starts.size(); i++) begin
    if (starts[i] - starts[i-1] != 18)
      fail($sformatf("orders %0d cycles apart", starts[i] - starts[i-1]));
  end
endtask

// Random pushes, verdicts, host frames and event backpressure
task automatic test_random_orders();
  int unsigned push_cycle;
  evt_backpressure = 1'b1;
  fork
    begin
      for (int i = 0; i < 10; i++) begin
        repeat ($urandom_range(20, 200)) @(negedge clk);
        send_host_frame(i, 1'b1);
        expect_host(i, "sent");
      end
    end
    begin
      for (int step = 0; step < 1500; step++) begin
        int unsigned count;
        tbt_order_entry_t entries[$];
        count = $urandom_range(0, 5) == 0 ? $urandom_range(1, 2 * NUM_LANES) : 0;
        if (count > ord_risk_free) count = ord_risk_free;
        entries.delete();
        for (int i = 0; i < count; i++) begin
          tbt_order_entry_t entry;
          entry = make_entry(
              $urandom_range(
                  0, num_bodies - 2
              ),
              $urandom_range(
                  0, SESSIONS - 1
              ),
              random_qty(),
              $urandom(),
              epoch_now,
              $urandom_range(
                  0, 3
              ) == 0,
              $urandom_range(
                  0, 255)
          );
          entries.push_back(entry);
          void'(add_expect(entry, "sent"));
        end
        if (count > 0) push_orders(entries, push_cycle);
        else @(negedge clk);
        if ($urandom_range(0, 7) == 0) begin
          verdict(epoch_now, 1'b1);
          epoch_now++;
        end
      end
      verdict(epoch_now, 1'b1);
      epoch_now++;
    end
  join
  wait_idle(20000);
  evt_backpressure = 1'b0;
  check_sent_done(0, expected.size());
  $display("random orders: %0d orders, seed tag %s", expected.size(), out_base);
endtask

// Host frames of every tail length, with orders in between
task automatic test_host_interleave();
  logic [31:0] value;
  int unsigned push_cycle;
  evt_backpressure = 1'b1;
  fork
    begin
      foreach (host_first[i]) begin
        logic [63:0] head;
        head = host_beats[host_first[i]];
        send_host_frame(i, 1'b1);
        expect_host(i, head[15:0] > 16'd4096 ? "dropped" : "sent");
      end
    end
    begin
      for (int i = 0; i < 30; i++) begin
        tbt_order_entry_t entry;
        repeat ($urandom_range(5, 80)) @(negedge clk);
        entry = make_entry(
            $urandom_range(
                0, num_bodies - 2
            ),
            $urandom_range(
                0, SESSIONS - 1
            ),
            random_qty(),
            $urandom(),
            epoch_now,
            1'b0,
            i
        );
        void'(add_expect(entry, "sent"));
        push_one(entry, push_cycle);
        verdict(epoch_now, 1'b1);
        epoch_now++;
      end
    end
  join
  wait_idle(20000);
  evt_backpressure = 1'b0;
  repeat (20) @(negedge clk);
  host_read(REG_HOST_FRAMES_DROPPED, value);
  if (value != 1) fail($sformatf("%0d host frames dropped", value));
  if (count_events(EVT_HOST_FRAME_DROP) != 1) fail("missing host frame drop event");
endtask

// Host frames back to back, so the store is written while it is read
task automatic test_host_stream();
  int unsigned ready_low;
  int unsigned beats;
  logic sending;
  ready_low = 0;
  beats = 0;
  sending = 1'b1;
  fork
    begin
      for (int round = 0; round < 3; round++) begin
        for (int i = 0; i < 12; i++) begin
          send_host_frame(i, 1'b0);
          expect_host(i, "sent");
        end
      end
      sending = 1'b0;
    end
    begin
      while (sending) begin
        @(negedge clk);
        if (s_axis_host_tvalid) begin
          beats++;
          if (!s_axis_host_tready) ready_low++;
        end
      end
    end
  join
  wait_idle(20000);
  $display("host stream: ready low in %0d of %0d offered beats", ready_low, beats);
endtask

// Bad verdicts before, during and after the frame
task automatic test_abort_on_wire();
  int offsets[$] = '{-3, -2, -1, 0, 1, 3, 8, 14, 15, 16, 17, 18, 20};
  logic [31:0] snd_before;
  logic [31:0] snd_after;
  foreach (offsets[i]) begin
    tbt_order_entry_t entry;
    tbt_order_entry_t queued;
    int unsigned push_cycle;
    int unsigned done_before;
    int unsigned halts_before;
    int unsigned session;
    int unsigned records;
    string first_outcome;
    string queued_outcome;
    wait_idle();
    session = i % SESSIONS;
    host_read(REG_SESSION + 16'(32 * session), snd_before);
    done_before = dones.size();
    halts_before = halts.size();
    entry = make_entry(i % (num_bodies - 1), session, random_qty(), $urandom(), epoch_now, 1'b0,
                       100 + i);
    queued = make_entry((i + 1) % (num_bodies - 1), session, random_qty(), $urandom(), epoch_now,
                        1'b0, 150 + i);
    // The first starts in push + 1 and shows its start word S two cycles later; the second
    // starts 18 cycles after the first, and the first's last FCS byte is in S + 16. A verdict
    // in the cycle of a start drops the entry, and one in the cycle after cancels it.
    first_outcome = offsets[i] <= -2 ? "dropped" : offsets[i] <= -1 ? "cancelled"
        : offsets[i] <= 15 ? "aborted" : "sent";
    queued_outcome = offsets[i] <= 16 ? "dropped" : offsets[i] <= 17 ? "cancelled" : "aborted";
    void'(add_expect(entry, first_outcome));
    void'(add_expect(queued, queued_outcome));
    @(negedge clk);
    risk_ord_push[0] = entry;
    risk_ord_push[1] = queued;
    push_cycle = cycle;
    @(negedge clk);
    risk_ord_push = '0;
    while (cycle < push_cycle + LAT_ORDER_TX + offsets[i]) @(negedge clk);
    arb_all_verdict = verdict_of(epoch_now, 1'b0);
    @(negedge clk);
    arb_all_verdict = '0;
    epoch_now++;
    wait_idle();
    repeat (10) @(negedge clk);
    host_read(REG_SESSION + 16'(32 * session), snd_after);
    records = (first_outcome != "dropped") + (queued_outcome != "dropped");
    if (snd_after != snd_before + ((first_outcome == "sent") ? 64 : 0)) begin
      fail("snd_nxt wrong after a bad verdict");
    end
    if (halts.size() != halts_before + ((first_outcome == "sent") ? 1 : 0)) begin
      fail("pair halts wrong after a bad verdict");
    end
    if (dones.size() != done_before + records) fail("wrong number of completion records");
    for (int d = done_before; d < dones.size(); d++) begin
      if (dones[d].aborted != !(d == done_before && first_outcome == "sent")) begin
        fail("wrong abort flag in a completion record");
      end
    end
  end
  if (count_events(EVT_UNVERIFIED_SEND) != 4) fail("missing unverified send events");
endtask

// Verify-mode orders wait for their verdict
task automatic test_verify_wait();
  tbt_order_entry_t entry;
  int unsigned push_cycle;
  int unsigned start_cycle;
  int unsigned starts_before;
  for (int i = 0; i < 4; i++) begin
    wait_idle();
    starts_before = starts.size();
    entry = make_entry(i, i % SESSIONS, random_qty(), $urandom(), epoch_now, 1'b1, i);
    void'(add_expect(entry, i == 2 ? "dropped" : "sent"));
    push_one(entry, push_cycle);
    repeat (40) @(negedge clk);
    if (starts.size() != starts_before) fail("verify-mode order started before its verdict");
    if (!(ord_all_queue[0].valid && ord_all_queue[0].verify)) fail("verify-mode order not queued");
    @(negedge clk);
    arb_all_verdict = verdict_of(epoch_now, i != 2);
    push_cycle = cycle;
    @(negedge clk);
    arb_all_verdict = '0;
    if (i != 2) begin
      wait_start(starts_before, start_cycle);
      if (start_cycle != push_cycle + LAT_ORDER_TX - 1)
        fail($sformatf("start %0d cycles after the verdict", start_cycle - push_cycle));
    end else if (ord_all_queue[0].valid) begin
      fail("bad verdict left the verify-mode order queued");
    end
    epoch_now++;
  end
  // Pushes that meet their own epoch's verdict in the push cycle
  for (int i = 0; i < 2; i++) begin
    wait_idle();
    starts_before = starts.size();
    entry = make_entry(6 + i, 2, random_qty(), $urandom(), epoch_now, 1'b1, 20 + i);
    void'(add_expect(entry, i == 0 ? "sent" : "dropped"));
    @(negedge clk);
    risk_ord_push[0] = entry;
    risk_ord_push[0].stamp = time_all_cycle - STAMP_W'(PUSH_CYCLE);
    arb_all_verdict = verdict_of(epoch_now, i == 0);
    push_cycle = cycle;
    @(negedge clk);
    risk_ord_push   = '0;
    arb_all_verdict = '0;
    epoch_now++;
    repeat (30) @(negedge clk);
    if (i == 0) begin
      if (starts.size() != starts_before + 1 || starts[starts_before] != push_cycle + LAT_ORDER_TX) begin
        fail("order verified in its push cycle did not start on time");
      end
    end else if (starts.size() != starts_before || ord_all_queue[0].valid) begin
      fail("order of a bad epoch pushed with its verdict was kept");
    end
  end

  // A verify-mode order with an empty dep does not wait
  wait_idle();
  starts_before = starts.size();
  entry = make_entry(5, 1, random_qty(), $urandom(), epoch_now, 1'b1, 9);
  entry.dep = '0;
  void'(add_expect(entry, "sent"));
  push_one(entry, push_cycle);
  wait_start(starts_before, start_cycle);
  if (start_cycle != push_cycle + LAT_ORDER_TX) fail("verified order waited");
  wait_idle();
endtask

// Verify-mode orders wait through a good verdict of another id and a bad verdict of an id
// outside their dep
task automatic test_verify_other_epoch();
  tbt_order_entry_t entry;
  int unsigned push_cycle;
  int unsigned start_cycle;
  int unsigned starts_before;
  for (int i = 0; i < 3; i++) begin
    wait_idle();
    starts_before = starts.size();
    entry = make_entry(i, (i + 1) % SESSIONS, random_qty(), $urandom(), epoch_now, 1'b1, 30 + i);
    void'(add_expect(entry, "sent"));
    push_one(entry, push_cycle);
    repeat (8) @(negedge clk);
    arb_all_verdict = verdict_of(epoch_now - 1'b1, 1'b1);
    @(negedge clk);
    arb_all_verdict = verdict_of(epoch_now + 1'b1, 1'b0);
    @(negedge clk);
    arb_all_verdict = '0;
    repeat (20) @(negedge clk);
    if (starts.size() != starts_before)
      fail("verify-mode order started on another id's verdict");
    if (!(ord_all_queue[0].valid && ord_all_queue[0].verify
          && ord_all_queue[0].dep == id_mask(epoch_now))) begin
      fail("verify-mode order not waiting after another id's verdict");
    end

    @(negedge clk);
    arb_all_verdict = verdict_of(epoch_now, 1'b1);
    push_cycle = cycle;
    @(negedge clk);
    arb_all_verdict = '0;
    wait_start(starts_before, start_cycle);
    if (start_cycle != push_cycle + LAT_ORDER_TX - 1) begin
      fail($sformatf("start %0d cycles after the verdict", start_cycle - push_cycle));
    end
    epoch_now++;
  end
  wait_idle();
endtask

// Kill lets the order on the wire finish and drops the rest
task automatic test_kill_on_wire();
  tbt_order_entry_t entries[$];
  int unsigned push_cycle;
  int unsigned start_cycle;
  int unsigned done_before;
  int unsigned starts_before;
  logic [31:0] snd_before;
  logic [31:0] snd_after;
  wait_idle();
  host_read(REG_SESSION + 16'(32 * 3), snd_before);
  done_before = dones.size();
  for (int i = 0; i < 5; i++) begin
    tbt_order_entry_t entry;
    entry = make_entry(i, 3, random_qty(), $urandom(), epoch_now, 1'b0, i);
    entries.push_back(entry);
    void'(add_expect(entry, i == 0 ? "sent" : "dropped"));
  end
  starts_before = starts.size();
  push_orders(entries, push_cycle);
  wait_start(starts_before, start_cycle);
  repeat (5) @(negedge clk);
  risk_ord_kill = 1'b1;
  @(negedge clk);
  entries.delete();
  entries.push_back(make_entry(6, 3, random_qty(), $urandom(), epoch_now, 1'b0, 7));
  void'(add_expect(entries[0], "dropped"));
  push_orders(entries, push_cycle);
  repeat (30) @(negedge clk);
  if (ord_risk_free != ($bits(ord_risk_free))'(ORDER_QUEUE_DEPTH)) fail("kill left entries queued");
  risk_ord_kill = 1'b0;
  wait_idle();
  host_read(REG_SESSION + 16'(32 * 3), snd_after);
  if (snd_after != snd_before + 64) fail("order on the wire did not commit under kill");
  if (dones.size() != done_before + 1 || dones[done_before].aborted)
    fail("order on the wire not completed");
  verdict(epoch_now, 1'b1);
  epoch_now++;
  entries.delete();
  entries.push_back(make_entry(7, 3, random_qty(), $urandom(), epoch_now, 1'b0, 8));
  void'(add_expect(entries[0], "sent"));
  push_orders(entries, push_cycle);
  verdict(epoch_now, 1'b1);
  epoch_now++;
  wait_idle();
endtask

// A body commit racing orders for the same instrument
task automatic test_body_race();
  int unsigned push_cycle;
  int unsigned commit_begin;
  int unsigned commit_end;
  int unsigned first;
  int unsigned starts_before;
  int unsigned alt;
  alt = num_bodies - 1;
  wait_idle();
  starts_before = starts.size();
  first = expected.size();
  for (int round = 0; round < 2; round++) begin
    tbt_order_entry_t entries[$];
    for (int i = 0; i < 2 * NUM_LANES; i++) begin
      tbt_order_entry_t entry;
      entry = make_entry(alt, i % SESSIONS, random_qty(), $urandom(), epoch_now, 1'b0, i);
      entries.push_back(entry);
      void'(add_expect(entry, "sent"));
    end
    push_orders(entries, push_cycle);
  end
  verdict(epoch_now, 1'b1);
  epoch_now++;
  repeat (40) @(negedge clk);
  for (int w = 0; w < 16; w++) host_write(REG_BODY_STAGE + 16'(4 * w), body_words[17*alt+1+w]);
  commit_begin = cycle;
  host_write(REG_BODY_COMMIT, body_words[17*alt]);
  commit_end = cycle;
  wait_idle();
  for (int i = 0; i < 16; i++) begin
    int unsigned decision;
    decision = starts[starts_before+i] - (LAT_ORDER_TX - 1);
    expected[first+i].versions = decision <= commit_begin ? "0" : decision > commit_end ? "1" : "0,1";
  end
  // Put the first body back for the other tests
  load_body(2);
endtask

// Reset while an order is on the wire
task automatic test_reset_mid_order();
  tbt_order_entry_t entry;
  int unsigned push_cycle;
  int unsigned start_cycle;
  int unsigned starts_before;
  logic [31:0] value;
  wait_idle();
  entry = make_entry(1, 0, random_qty(), $urandom(), epoch_now, 1'b0, 1);
  void'(add_expect(entry, "aborted"));
  starts_before = starts.size();
  push_one(entry, push_cycle);
  wait_start(starts_before, start_cycle);
  repeat (7) @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(negedge clk);
  if (s_axis_host_tready) fail("host stream ready in reset");
  flush_expect();
  $fwrite(capture_fd, "reset\n");
  $fwrite(expect_fd, "reset\n");
  @(negedge clk);
  rst_n = 1'b1;
  // First cycle after reset: an order with no session header yet, and a register read
  entry = make_entry(2, 1, random_qty(), $urandom(), epoch_now, 1'b0, 2);
  risk_ord_push[0] = entry;
  @(negedge clk);
  risk_ord_push = '0;
  host_read(REG_ORDER_ID, value);
  repeat (20) @(negedge clk);
  if (dones.size() == 0 || !dones[dones.size()-1].aborted)
    fail("order without a header not aborted");
  load_config();
  epoch_now = '0;
  for (int i = 0; i < 3; i++) begin
    entry = make_entry(i, i, random_qty(), $urandom(), epoch_now, 1'b0, i);
    void'(add_expect(entry, "sent"));
    push_one(entry, push_cycle);
  end
  verdict(epoch_now, 1'b1);
  epoch_now++;
  wait_idle();
endtask

// Parity errors on a body, a session header and the host store
task automatic test_parity_abort();
  tbt_order_entry_t entry;
  int unsigned push_cycle;
  int unsigned done_before;
  int unsigned instrument;
  logic [31:0] value;
  logic [31:0] rdata;
  logic error;
  int unsigned address;

  // Body
  wait_idle();
  instrument = instrument_of(3);
  dut.u_host.u_body_ram.g_flops.mem[instrument][77] = !dut.u_host.u_body_ram.g_flops.mem[instrument][77];
  done_before = dones.size();
  entry = make_entry(3, 0, random_qty(), $urandom(), epoch_now, 1'b0, 33);
  void'(add_expect(entry, "cancelled"));
  push_one(entry, push_cycle);
  wait_idle();
  if (dones.size() != done_before + 1 || !dones[done_before].aborted)
    fail("body parity did not abort");
  if (halts.size() == 0 || halts[halts.size()-1] != 33) fail("body parity did not halt the pair");
  host_access(1'b1, REG_BODY_LOAD, instrument, rdata, error);
  if (!error) fail("body load with bad parity answered without an error");
  load_body(3);

  // Session header
  dut.u_host.bank_q[2][dut.u_host.active_q[2]].header[100] = !dut.u_host.bank_q[2][dut.u_host.active_q[2]].header[100];
  entry = make_entry(4, 2, random_qty(), $urandom(), epoch_now, 1'b0, 44);
  void'(add_expect(entry, "cancelled"));
  push_one(entry, push_cycle);
  wait_idle();
  if (halts.size() == 0 || halts[halts.size()-1] != 44) fail("header parity did not halt the pair");
  load_session(2, 1'b0);
  entry = make_entry(4, 2, random_qty(), $urandom(), epoch_now, 1'b0, 45);
  void'(add_expect(entry, "sent"));
  push_one(entry, push_cycle);
  verdict(epoch_now, 1'b1);
  epoch_now++;
  wait_idle();

  // Host store: hold the port with orders while the frame is stored, then corrupt it
  for (int round = 0; round < 2; round++) begin
    tbt_order_entry_t entries[$];
    for (int i = 0; i < 2 * NUM_LANES; i++) begin
      entry = make_entry(i % (num_bodies - 1), i % SESSIONS, random_qty(), $urandom(), epoch_now,
                         1'b0, i);
      entries.push_back(entry);
      void'(add_expect(entry, "sent"));
    end
    push_orders(entries, push_cycle);
  end
  verdict(epoch_now, 1'b1);
  epoch_now++;
  send_host_frame(9, 1'b0);
  expect_host(9, "aborted");
  // Word 9 of the frame: row 2 of its rows, second beat of the row
  address = dut.u_store.desc_q[dut.u_store.desc_head_q].first + 9;
  dut.u_store.u_store_ram.g_flops.mem[address/4][65*(address%4)+3] =
      !dut.u_store.u_store_ram.g_flops.mem[address/4][65*(address%4)+3];
  wait_idle();
  host_read(REG_PARITY_ERRORS, value);
  if (value != 3) fail($sformatf("%0d parity errors counted", value));
  if (count_events(EVT_PARITY) != 3) fail("missing parity events");
endtask

// Injected parity errors: one write of each table stores its parity inverted
task automatic test_parity_inject();
  tbt_order_entry_t entry;
  int unsigned push_cycle;
  int unsigned done_before;
  logic [31:0] value;
  logic [31:0] rdata;
  logic error;

  // Body: only the next commit is hit, and the bit clears itself
  wait_idle();
  host_write(REG_PARITY_INJECT, 32'h1);
  host_read(REG_PARITY_INJECT, value);
  if (value != 32'h1) fail($sformatf("PARITY_INJECT reads %h after writing 1", value));
  load_body(3);
  host_read(REG_PARITY_INJECT, value);
  if (value != 32'h0) fail($sformatf("PARITY_INJECT reads %h after a body commit", value));
  load_body(4);
  done_before = dones.size();
  entry = make_entry(3, 0, random_qty(), $urandom(), epoch_now, 1'b0, 21);
  void'(add_expect(entry, "cancelled"));
  push_one(entry, push_cycle);
  entry = make_entry(4, 1, random_qty(), $urandom(), epoch_now, 1'b0, 22);
  void'(add_expect(entry, "sent"));
  push_one(entry, push_cycle);
  verdict(epoch_now, 1'b1);
  epoch_now++;
  wait_idle();
  if (dones.size() != done_before + 2 || !dones[done_before].aborted
      || dones[done_before+1].aborted) begin
    fail("injected body parity did not cancel exactly the first order");
  end
  if (halts.size() == 0 || halts[halts.size()-1] != 21) fail("body parity did not halt the pair");
  host_access(1'b1, REG_BODY_LOAD, instrument_of(3), rdata, error);
  if (!error) fail("body load after an injected error answered without an error");
  load_body(3);
  entry = make_entry(3, 0, random_qty(), $urandom(), epoch_now, 1'b0, 23);
  void'(add_expect(entry, "sent"));
  push_one(entry, push_cycle);
  verdict(epoch_now, 1'b1);
  epoch_now++;
  wait_idle();

  // Session header: the bank written by the next commit
  host_write(REG_PARITY_INJECT, 32'h2);
  host_read(REG_PARITY_INJECT, value);
  if (value != 32'h2) fail($sformatf("PARITY_INJECT reads %h after writing 2", value));
  load_session(2, 1'b0);
  host_read(REG_PARITY_INJECT, value);
  if (value != 32'h0) fail($sformatf("PARITY_INJECT reads %h after a header commit", value));
  entry = make_entry(4, 2, random_qty(), $urandom(), epoch_now, 1'b0, 24);
  void'(add_expect(entry, "cancelled"));
  push_one(entry, push_cycle);
  wait_idle();
  if (halts.size() == 0 || halts[halts.size()-1] != 24) fail("header parity did not halt the pair");
  load_session(2, 1'b0);
  entry = make_entry(4, 2, random_qty(), $urandom(), epoch_now, 1'b0, 25);
  void'(add_expect(entry, "sent"));
  push_one(entry, push_cycle);
  verdict(epoch_now, 1'b1);
  epoch_now++;
  wait_idle();

  // A write of 0 takes back an injection before it is used
  host_write(REG_PARITY_INJECT, 32'h3);
  host_write(REG_PARITY_INJECT, 32'h0);
  load_body(3);
  entry = make_entry(3, 0, random_qty(), $urandom(), epoch_now, 1'b0, 26);
  void'(add_expect(entry, "sent"));
  push_one(entry, push_cycle);
  verdict(epoch_now, 1'b1);
  epoch_now++;
  wait_idle();

  host_read(REG_PARITY_ERRORS, value);
  if (value != 2) fail($sformatf("%0d parity errors counted", value));
  if (count_events(EVT_PARITY) != 2) fail("missing parity events");
endtask

// An order cancelled at its start check, with the next order queued behind it
task automatic test_cancel_restart();
  tbt_order_entry_t entries[$];
  tbt_order_entry_t entry;
  int unsigned push_cycle;
  int unsigned starts_before;
  int unsigned done_before;
  int unsigned start_cycle;
  wait_idle();
  host_write(REG_PARITY_INJECT, 32'h1);
  load_body(3);
  starts_before = starts.size();
  done_before = dones.size();
  entry = make_entry(3, 0, random_qty(), $urandom(), epoch_now, 1'b0, 31);
  entries.push_back(entry);
  void'(add_expect(entry, "cancelled"));
  entry = make_entry(4, 1, random_qty(), $urandom(), epoch_now, 1'b0, 32);
  entries.push_back(entry);
  void'(add_expect(entry, "sent"));
  push_orders(entries, push_cycle);
  wait_start(starts_before, start_cycle);
  verdict(epoch_now, 1'b1);
  epoch_now++;
  wait_idle();
  if (dones.size() != done_before + 2 || !dones[done_before].aborted) begin
    fail("cancelled order not reported aborted");
  end else begin
    if (done_cycles[done_before] != push_cycle + LAT_ORDER_TX) begin
      fail($sformatf("cancelled order done %0d cycles after its push",
                     done_cycles[done_before] - push_cycle));
    end
    if (start_cycle != done_cycles[done_before] + LAT_ORDER_TX - 1) begin
      fail($sformatf("next start word %0d cycles after the cancelled order's done",
                     start_cycle - done_cycles[done_before]));
    end
  end
  if (starts.size() != starts_before + 1) fail("the cancelled order reached the port");
  load_body(3);

  // Cancelled by a bad verdict in the cycle before its start word; a verdict in the start cycle
  // drops the entry instead, and one in the cycle of the start word aborts it on the wire
  for (int lead = LAT_ORDER_TX - 1; lead <= LAT_ORDER_TX - 1; lead++) begin
    int unsigned verdict_cycle;
    entries.delete();
    starts_before = starts.size();
    done_before = dones.size();
    entry = make_entry(3, 0, random_qty(), $urandom(), epoch_now, 1'b0, 33);
    entries.push_back(entry);
    void'(add_expect(entry, "cancelled"));
    entry = make_entry(4, 1, random_qty(), $urandom(), epoch_now + 1'b1, 1'b0, 34);
    entries.push_back(entry);
    void'(add_expect(entry, "sent"));
    push_orders(entries, push_cycle);
    while (cycle < push_cycle + lead) @(negedge clk);
    verdict_cycle = cycle;
    arb_all_verdict = verdict_of(epoch_now, 1'b0);
    @(negedge clk);
    arb_all_verdict = '0;
    wait_start(starts_before, start_cycle);
    verdict(epoch_now + 1'b1, 1'b1);
    epoch_now += 2;
    wait_idle();
    if (dones.size() != done_before + 2 || !dones[done_before].aborted) begin
      fail($sformatf("order with a bad verdict %0d cycles after its push not aborted", lead));
    end else begin
      if (done_cycles[done_before] != verdict_cycle + 1) begin
        fail($sformatf("aborted order done %0d cycles after its verdict",
                       done_cycles[done_before] - verdict_cycle));
      end
      if (start_cycle != done_cycles[done_before] + LAT_ORDER_TX - 1) begin
        fail($sformatf("next start word %0d cycles after the aborted order's done",
                       start_cycle - done_cycles[done_before]));
      end
    end
    if (starts.size() != starts_before + 1) fail("the aborted order reached the port");
  end
endtask

// The sent-before-verdict flag of ORDER_SENT against the cycle of a good or bad verdict,
// counted from the start word S; the last FCS byte is in S+16
task automatic test_sent_flag();
  int offsets[4] = '{5, 16, 17, 17};
  bit goods[4] = '{1'b1, 1'b1, 1'b1, 1'b0};
  for (int round = 0; round < 4; round++) begin
    tbt_order_entry_t entry;
    int unsigned push_cycle;
    int unsigned starts_before;
    int unsigned start_cycle;
    int unsigned halts_before;
    int unsigned unverified_before;
    int sent_index;
    bit flagged;
    wait_idle();
    starts_before = starts.size();
    halts_before = halts.size();
    unverified_before = count_events(EVT_UNVERIFIED_SEND);
    entry = make_entry(round % (num_bodies - 1), round % SESSIONS, random_qty(), $urandom(),
                       epoch_now, 1'b0, 40 + round);
    void'(add_expect(entry, "sent"));
    push_one(entry, push_cycle);
    wait_start(starts_before, start_cycle);
    while (cycle < start_cycle + offsets[round]) @(negedge clk);
    arb_all_verdict = verdict_of(epoch_now, goods[round]);
    @(negedge clk);
    arb_all_verdict = '0;
    epoch_now++;
    wait_idle();
    sent_index = -1;
    foreach (events[i]) if (events[i].code == EVT_ORDER_SENT) sent_index = i;
    flagged = (sent_index >= 0) && events[sent_index].flags[0];
    if (sent_index < 0 || events[sent_index].aux[7:0] != 8'(40 + round)) begin
      fail($sformatf("no ORDER_SENT for the order of round %0d", round));
    end else if (flagged != (offsets[round] > 16)) begin
      fail($sformatf("ORDER_SENT flag %0d with the verdict in S+%0d", flagged, offsets[round]));
    end
    if (!goods[round]) begin
      if (count_events(EVT_UNVERIFIED_SEND) != unverified_before + 1) begin
        fail("no unverified send for a bad verdict after the last FCS byte");
      end
      if (halts.size() != halts_before + 1 || halts[halts_before] != 40 + round) begin
        fail("pair not halted by a bad verdict after the last FCS byte");
      end
    end else if (count_events(EVT_UNVERIFIED_SEND) != unverified_before
                 || halts.size() != halts_before) begin
      fail($sformatf("unverified send after a good verdict in S+%0d", offsets[round]));
    end
  end
endtask

// Watch completions: each order is listed through the cycle of its ord_risk_done and gone next
task automatic watch_done_listing(input int unsigned count);
  int unsigned seen;
  int unsigned waited;
  seen   = 0;
  waited = 0;
  while (seen < count && waited < 5000) begin
    @(negedge clk);
    waited++;
    if (ord_risk_done.valid) begin
      tbt_order_done_t done;
      logic [QUEUE_IDX_W:0] free_at_done;
      done = ord_risk_done;
      free_at_done = ord_risk_free;
      seen++;
      begin
        bit listed;
        listed = 1'b0;
        foreach (ord_all_queue[i]) begin
          listed |= ord_all_queue[i].valid && ord_all_queue[i].started
              && ord_all_queue[i].instrument == done.instrument && ord_all_queue[i].qty == done.qty
              && ord_all_queue[i].pair == done.pair && ord_all_queue[i].session == done.session
              && ord_all_queue[i].dep == done.dep;
        end
        if (!listed) fail("order not listed in the cycle of its completion");
      end
      @(negedge clk);
      if (ord_risk_free != free_at_done + 1'b1) begin
        fail($sformatf("free slots %0d after a completion, %0d before", ord_risk_free, free_at_done
             ));
      end
      foreach (ord_all_queue[i]) begin
        if (ord_all_queue[i].valid && ord_all_queue[i].qty == done.qty
            && ord_all_queue[i].pair == done.pair) begin
          fail("order still listed in the cycle after its completion");
        end
      end
    end
  end
  if (seen < count) fail($sformatf("%0d completions seen, %0d expected", seen, count));
endtask

// Queue listing around completions: back to back, after an abort, and under kill
task automatic test_done_listing();
  tbt_order_entry_t entries[$];
  tbt_order_entry_t entry;
  int unsigned push_cycle;
  int unsigned start_cycle;
  int unsigned starts_before;
  int unsigned done_before;
  int unsigned verdict_cycle;

  // Back to back, so the next order starts in the cycle its predecessor ends
  wait_idle();
  starts_before = starts.size();
  for (int i = 0; i < 3; i++) begin
    entry = make_entry(i, i, (i % 2 == 0) ? 1000 + i : -(1000 + i), $urandom(), epoch_now, 1'b0,
                       60 + i);
    entries.push_back(entry);
    void'(add_expect(entry, "sent"));
  end
  fork
    watch_done_listing(3);
    begin
      push_orders(entries, push_cycle);
      verdict(epoch_now, 1'b1);
    end
  join
  epoch_now++;
  wait_idle();
  if (starts.size() != starts_before + 3) fail("not every order started");
  else begin
    if (starts[starts_before] != push_cycle + LAT_ORDER_TX) fail("first order late");
    for (int i = starts_before + 1; i < starts.size(); i++) begin
      if (starts[i] - starts[i-1] != 18)
        fail($sformatf("orders %0d cycles apart", starts[i] - starts[i-1]));
    end
  end

  // An abort lets the next order start in the cycle the aborted one is still listed
  entries.delete();
  entry = make_entry(3, 1, 2000, $urandom(), epoch_now, 1'b0, 70);
  entries.push_back(entry);
  void'(add_expect(entry, "aborted"));
  entry = make_entry(4, 1, -2001, $urandom(), epoch_now + 1'b1, 1'b0, 71);
  entries.push_back(entry);
  void'(add_expect(entry, "sent"));
  starts_before = starts.size();
  done_before   = dones.size();
  fork
    watch_done_listing(2);
    begin
      push_orders(entries, push_cycle);
      wait_start(starts_before, start_cycle);
      repeat (5) @(negedge clk);
      @(negedge clk);
      arb_all_verdict = verdict_of(epoch_now, 1'b0);
      verdict_cycle = cycle;
      @(negedge clk);
      arb_all_verdict = '0;
      wait_start(starts_before + 1, start_cycle);
      if (start_cycle != verdict_cycle + 4) begin
        fail(
            $sformatf(
            "order after an abort started %0d cycles after the verdict", start_cycle - verdict_cycle
            ));
      end
      verdict(epoch_now + 1'b1, 1'b1);
    end
  join
  epoch_now += 2;
  wait_idle();
  if (dones.size() != done_before + 2 || !dones[done_before].aborted || dones[done_before+1].aborted) begin
    fail("wrong completions around an abort");
  end

  // Kill drops the waiting orders; the one on the wire is listed until its completion
  entries.delete();
  for (int i = 0; i < 3; i++) begin
    entry = make_entry(5 + i, 2, 3000 + i, $urandom(), epoch_now, 1'b0, 80 + i);
    entries.push_back(entry);
    void'(add_expect(entry, i == 0 ? "sent" : "dropped"));
  end
  starts_before = starts.size();
  fork
    watch_done_listing(1);
    begin
      push_orders(entries, push_cycle);
      wait_start(starts_before, start_cycle);
      repeat (3) @(negedge clk);
      risk_ord_kill = 1'b1;
      repeat (2) @(negedge clk);
      if (ord_risk_free != ($bits(ord_risk_free))'(ORDER_QUEUE_DEPTH - 1)) begin
        fail("kill did not leave only the order on the wire");
      end
    end
  join
  risk_ord_kill = 1'b0;
  verdict(epoch_now, 1'b1);
  epoch_now++;
  wait_idle();
endtask

// A bad verdict in the push cycle (main-path cycle 23) drops the pushes of its epoch
task automatic test_verdict_at_push();
  tbt_order_entry_t entries[$];
  tbt_order_entry_t entry;
  int unsigned push_cycle;
  int unsigned start_cycle;
  int unsigned starts_before;
  int unsigned done_before;
  logic [EPOCH_W-1:0] bad_epoch;

  // Idle port: four entries of the bad epoch, two of the next epoch behind them
  wait_idle();
  bad_epoch = epoch_now;
  starts_before = starts.size();
  done_before = dones.size();
  for (int lane = 0; lane < 6; lane++) begin
    entry = make_entry(
        lane,
        lane % SESSIONS,
        random_qty(),
        $urandom(),
        (lane < 4) ? bad_epoch : bad_epoch + 1'b1,
        lane % 2 == 1,
        90 + lane
    );
    entries.push_back(entry);
    void'(add_expect(entry, (lane < 4) ? "dropped" : "sent"));
  end
  @(negedge clk);
  foreach (entries[i]) begin
    risk_ord_push[i] = entries[i];
    risk_ord_push[i].stamp = time_all_cycle - STAMP_W'(PUSH_CYCLE);
  end
  arb_all_verdict = verdict_of(bad_epoch, 1'b0);
  push_cycle = cycle;
  @(negedge clk);
  risk_ord_push   = '0;
  arb_all_verdict = '0;
  if (ord_risk_free != ($bits(ord_risk_free))'(ORDER_QUEUE_DEPTH - 2)) begin
    fail($sformatf("%0d free slots after a push that met its bad verdict", ord_risk_free));
  end
  foreach (ord_all_queue[i]) begin
    if (ord_all_queue[i].valid && ord_all_queue[i].dep[bad_epoch]) begin
      fail("entry of the bad epoch queued");
    end
  end
  // The cut-through survivor starts on time, past the cleared slots
  wait_start(starts_before, start_cycle);
  if (start_cycle != push_cycle + LAT_ORDER_TX) begin
    fail($sformatf("survivor started %0d cycles after the push", start_cycle - push_cycle));
  end
  verdict(bad_epoch + 1'b1, 1'b1);
  wait_idle();
  if (starts.size() != starts_before + 2) fail("orders of the bad epoch started");
  if (dones.size() != done_before + 2) fail("wrong number of completions");
  for (int d = done_before; d < dones.size(); d++) begin
    if (dones[d].dep[bad_epoch] || dones[d].aborted) fail("completion of the bad epoch");
  end
  epoch_now += 2;

  // Busy port: pushes of a bad epoch behind the order on the wire never start
  bad_epoch = epoch_now + 1'b1;
  entry = make_entry(7, 0, random_qty(), $urandom(), epoch_now, 1'b0, 100);
  void'(add_expect(entry, "sent"));
  starts_before = starts.size();
  done_before   = dones.size();
  push_one(entry, push_cycle);
  verdict(epoch_now, 1'b1);
  wait_start(starts_before, start_cycle);
  entries.delete();
  for (int lane = 0; lane < 3; lane++) begin
    entry = make_entry(
        lane,
        lane,
        random_qty(),
        $urandom(),
        (lane < 2) ? bad_epoch : bad_epoch + 1'b1,
        1'b0,
        101 + lane
    );
    entries.push_back(entry);
    void'(add_expect(entry, (lane < 2) ? "dropped" : "sent"));
  end
  @(negedge clk);
  foreach (entries[i]) begin
    risk_ord_push[i] = entries[i];
    risk_ord_push[i].stamp = time_all_cycle - STAMP_W'(PUSH_CYCLE);
  end
  arb_all_verdict = verdict_of(bad_epoch, 1'b0);
  @(negedge clk);
  risk_ord_push   = '0;
  arb_all_verdict = '0;
  foreach (ord_all_queue[i]) begin
    if (ord_all_queue[i].valid && ord_all_queue[i].dep[bad_epoch]) begin
      fail("entry of the bad epoch queued behind the order on the wire");
    end
  end
  verdict(bad_epoch + 1'b1, 1'b1);
  wait_idle();
  if (starts.size() != starts_before + 2) fail("orders of the bad epoch started");
  else if (starts[starts_before+1] - starts[starts_before] != 18)
    fail("next order not back to back");
  for (int d = done_before; d < dones.size(); d++) begin
    if (dones[d].dep[bad_epoch] || dones[d].aborted) fail("completion of the bad epoch");
  end
  epoch_now += 3;
endtask

// Completions from index from on, by pair, in the order they were shown
function automatic string done_pairs(input int unsigned from);
  string text;
  text = "";
  for (int d = from; d < dones.size(); d++) begin
    text = {text, $sformatf("%0d", dones[d].pair)};
    if (dones[d].aborted) text = {text, "a"};
    text = {text, " "};
  end
  return text;
endfunction

function automatic int last_event(input tbt_evt_code_e code);
  int found;
  found = -1;
  foreach (events[i]) if (events[i].code == code) found = i;
  return found;
endfunction

task automatic expect_no_start(input int unsigned starts_before, input int unsigned cycles,
                               input string what);
  repeat (cycles) @(negedge clk);
  if (starts.size() != starts_before) fail({what, " started"});
endtask

task automatic show_verdict(input tbt_emask_t good, input tbt_emask_t bad,
                            output int unsigned verdict_cycle);
  @(negedge clk);
  arb_all_verdict.good = good;
  arb_all_verdict.bad = bad;
  verdict_cycle = cycle;
  @(negedge clk);
  arb_all_verdict = '0;
endtask

// An early push is held one cycle, so it shows its start word in the same main-path cycle
task automatic test_early_latency();
  int unsigned push_cycle;
  int unsigned start_cycle;
  int unsigned starts_before;
  int unsigned samples_before;
  int unsigned verdict_cycle;
  tbt_order_entry_t entry;
  for (int i = 0; i < 6; i++) begin
    wait_idle();
    starts_before  = starts.size();
    samples_before = samples.size();
    entry = make_entry(i % (num_bodies - 1), i % SESSIONS, random_qty(), $urandom(), 2'(i), 1'b0,
                       110 + i);
    entry.early = 1'b1;
    void'(add_expect(entry, "sent"));
    // Line B's order of the same decision is pushed one cycle later and starts behind it
    @(negedge clk);
    risk_ord_push[0] = entry;
    risk_ord_push[0].stamp = time_all_cycle - STAMP_W'(PUSH_CYCLE - 1);
    push_cycle = cycle;
    @(negedge clk);
    risk_ord_push = '0;
    if (!(ord_all_queue[0].valid && ord_all_queue[0].early)) fail("early entry not held");
    if (i % 2 == 1) begin
      risk_ord_push[0] = make_entry((i + 1) % (num_bodies - 1), (i + 1) % SESSIONS, random_qty(),
                                    $urandom(), 2'(i + 1), 1'b0, 120 + i);
      risk_ord_push[0].stamp = time_all_cycle - STAMP_W'(PUSH_CYCLE);
      void'(add_expect(risk_ord_push[0], "sent"));
      @(negedge clk);
      risk_ord_push = '0;
    end
    wait_start(starts_before, start_cycle);
    if (start_cycle != push_cycle + LAT_ORDER_TX + LAT_EARLY_HOLD) begin
      fail($sformatf("early start word %0d cycles after the push", start_cycle - push_cycle));
    end
    if (i % 2 == 1) begin
      wait_start(starts_before + 1, start_cycle);
      if (start_cycle != starts[starts_before] + 18) fail("line B's order not right behind");
    end
    show_verdict(id_mask(2'(i)) | id_mask(2'(i + 1)), '0, verdict_cycle);
    wait_idle();
    if (samples.size() <= samples_before || samples[samples_before] != STAMP_W'(LAT_TICK_TO_TRADE))
      fail("early order's tick-to-trade sample wrong");
  end
endtask

// DR-20: a verify-mode order waits at the head while later cut-through orders start, and the
// IPv4 ID and snd_nxt follow the start order
task automatic test_start_order();
  tbt_order_entry_t x_order;
  tbt_order_entry_t y_order;
  tbt_order_entry_t w_order;
  int unsigned push_cycle;
  int unsigned start_cycle;
  int unsigned starts_before;
  int unsigned done_before;
  int unsigned verdict_cycle;
  logic [31:0] snd_before;
  logic [31:0] snd_after;
  logic [31:0] ip_id_before;
  logic [31:0] ip_id_after;
  for (int round = 0; round < 2; round++) begin
    int unsigned session;
    session = 1 + round;
    wait_idle();
    host_read(REG_SESSION + 16'(32 * session), snd_before);
    host_read(REG_SESSION + 16'(32 * session) + 16'h4, ip_id_before);
    starts_before = starts.size();
    done_before = dones.size();
    x_order = make_entry(1, session, random_qty(), $urandom(), 2'd0, 1'b1, 130);
    y_order = make_entry(2, session, random_qty(), $urandom(), 2'd1, 1'b0, 131);
    w_order = make_entry(3, session, random_qty(), $urandom(), 2'd2, 1'b0, 132);
    void'(add_expect(x_order, "sent"));
    void'(add_expect(y_order, "sent"));
    void'(add_expect(w_order, "sent"));
    push_one(x_order, push_cycle);
    expect_no_start(starts_before, 6, "verify-mode order before its verdict");
    if (!(ord_all_queue[0].valid && ord_all_queue[0].verify)) fail("X not waiting at the head");
    push_one(y_order, push_cycle);
    wait_start(starts_before, start_cycle);
    if (start_cycle != push_cycle + LAT_ORDER_TX) fail("Y did not start at once behind X");
    repeat (4) @(negedge clk);
    push_one(w_order, push_cycle);
    // In the first round X's verdict comes while Y is on the wire, so X, older than W, goes
    // next. In the second it comes after W has started.
    if (round == 0) begin
      show_verdict(id_mask(2'd0), '0, verdict_cycle);
    end else begin
      wait_start(starts_before + 1, start_cycle);
      show_verdict(id_mask(2'd0), '0, verdict_cycle);
    end
    show_verdict(id_mask(2'd1) | id_mask(2'd2), '0, verdict_cycle);
    wait_idle();
    if (starts.size() != starts_before + 3) fail("not every order started");
    if (done_pairs(done_before) != ((round == 0) ? "131 130 132 " : "131 132 130 ")) begin
      fail({"start order ", done_pairs(done_before)});
    end
    for (int i = starts_before + 1; i < starts.size(); i++) begin
      if (starts[i] - starts[i-1] != 18) fail("orders not back to back");
    end
    host_read(REG_SESSION + 16'(32 * session), snd_after);
    host_read(REG_SESSION + 16'(32 * session) + 16'h4, ip_id_after);
    if (snd_after != snd_before + 3 * 64) fail("snd_nxt not moved on by three orders");
    if (ip_id_after[15:0] != ip_id_before[15:0] + 16'd3) fail("IP_ID not moved on by three");
  end
endtask

// Both legs of an action start back to back, even when an older entry becomes ready between
task automatic test_legs_back_to_back();
  tbt_order_entry_t x_order;
  tbt_order_entry_t entries[$];
  int unsigned push_cycle;
  int unsigned start_cycle;
  int unsigned starts_before;
  int unsigned done_before;
  int unsigned verdict_cycle;
  for (int round = 0; round < 2; round++) begin
    wait_idle();
    starts_before = starts.size();
    done_before = dones.size();
    x_order = make_entry(1, 0, random_qty(), $urandom(), 2'd0, 1'b1, 140);
    void'(add_expect(x_order, "sent"));
    push_one(x_order, push_cycle);
    entries.delete();
    for (int leg = 0; leg < 2; leg++) begin
      entries.push_back(make_entry(2 + leg, 1 + leg, random_qty(), $urandom(), 2'd1, 1'b0,
                                   141 + leg));
      entries[leg].last_leg = leg == 1;
      void'(add_expect(entries[leg], "sent"));
    end
    // In the second round a cut-through order of the same cycle sits behind the legs
    if (round == 1) begin
      entries.push_back(make_entry(4, 3, random_qty(), $urandom(), 2'd2, 1'b0, 143));
      void'(add_expect(entries[2], "sent"));
    end
    push_orders(entries, push_cycle);
    wait_start(starts_before, start_cycle);
    if (start_cycle != push_cycle + LAT_ORDER_TX) fail("first leg late");
    show_verdict(id_mask(2'd0), '0, verdict_cycle);
    wait_start(starts_before + 1, start_cycle);
    if (start_cycle != starts[starts_before] + 18) fail("second leg not back to back");
    show_verdict(id_mask(2'd1) | id_mask(2'd2), '0, verdict_cycle);
    wait_idle();
    if (done_pairs(done_before) != ((round == 0) ? "141 142 140 " : "141 142 140 143 ")) begin
      fail({"legs not back to back: ", done_pairs(done_before)});
    end
  end
endtask

// Bad verdicts on two-bit deps: queued entries dropped, the order on the wire aborted, and a
// standing order halting its pair after its FCS has left; good verdicts retire standing orders
task automatic test_bad_dep();
  tbt_order_entry_t entry;
  tbt_order_entry_t entries[$];
  int unsigned push_cycle;
  int unsigned start_cycle;
  int unsigned starts_before;
  int unsigned done_before;
  int unsigned halts_before;
  int unsigned unverified_before;
  int unsigned verdict_cycle;
  int found;
  logic [31:0] snd_before;
  logic [31:0] snd_after;

  // Queued: only the entries whose dep holds the bad id leave, with no completion
  wait_idle();
  starts_before = starts.size();
  done_before = dones.size();
  for (int i = 0; i < 3; i++) begin
    entry = make_entry(i, i, random_qty(), $urandom(), 2'd0, 1'b1, 150 + i);
    entry.dep = (i == 0) ? id_mask(2'd0) : (i == 1) ? id_mask(2'd1) : id_mask(2'd0) | id_mask(2'd1);
    entries.push_back(entry);
    void'(add_expect(entry, (i == 0) ? "sent" : "dropped"));
  end
  push_orders(entries, push_cycle);
  repeat (3) @(negedge clk);
  show_verdict('0, id_mask(2'd1), verdict_cycle);
  if (ord_risk_free != ($bits(ord_risk_free))'(ORDER_QUEUE_DEPTH - 1)) begin
    fail("bad verdict did not clear exactly the entries holding its id");
  end
  expect_no_start(starts_before, 5, "order of an open id in verify mode");
  show_verdict(id_mask(2'd0), '0, verdict_cycle);
  wait_start(starts_before, start_cycle);
  if (start_cycle != verdict_cycle + LAT_ORDER_TX - 1) fail("survivor late after its verdict");
  wait_idle();
  if (done_pairs(done_before) != "150 ") fail({"completions ", done_pairs(done_before)});

  // On the wire: one id good, the other bad, so the order is aborted and snd_nxt stays
  host_read(REG_SESSION + 16'(32 * 2), snd_before);
  starts_before = starts.size();
  done_before = dones.size();
  entry = make_entry(3, 2, random_qty(), $urandom(), 2'd2, 1'b0, 160);
  entry.dep = id_mask(2'd2) | id_mask(2'd3);
  void'(add_expect(entry, "aborted"));
  push_one(entry, push_cycle);
  wait_start(starts_before, start_cycle);
  show_verdict(id_mask(2'd2), '0, verdict_cycle);
  repeat (2) @(negedge clk);
  show_verdict('0, id_mask(2'd3), verdict_cycle);
  wait_idle();
  host_read(REG_SESSION + 16'(32 * 2), snd_after);
  if (snd_after != snd_before) fail("snd_nxt moved for an aborted order");
  if (dones.size() != done_before + 1 || !dones[done_before].aborted
      || done_cycles[done_before] != verdict_cycle + 1) begin
    fail("order on the wire not aborted in the cycle after the bad verdict");
  end else if (dones[done_before].dep != id_mask(2'd3)) begin
    fail("aborted order's completion does not show its remaining dep");
  end

  // Standing: the FCS leaves with one id open, which then turns bad
  starts_before = starts.size();
  done_before = dones.size();
  halts_before = halts.size();
  unverified_before = count_events(EVT_UNVERIFIED_SEND);
  entry = make_entry(4, 3, random_qty(), $urandom(), 2'd0, 1'b0, 161);
  entry.dep = id_mask(2'd0) | id_mask(2'd1);
  void'(add_expect(entry, "sent"));
  push_one(entry, push_cycle);
  wait_start(starts_before, start_cycle);
  show_verdict(id_mask(2'd0), '0, verdict_cycle);
  while (dones.size() == done_before) @(negedge clk);
  if (dones[done_before].aborted || dones[done_before].dep != id_mask(2'd1)) begin
    fail("standing order's completion wrong");
  end
  repeat (4) @(negedge clk);
  if (halts.size() != halts_before) fail("pair halted before any bad verdict");
  show_verdict('0, id_mask(2'd1), verdict_cycle);
  repeat (10) @(negedge clk);
  if (halts.size() != halts_before + 1 || halts[halts_before] != 161) begin
    fail("standing order's pair not halted by the bad verdict");
  end
  found = last_event(EVT_UNVERIFIED_SEND);
  if (count_events(EVT_UNVERIFIED_SEND) != unverified_before + 1 || found < 0) begin
    fail("no unverified send event");
  end else if (events[found].aux[7:0] != 8'd161 || events[found].data0[15:8] != 8'(id_mask(2'd1)))
  begin
    fail("unverified send event fields wrong");
  end
  found = last_event(EVT_ORDER_SENT);
  if (found < 0 || !events[found].flags[0]) fail("standing order's ORDER_SENT not flagged");

  // Standing, then retired by two good verdicts
  starts_before = starts.size();
  halts_before = halts.size();
  entry = make_entry(5, 0, random_qty(), $urandom(), 2'd2, 1'b0, 162);
  entry.dep = id_mask(2'd2) | id_mask(2'd3);
  void'(add_expect(entry, "sent"));
  push_one(entry, push_cycle);
  wait_start(starts_before, start_cycle);
  while (cycle < start_cycle + 20) @(negedge clk);
  if (dut.u_events.free_count != STANDING_SLOTS - 1) fail("standing order not kept");
  show_verdict(id_mask(2'd2), '0, verdict_cycle);
  if (dut.u_events.free_count != STANDING_SLOTS - 1) fail("standing order left with one id open");
  show_verdict(id_mask(2'd3), '0, verdict_cycle);
  if (dut.u_events.free_count != STANDING_SLOTS) fail("standing order not retired");
  show_verdict('0, id_mask(2'd3) | id_mask(2'd2), verdict_cycle);
  repeat (5) @(negedge clk);
  if (halts.size() != halts_before) fail("retired standing order halted");
  wait_idle();
endtask

// The table of standing orders holds STANDING_SLOTS entries. Orders that stand while it is full
// are kept by pair, so a cut-through order never waits for room, and a bad verdict halts the
// table's pairs first and then the spilled pairs, lowest pair first.
task automatic test_standing_full();
  tbt_order_entry_t entry;
  int unsigned push_cycle;
  int unsigned start_cycle;
  int unsigned starts_before;
  int unsigned done_before;
  int unsigned halts_before;
  int unsigned unverified_before;
  int unsigned verdict_cycle;
  int unsigned spill_pairs[$];
  int unsigned flagged;
  string order;
  string halted;
  wait_idle();
  done_before = dones.size();
  halts_before = halts.size();
  unverified_before = count_events(EVT_UNVERIFIED_SEND);
  spill_pairs = '{231, 230, 231, 232};
  order = "";

  // Every order starts on time, whatever the table holds
  for (int i = 0; i < STANDING_SLOTS + 4; i++) begin
    int unsigned pair;
    pair = (i < STANDING_SLOTS) ? 210 + i : spill_pairs[i-STANDING_SLOTS];
    entry = make_entry(i % (num_bodies - 1), i % SESSIONS, random_qty(), $urandom(), 2'd1, 1'b0,
                       pair);
    void'(add_expect(entry, "sent"));
    starts_before = starts.size();
    push_one(entry, push_cycle);
    wait_start(starts_before, start_cycle);
    if (start_cycle != push_cycle + LAT_ORDER_TX) fail("cut-through order waited for the table");
    order = {order, $sformatf("%0d ", pair)};
    wait_idle();
  end
  if (done_pairs(done_before) != order) fail({"completions ", done_pairs(done_before)});
  if (dut.u_events.free_count != 0) fail("standing orders not kept in the table");
  for (int p = 230; p <= 232; p++) begin
    if (dut.u_events.pair_dep_q[p] != id_mask(2'd1)) fail($sformatf("pair %0d not kept", p));
  end

  // A spilled order whose only id turns good leaves nothing behind
  entry = make_entry(0, 0, random_qty(), $urandom(), 2'd2, 1'b0, 233);
  void'(add_expect(entry, "sent"));
  starts_before = starts.size();
  push_one(entry, push_cycle);
  wait_start(starts_before, start_cycle);
  wait_idle();
  if (dut.u_events.pair_dep_q[233] != id_mask(2'd2)) fail("pair 233 not kept");
  show_verdict(id_mask(2'd2), '0, verdict_cycle);
  if (dut.u_events.pair_dep_q[233] != '0) fail("spilled order not retired by its good verdict");
  repeat (5) @(negedge clk);
  if (halts.size() != halts_before) fail("pair halted before any bad verdict");

  // The bad verdict halts the sixteen table pairs, then pairs 230 to 232 once each
  show_verdict('0, id_mask(2'd1), verdict_cycle);
  repeat (STANDING_SLOTS + 3 + 10) @(negedge clk);
  halted = "";
  for (int i = halts_before; i < halts.size(); i++) halted = {halted, $sformatf("%0d ", halts[i])};
  order = "";
  for (int i = 0; i < STANDING_SLOTS; i++) order = {order, $sformatf("%0d ", 210 + i)};
  order = {order, "230 231 232 "};
  if (halted != order) fail({"halted pairs ", halted});
  if (count_events(EVT_UNVERIFIED_SEND) != unverified_before + STANDING_SLOTS + 3) begin
    fail("unverified send events do not match the halts");
  end
  flagged = 0;
  foreach (events[i]) begin
    if (events[i].code == EVT_UNVERIFIED_SEND && events[i].flags[0]) begin
      flagged++;
      if (events[i].aux != 32'(230 + flagged - 1) || events[i].id != '0
          || events[i].data0 != '0 || events[i].data1 != '0) begin
        fail("spilled pair's unverified send event fields wrong");
      end
    end
  end
  if (flagged != 3) fail($sformatf("%0d spilled pairs reported", flagged));
  if (dut.u_events.free_count != STANDING_SLOTS) fail("table not empty after the halts");
  if (dut.u_events.pair_halt_q != '0 || dut.u_events.pair_dep_q != '0) fail("spilled pairs left");
endtask

// Two verdicts in one cycle: a good and a bad id, then two good ids
task automatic test_two_verdicts();
  tbt_order_entry_t entry;
  tbt_order_entry_t entries[$];
  int unsigned push_cycle;
  int unsigned start_cycle;
  int unsigned starts_before;
  int unsigned done_before;
  int unsigned verdict_cycle;
  wait_idle();
  starts_before = starts.size();
  done_before = dones.size();
  entry = make_entry(0, 0, random_qty(), $urandom(), 2'd1, 1'b0, 190);
  void'(add_expect(entry, "aborted"));
  push_one(entry, push_cycle);
  for (int i = 0; i < 3; i++) begin
    entry = make_entry(1 + i, 1 + i, random_qty(), $urandom(), 2'd0, 1'b1, 191 + i);
    entry.dep = (i == 0) ? id_mask(2'd0) : (i == 1) ? id_mask(2'd1) : id_mask(2'd0) | id_mask(2'd1);
    entries.push_back(entry);
    void'(add_expect(entry, (i == 0) ? "sent" : "dropped"));
  end
  push_orders(entries, push_cycle);
  wait_start(starts_before, start_cycle);
  while (cycle < start_cycle + 5) @(negedge clk);
  show_verdict(id_mask(2'd0), id_mask(2'd1), verdict_cycle);
  wait_start(starts_before + 1, start_cycle);
  if (start_cycle != verdict_cycle + 4) fail("order after the abort late");
  wait_idle();
  if (done_pairs(done_before) != "190a 191 ") fail({"completions ", done_pairs(done_before)});

  // Both ids of a verify-mode order's dep good in one cycle
  starts_before = starts.size();
  entry = make_entry(4, 3, random_qty(), $urandom(), 2'd2, 1'b1, 195);
  entry.dep = id_mask(2'd2) | id_mask(2'd3);
  void'(add_expect(entry, "sent"));
  push_one(entry, push_cycle);
  expect_no_start(starts_before, 10, "verify-mode order before its verdicts");
  show_verdict(id_mask(2'd2) | id_mask(2'd3), '0, verdict_cycle);
  wait_start(starts_before, start_cycle);
  if (start_cycle != verdict_cycle + LAT_ORDER_TX - 1) fail("order late after two good verdicts");
  wait_idle();
endtask

// A verify-mode order with a two-bit dep waits for both verdicts
task automatic test_verify_two_ids();
  tbt_order_entry_t entry;
  int unsigned push_cycle;
  int unsigned start_cycle;
  int unsigned starts_before;
  int unsigned verdict_cycle;
  for (int round = 0; round < 4; round++) begin
    logic [EPOCH_W-1:0] first;
    logic [EPOCH_W-1:0] second;
    first  = 2'(round);
    second = 2'(round + 1 + round % 2);
    wait_idle();
    starts_before = starts.size();
    entry = make_entry(round, round, random_qty(), $urandom(), first, 1'b1, 200 + round);
    entry.dep = id_mask(first) | id_mask(second);
    void'(add_expect(entry, "sent"));
    push_one(entry, push_cycle);
    expect_no_start(starts_before, 8, "verify-mode order before any verdict");
    show_verdict(id_mask(first), '0, verdict_cycle);
    expect_no_start(starts_before, 20, "verify-mode order with one id open");
    if (!(ord_all_queue[0].valid && ord_all_queue[0].dep == id_mask(second))) begin
      fail("queued dep does not show the open id alone");
    end
    show_verdict(id_mask(second), '0, verdict_cycle);
    wait_start(starts_before, start_cycle);
    if (start_cycle != verdict_cycle + LAT_ORDER_TX - 1) fail("order late after its last verdict");
  end
  wait_idle();
endtask

// Beats from..to-1 of a host frame, without gaps
task automatic send_host_beats(input int unsigned index, input int unsigned from,
                               input int unsigned to);
  logic [63:0] head;
  int unsigned length;
  int unsigned beats;
  head = host_beats[host_first[index]];
  length = head[15:0];
  beats = (length + 7) / 8;
  for (int b = from; b < to; b++) begin
    @(negedge clk);
    s_axis_host_tvalid = 1'b1;
    s_axis_host_tdata = host_beats[host_first[index]+1+b];
    s_axis_host_tlast = b == beats - 1;
    s_axis_host_tuser = head[50:48];
    s_axis_host_tkeep = (b == beats - 1 && length % 8 != 0) ? 8'((1 << (length % 8)) - 1) : 8'hFF;
    do @(posedge clk); while (!s_axis_host_tready);
  end
  @(negedge clk);
  s_axis_host_tvalid = 1'b0;
  s_axis_host_tlast  = 1'b0;
endtask

// Running CRC-32 register after the given bytes, as the abort word carries it
function automatic logic [31:0] crc_state(input logic [63:0] words[$]);
  logic [31:0] state;
  state = '1;
  foreach (words[w]) begin
    for (int b = 0; b < 8; b++) begin
      state ^= 32'(words[w][8*b+:8]);
      for (int k = 0; k < 8; k++) state = state[0] ? (state >> 1) ^ 32'hEDB88320 : state >> 1;
    end
  end
  return state;
endfunction

// The logged frame: start word, the first data words of the host frame, the abort word in place
// of data word `bad`, and idles after it
task automatic check_store_abort(input int unsigned index, input int unsigned bad);
  logic [63:0] sent[$];
  int start;
  int unsigned idles;
  start = -1;
  foreach (port_words[i]) begin
    if (start < 0 && port_words[i][71:64] == 8'h01 && port_words[i][7:0] == XGMII_START) start = i;
  end
  if (start < 0) begin
    fail("no start word for the host frame");
    return;
  end
  for (int k = 0; k < bad; k++) sent.push_back(host_beats[host_first[index]+1+k]);
  if (port_words.size() < start + bad + 4) begin
    fail("port log too short");
    return;
  end
  foreach (sent[k]) begin
    if (port_words[start+1+k] != {8'h00, sent[k]}) begin
      fail($sformatf("data word %0d is %h, expected %h", k, port_words[start+1+k], sent[k]));
    end
  end
  if (port_words[start+1+bad] != {8'hF0, XGMII_IDLE, XGMII_IDLE, XGMII_TERM, XGMII_ERROR,
                                   crc_state(sent)}) begin
    fail($sformatf("data word %0d is %h, not the abort word", bad, port_words[start+1+bad]));
  end
  idles = 0;
  for (int i = start + 2 + bad; i < port_words.size(); i++) begin
    if (port_words[i] != {8'hFF, {8{XGMII_IDLE}}}) begin
      fail($sformatf("word %h on the port %0d words after the abort", port_words[i],
                     i - start - 1 - bad));
      break;
    end
    idles++;
  end
  if (idles < 2) fail($sformatf("%0d idle words after the abort", idles));
endtask

// EVT_PARITY of the host store for the frame's session, and no other event since `from`
task automatic check_store_event(input int unsigned from, input int unsigned session);
  if (events.size() != from + 1) begin
    fail($sformatf("%0d events for one aborted host frame", events.size() - from));
  end else if (events[from].code != EVT_PARITY || events[from].unit != UNIT_ORDER
      || events[from].flags != 4'd5 || events[from].id != 16'(session)
      || events[from].aux != 32'(session) << 8 || events[from].data0 != '0
      || events[from].data1 != '0) begin
    fail($sformatf("host store event %p", events[from]));
  end
endtask

// PARITY_INJECT bit 2: the next row written to the host frame store has its first beat's parity
// inverted, the frame aborts at that beat's word and the bit clears; writing 0 takes it back
task automatic test_host_store_inject();
  int unsigned frame;
  logic [63:0] head;
  logic [31:0] value;
  logic [31:0] errors_before;
  int unsigned events_before;
  int unsigned first_row;

  frame = 9;
  head = host_beats[host_first[frame]];
  if ((head[15:0] + 31) / 32 < 2) fail("host frame of one row");
  wait_idle();
  host_read(REG_PARITY_ERRORS, errors_before);

  // Fault in the frame's first row, so the abort word follows the start word
  host_read(REG_PARITY_INJECT, value);
  if (value != 32'h0) fail($sformatf("PARITY_INJECT reads %h before the test", value));
  host_write(REG_PARITY_INJECT, 32'h4);
  host_read(REG_PARITY_INJECT, value);
  if (value != 32'h4) fail($sformatf("PARITY_INJECT reads %h after writing 4", value));
  events_before = events.size();
  first_row = dut.u_store.write_row_q;
  port_words.delete();
  port_log = 1'b1;
  send_host_frame(frame, 1'b0);
  expect_host(frame, "aborted");
  host_read(REG_PARITY_INJECT, value);
  if (value != 32'h0) fail($sformatf("PARITY_INJECT reads %h after the row write", value));
  wait_idle();
  port_log = 1'b0;
  check_store_abort(frame, 0);
  check_store_event(events_before, head[49:48]);
  if (inject_rows.size() != 1 || inject_rows[0] != first_row) begin
    fail("the injection did not hit the frame's first row");
  end
  host_read(REG_PARITY_ERRORS, value);
  if (value != errors_before + 1) begin
    fail($sformatf("PARITY_ERRORS moved by %0d", value - errors_before));
  end

  // The next frames are good, the long one written over every row of the store
  send_host_frame(frame, 1'b0);
  expect_host(frame, "sent");
  wait_idle();
  send_host_frame(12, 1'b0);
  expect_host(12, "sent");
  wait_idle(20000);

  // Fault in the second row: set the bit once the first row is in
  events_before = events.size();
  first_row = dut.u_store.write_row_q;
  port_words.delete();
  port_log = 1'b1;
  send_host_beats(frame, 0, 4);
  repeat (4) @(negedge clk);
  host_write(REG_PARITY_INJECT, 32'h4);
  host_read(REG_PARITY_INJECT, value);
  if (value != 32'h4) fail($sformatf("PARITY_INJECT reads %h with a frame half in", value));
  send_host_beats(frame, 4, (head[15:0] + 7) / 8);
  expect_host(frame, "aborted");
  host_read(REG_PARITY_INJECT, value);
  if (value != 32'h0) fail($sformatf("PARITY_INJECT reads %h after the row write", value));
  wait_idle();
  port_log = 1'b0;
  check_store_abort(frame, 4);
  check_store_event(events_before, head[49:48]);
  if (inject_rows.size() != 2 || inject_rows[1] != first_row + 1) begin
    fail("the injection did not hit the frame's second row");
  end

  // A write of 0 takes the injection back
  events_before = events.size();
  host_write(REG_PARITY_INJECT, 32'h4);
  host_write(REG_PARITY_INJECT, 32'h0);
  host_read(REG_PARITY_INJECT, value);
  if (value != 32'h0) fail($sformatf("PARITY_INJECT reads %h after writing 0", value));
  send_host_frame(frame, 1'b0);
  expect_host(frame, "sent");
  wait_idle();
  if (inject_rows.size() != 2) fail("a taken-back injection hit a row");
  if (events.size() != events_before) fail("event for a good host frame");
  host_read(REG_PARITY_ERRORS, value);
  if (value != errors_before + 2) begin
    fail($sformatf("PARITY_ERRORS moved by %0d", value - errors_before));
  end
endtask

// Ones'-complement sums whose halfwords add up to 0x100000 or more
function automatic logic [15:0] body_sum_of(input int unsigned index);
  int unsigned total;
  total = 0;
  for (int w = 0; w < 16; w++) begin
    logic [31:0] word;
    word = body_words[17*index+1+w];
    total += {word[7:0], word[15:8]};
    total += {word[23:16], word[31:24]};
  end
  while (total > 32'hFFFF) total = (total & 32'hFFFF) + (total >> 16);
  return 16'(total);
endfunction

task automatic test_body_sum_carry();
  int unsigned spare;
  int unsigned carry;
  int unsigned push_cycle;
  logic [31:0] value;

  // Every byte 0xFF: 32 halfwords of 0xFFFF, the largest total (0x1FFFE0)
  spare = 0;
  for (int b = 0; b < num_bodies; b++) begin
    for (int c = 0; c < num_bodies; c++) if (instrument_of(c) == spare) spare++;
  end
  for (int w = 0; w < 16; w++) host_write(REG_BODY_STAGE + 16'(4 * w), 32'hFFFF_FFFF);
  host_write(REG_BODY_COMMIT, spare);
  host_read(REG_BODY_SUM, value);
  if (value != 32'hFFFF) fail($sformatf("BODY_SUM %h after the commit of an all-ones body", value));
  host_write(REG_BODY_LOAD, spare);
  host_read(REG_BODY_SUM, value);
  if (value != 32'hFFFF) fail($sformatf("BODY_SUM %h after the load of an all-ones body", value));

  // The stored sum of every loaded body
  for (int b = 0; b < num_bodies - 1; b++) begin
    host_write(REG_BODY_LOAD, instrument_of(b));
    host_read(REG_BODY_SUM, value);
    if (value != 32'(body_sum_of(b))) begin
      fail($sformatf("BODY_SUM %h of instrument %0d, expected %h", value, instrument_of(b),
                     body_sum_of(b)));
    end
  end

  // Orders on the body of 0xFF outside the patches, in every session and on both sides
  carry = num_bodies - 2;
  for (int i = 0; i < 2 * SESSIONS; i++) begin
    tbt_order_entry_t entry;
    wait_idle();
    entry = make_entry(carry, i % SESSIONS, (i < SESSIONS) ? 1000 + i : -1000 - i, $urandom(),
                       epoch_now, 1'b0, i);
    void'(add_expect(entry, "sent"));
    push_one(entry, push_cycle);
    verdict(epoch_now, 1'b1);
    epoch_now++;
  end
  wait_idle();
endtask

// EVT_ORDER_ABORT reports the time of day of the start word S, or 0 when the start word never left
task automatic test_abort_tod();
  int offsets[$] = '{-2, -1, 0, 1};
  foreach (offsets[i]) begin
    tbt_order_entry_t entry;
    tbt_event_t abort_event;
    int unsigned push_cycle;
    int unsigned starts_before;
    int unsigned aborts_before;
    int unsigned start_cycle;
    string outcome;
    wait_idle();
    repeat (20) @(negedge clk);
    starts_before = starts.size();
    aborts_before = count_events(EVT_ORDER_ABORT);
    outcome = offsets[i] <= -2 ? "dropped" : offsets[i] <= -1 ? "cancelled" : "aborted";
    entry = make_entry(i % (num_bodies - 1), i % SESSIONS, random_qty(), $urandom(), epoch_now,
                       1'b0, 60 + i);
    void'(add_expect(entry, outcome));
    @(negedge clk);
    risk_ord_push[0] = entry;
    risk_ord_push[0].stamp = time_all_cycle - STAMP_W'(PUSH_CYCLE);
    push_cycle = cycle;
    @(negedge clk);
    risk_ord_push = '0;
    while (cycle < push_cycle + LAT_ORDER_TX + offsets[i]) @(negedge clk);
    arb_all_verdict = verdict_of(epoch_now, 1'b0);
    @(negedge clk);
    arb_all_verdict = '0;
    epoch_now++;
    wait_idle();
    repeat (20) @(negedge clk);

    if (offsets[i] <= -2) begin
      if (count_events(EVT_ORDER_ABORT) != aborts_before) fail("abort event for a dropped entry");
      continue;
    end
    if (count_events(EVT_ORDER_ABORT) != aborts_before + 1) begin
      fail($sformatf("no abort event for a verdict %0d cycles from S", offsets[i]));
      continue;
    end
    foreach (events[e]) if (events[e].code == EVT_ORDER_ABORT) abort_event = events[e];
    if (abort_event.flags != 4'(tbt_order_pkg::ABORT_VERDICT)) fail("abort event without the verdict reason");
    if (offsets[i] < 0) begin
      if (starts.size() != starts_before) fail("start word on the port for a cancelled order");
      if (abort_event.data0 != '0) begin
        fail($sformatf("abort data0 %h for an order that never left", abort_event.data0));
      end
    end else begin
      start_cycle = starts.size() > starts_before ? starts[starts_before] : 0;
      if (start_cycle != push_cycle + LAT_ORDER_TX) fail("start word not in S");
      if (starts.size() > starts_before && abort_event.data0 != start_tods[starts_before]) begin
        fail($sformatf("abort data0 %h for a verdict %0d cycles from S, start word at %h",
                       abort_event.data0, offsets[i], start_tods[starts_before]));
      end
    end
  end
endtask

// Only an entry with replay clear gives a tick-to-trade sample
task automatic test_replay_sample();
  logic replay[$] = '{1'b1, 1'b0, 1'b1};
  int unsigned samples_before;
  int unsigned sent_before;
  samples_before = samples.size();
  sent_before = count_events(EVT_ORDER_SENT);
  foreach (replay[i]) begin
    tbt_order_entry_t entry;
    int unsigned push_cycle;
    int unsigned samples_now;
    wait_idle();
    samples_now = samples.size();
    entry = make_entry(i % (num_bodies - 1), i % SESSIONS, random_qty(), $urandom(), epoch_now,
                       1'b0, 70 + i);
    entry.replay = replay[i];
    void'(add_expect(entry, "sent"));
    push_one(entry, push_cycle);
    verdict(epoch_now, 1'b1);
    epoch_now++;
    wait_idle();
    if (samples.size() != samples_now + (replay[i] ? 0 : 1)) begin
      fail($sformatf("%0d samples for an order with replay %0d", samples.size() - samples_now,
                     replay[i]));
    end
  end
  if (count_events(EVT_ORDER_SENT) != sent_before + replay.size()) fail("orders not all sent");
  if (samples.size() != samples_before + 1) fail("not exactly one sample");
  else if (samples[samples_before] != STAMP_W'(LAT_TICK_TO_TRADE)) begin
    fail($sformatf("sample %0d cycles", samples[samples_before]));
  end
endtask

// Event path model for evt_ready held low. Each source has one holding register ahead of the
// output register, which takes the lowest held source while it is empty.
typedef struct {
  tbt_evt_code_e code;
  int unsigned   key;
} model_event_t;

localparam int unsigned MODEL_SOURCES = 3;

logic         model_out_valid;
model_event_t model_out;
logic         model_held_valid[MODEL_SOURCES];
model_event_t model_held[MODEL_SOURCES];

function automatic int unsigned model_source(input tbt_evt_code_e code);
  case (code)
    EVT_PARITY: return 1;
    EVT_HOST_FRAME_DROP: return 2;
    default: return 0;
  endcase
endfunction

function automatic void model_clear();
  model_out_valid = 1'b0;
  foreach (model_held_valid[s]) model_held_valid[s] = 1'b0;
endfunction

// The events raised in one cycle; returns how many of them are lost
function automatic int unsigned model_raise(input model_event_t raised[$]);
  int unsigned lost;
  lost = 0;
  foreach (raised[i]) begin
    int unsigned source;
    source = model_source(raised[i].code);
    if (model_held_valid[source]) begin
      lost++;
    end else begin
      model_held_valid[source] = 1'b1;
      model_held[source] = raised[i];
    end
  end
  for (int s = 0; s < MODEL_SOURCES; s++) begin
    if (!model_out_valid && model_held_valid[s]) begin
      model_out_valid = 1'b1;
      model_out = model_held[s];
      model_held_valid[s] = 1'b0;
    end
  end
  return lost;
endfunction

function automatic model_event_t model_event(input tbt_evt_code_e code, input int unsigned key);
  model_event_t item;
  item.code = code;
  item.key  = key;
  return item;
endfunction

// An order whose body word fails parity, so it ends with EVT_ORDER_ABORT and EVT_PARITY
task automatic push_parity_order(input int unsigned pair, output int unsigned push_cycle);
  tbt_order_entry_t entry;
  int unsigned instrument;
  instrument = instrument_of(3);
  dut.u_host.u_body_ram.g_flops.mem[instrument][77] = !dut.u_host.u_body_ram.g_flops.mem[instrument][77];
  entry = make_entry(3, 0, random_qty(), $urandom(), epoch_now, 1'b0, pair);
  void'(add_expect(entry, "cancelled"));
  push_one(entry, push_cycle);
endtask

// With evt_ready held low, the sources fill up and then lose events, up to three in one cycle
// when a parity abort meets a host frame drop. Every event raised is delivered or counted.
task automatic test_drops_one_cycle();
  int unsigned long_frame;
  int unsigned session;
  int unsigned beats;
  int unsigned push_cycle;
  int unsigned lost;
  int unsigned raised;
  int unsigned counted;
  int unsigned events_before;
  int unsigned expected_counts[$];
  model_event_t group[$];
  model_event_t delivered[$];
  logic [31:0] value;

  long_frame = 0;
  foreach (host_first[i]) if (host_beats[host_first[i]][15:0] > 16'd4096) long_frame = i;
  session = host_beats[host_first[long_frame]][49:48];
  beats = (int'(host_beats[host_first[long_frame]][15:0]) + 7) / 8;

  wait_idle();
  model_clear();
  raised = 0;
  events_before = events.size();
  drop_counts.delete();
  evt_lossy = 1'b1;
  evt_hold = 1'b1;
  repeat (4) @(negedge clk);

  // The first order's abort fills the output register and its parity event a holding register
  push_parity_order(50, push_cycle);
  wait_idle();
  load_body(3);
  group = {model_event(EVT_ORDER_ABORT, 50), model_event(EVT_PARITY, 50)};
  raised += group.size();
  lost = model_raise(group);
  if (lost != 0) expected_counts.push_back(lost);

  // A frame drop fills its own register
  send_host_frame(long_frame, 1'b0);
  expect_host(long_frame, "dropped");
  repeat (10) @(negedge clk);
  group = {model_event(EVT_HOST_FRAME_DROP, session)};
  raised += group.size();
  lost = model_raise(group);
  if (lost != 0) expected_counts.push_back(lost);

  // Two parity aborts, the second losing both its events in one cycle
  for (int pair = 51; pair <= 52; pair++) begin
    push_parity_order(pair, push_cycle);
    wait_idle();
    load_body(3);
    group = {model_event(EVT_ORDER_ABORT, pair), model_event(EVT_PARITY, pair)};
    raised += group.size();
    lost = model_raise(group);
    if (lost != 0) expected_counts.push_back(lost);
  end

  // A parity abort and a frame drop in the same cycle. The frame's last beat waits until the
  // order has been pushed, then goes in S-1, so the drop reaches the events in S with the abort.
  send_host_beats(long_frame, 0, beats - 1);
  push_parity_order(53, push_cycle);
  fork
    send_host_beats(long_frame, beats - 1, beats);
    begin
      while (!ord_risk_done.valid && cycle < push_cycle + 20) @(negedge clk);
      if (!ord_risk_done.valid) fail("no completion for the last parity order");
      else if (!dut.store_events_drop) fail("frame drop not in the cycle of the order's abort");
    end
  join
  expect_host(long_frame, "dropped");
  wait_idle();
  load_body(3);
  group = {
      model_event(EVT_ORDER_ABORT, 53),
      model_event(EVT_PARITY, 53),
      model_event(EVT_HOST_FRAME_DROP, session)
  };
  raised += group.size();
  lost = model_raise(group);
  if (lost != 0) expected_counts.push_back(lost);

  // Release the stream
  repeat (10) @(negedge clk);
  evt_hold = 1'b0;
  repeat (20) @(negedge clk);
  evt_lossy = 1'b0;

  if (drop_counts.size() != expected_counts.size()) begin
    fail($sformatf("%0d cycles with drops, %0d expected", drop_counts.size(),
                   expected_counts.size()));
  end
  foreach (drop_counts[i]) begin
    if (i < expected_counts.size() && drop_counts[i] != expected_counts[i]) begin
      fail($sformatf("evt_drop %0d in drop cycle %0d, %0d events lost there", drop_counts[i], i,
                     expected_counts[i]));
    end
  end

  if (model_out_valid) delivered.push_back(model_out);
  for (int s = 0; s < MODEL_SOURCES; s++) if (model_held_valid[s]) delivered.push_back(model_held[s]);
  counted = 0;
  foreach (drop_counts[i]) counted += drop_counts[i];
  if (events.size() - events_before + counted != raised) begin
    fail($sformatf("%0d events raised, %0d delivered and %0d counted as dropped", raised,
                   events.size() - events_before, counted));
  end
  if (events.size() - events_before != delivered.size()) begin
    fail($sformatf("%0d events delivered, %0d expected", events.size() - events_before,
                   delivered.size()));
  end
  for (int e = events_before; e < events.size(); e++) begin
    int found;
    int unsigned key;
    key = (events[e].code == EVT_HOST_FRAME_DROP) ? int'(events[e].id) : int'(events[e].aux[7:0]);
    found = -1;
    foreach (delivered[d]) begin
      if (found < 0 && delivered[d].code == events[e].code && delivered[d].key == key) found = d;
    end
    if (found < 0) fail($sformatf("event %s of key %0d not expected", events[e].code.name(), key));
    else delivered.delete(found);
  end

  $display("drops in one cycle: evt_drop %p, expected %p", drop_counts, expected_counts);

  host_read(REG_PARITY_ERRORS, value);
  if (value != 4) fail($sformatf("%0d parity errors counted", value));
  host_read(REG_HOST_FRAMES_DROPPED, value);
  if (value != 2) fail($sformatf("%0d host frames dropped", value));
endtask

task automatic run_test(input string name);
  epoch_now = 2'd1;
  case (name)
    "idle_latency": test_idle_latency();
    "back_to_back": test_back_to_back();
    "random_orders": test_random_orders();
    "host_interleave": test_host_interleave();
    "host_stream": test_host_stream();
    "abort_on_wire": test_abort_on_wire();
    "verify_wait": test_verify_wait();
    "verify_other_epoch": test_verify_other_epoch();
    "kill_on_wire": test_kill_on_wire();
    "body_race": test_body_race();
    "reset_mid_order": test_reset_mid_order();
    "parity_abort": test_parity_abort();
    "parity_inject": test_parity_inject();
    "cancel_restart": test_cancel_restart();
    "sent_flag": test_sent_flag();
    "done_listing": test_done_listing();
    "verdict_at_push": test_verdict_at_push();
    "early_latency": test_early_latency();
    "start_order": test_start_order();
    "legs_back_to_back": test_legs_back_to_back();
    "bad_dep": test_bad_dep();
    "standing_full": test_standing_full();
    "two_verdicts": test_two_verdicts();
    "verify_two_ids": test_verify_two_ids();
    "host_store_inject": test_host_store_inject();
    "body_sum_carry": test_body_sum_carry();
    "abort_tod": test_abort_tod();
    "replay_sample": test_replay_sample();
    "drops_one_cycle": test_drops_one_cycle();
    default: fail({"unknown test ", name});
  endcase
endtask

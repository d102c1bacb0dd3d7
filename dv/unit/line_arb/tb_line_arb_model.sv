// Directed tests of the arbitration rules, on buffers of two descriptor slots
module tb_line_arb_model;
  import tbt_pkg::*;

  localparam int unsigned SLOTS = 2;
  localparam int unsigned BUFFER_BYTES = 1024;
  localparam int unsigned MAX_CYCLES = 6000;
  localparam int unsigned MAX_PAYLOAD = 2048;
  localparam int unsigned FRAME_OVERHEAD = 66;
  localparam logic [31:0] N = 32'h0000_0100;

  logic clk;
  logic rst_n;
  tbt_host_req_t host_req;
  tbt_host_rsp_t host_rsp;
  tbt_event_t evt;
  logic evt_valid;
  logic evt_ready;
  tbt_unit_drop_t evt_drop;
  tbt_rx_beat_t beat_in[2];
  tbt_rx_seq_t seq_in[2];
  tbt_rx_verdict_t verdict_in[2];
  logic [1:0] start_in;
  tbt_mrg_beat_t merged;
  tbt_verdict_t verdict_out;
  tbt_chan_status_t status[NUM_CHANNELS];

  tbt_line_arb #(
      .REPLAY_BYTES (BUFFER_BYTES),
      .REPLAY_FRAMES(SLOTS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_req             (host_req),
      .host_rsp             (host_rsp),
      .evt                  (evt),
      .evt_valid            (evt_valid),
      .evt_ready            (evt_ready),
      .evt_drop             (evt_drop),
      .mac_arb_beat_a_c2    (beat_in[0]),
      .mac_arb_beat_b_c2    (beat_in[1]),
      .mac_arb_seq_a        (seq_in[0]),
      .mac_arb_seq_b        (seq_in[1]),
      .mac_arb_verdict_a    (verdict_in[0]),
      .mac_arb_verdict_b    (verdict_in[1]),
      .mac_arb_frame_start_a(start_in[0]),
      .mac_arb_frame_start_b(start_in[1]),
      .ext_arb_ready        (1'b1),
      .arb_ext_beat_c3      (merged),
      .arb_all_verdict      (verdict_out),
      .arb_all_chan_status  (status)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Line schedules, one entry per cycle
  tbt_rx_beat_t sched_beat[2][MAX_CYCLES];
  tbt_rx_seq_t sched_seq[2][MAX_CYCLES];
  tbt_rx_verdict_t sched_verdict[2][MAX_CYCLES];
  logic sched_start[2][MAX_CYCLES];
  int line_free[2];
  int last_cycle;
  int cycle;
  bit running;
  int failures;
  string scenario;
  int gap_window;

  // Expected outcome, written by each scenario from the rules
  int frame_len[logic [31:0]];
  logic [31:0] expect_frames[$];
  logic [31:0] expect_gap_from[$];
  logic [31:0] expect_gap_to[$];
  int expect_overflow[2];
  int overflow_most[2];
  int mac_bad_copies;
  int no_gap_before;
  bit no_replay_from_a;
  bit check_no_early;

  function automatic logic [7:0] payload_byte(logic [31:0] seq, int index);
    logic [31:0] h;
    if (index < 4) return seq[8*(3-index)+:8];
    h = (seq * 32'h9E37_79B1) ^ (32'(index) * 32'h85EB_CA77);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    return h[7:0] ^ h[23:16];
  endfunction

  task automatic fail(string message);
    failures++;
    $display("FAIL %s at cycle %0d", message, cycle);
  endtask

  // One copy on one line, channel 0, payload from lane 2. Returns the cycle of its verdict.
  task automatic place(int line, logic [31:0] seq, int len, int start, bit good,
                       output int verdict);
    int t;
    int words;
    int fcs_word;
    int spoiled;
    tbt_rx_beat_t b;
    t = (start > line_free[line]) ? start : line_free[line];
    words = (len + 1) / 8 + 1;
    fcs_word = (len + 5) / 8;
    spoiled = good ? -1 : 5 + int'($urandom % 32'(len - 5));
    for (int k = 0; k < words; k++) begin
      b = '0;
      b.valid = 1'b1;
      b.offset = 16'(-2 + 8 * k);
      b.sof = (k == 0);
      b.eof = (k == words - 1);
      for (int i = 0; i < 8; i++) begin
        int offset;
        offset = -2 + 8 * k + i;
        if ((offset >= 0) && (offset < len)) begin
          b.keep[i] = 1'b1;
          b.data[8*i+:8] = payload_byte(seq, offset);
          if (offset == spoiled) b.data[8*i+:8] = ~b.data[8*i+:8];
        end else begin
          b.data[8*i+:8] = 8'($urandom);
        end
      end
      sched_beat[line][t+k] = b;
    end
    sched_seq[line][t] = '{valid: 1'b1, channel: '0, seq: seq};
    sched_verdict[line][t+fcs_word-1] = '{valid: 1'b1, good: good, reason: good ? 8'h00 : 8'h80};
    sched_start[line][t] = 1'b1;
    line_free[line] = t + (len + FRAME_OVERHEAD + 7) / 8;
    if (t + words > last_cycle) last_cycle = t + words;
    if (good) frame_len[seq] = len;
    else mac_bad_copies++;
    verdict = t + fcs_word - 1;
  endtask

  // Output monitor, one frame record per context
  logic [7:0] got_byte[NUM_CTX][MAX_PAYLOAD];
  bit got_seen[NUM_CTX][MAX_PAYLOAD];
  bit ctx_open[NUM_CTX];
  bit ctx_eof[NUM_CTX];
  bit ctx_has_id[NUM_CTX];
  bit ctx_verdict[NUM_CTX];
  bit ctx_good[NUM_CTX];
  logic [EPOCH_W-1:0] ctx_epoch[NUM_CTX];
  logic [31:0] delivered[$];
  logic [31:0] gap_from[$];
  logic [31:0] gap_to[$];
  int gap_cycle[$];
  int early_gaps;
  int bad_events;
  int dropped_events;
  int replay_from_a;

  task automatic commit_frame(int x);
    logic [31:0] seq;
    ctx_open[x] = 1'b0;
    if (!ctx_good[x]) return;
    seq = {got_byte[x][0], got_byte[x][1], got_byte[x][2], got_byte[x][3]};
    if (!frame_len.exists(seq)) begin
      fail($sformatf("committed frame %08x that has no good copy", seq));
      return;
    end
    for (int i = 0; i < int'(MAX_PAYLOAD); i++) begin
      if ((i < frame_len[seq]) && (!got_seen[x][i] || (got_byte[x][i] != payload_byte(seq, i)))) begin
        fail($sformatf("payload byte %0d of %08x", i, seq));
        return;
      end
      if ((i >= frame_len[seq]) && got_seen[x][i]) begin
        fail($sformatf("byte %0d past the end of %08x", i, seq));
        return;
      end
    end
    delivered.push_back(seq);
  endtask

  always @(posedge clk) begin
    tbt_mrg_part_t part;
    bit found;
    if (!rst_n) begin
      for (int x = 0; x < NUM_CTX; x++) ctx_open[x] = 1'b0;
    end else begin
      for (int x = 0; x < NUM_CTX; x++) begin
        part = merged[x];
        if (part.valid) begin
          if (part.sof) begin
            // One channel, so one frame on the stream at a time
            for (int y = 0; y < NUM_CTX; y++) begin
              if (ctx_open[y]) fail("frame started while another is open");
            end
            ctx_open[x] = 1'b1;
            ctx_eof[x] = 1'b0;
            ctx_has_id[x] = part.open;
            ctx_verdict[x] = !part.open;
            ctx_good[x] = !part.open;
            ctx_epoch[x] = part.epoch;
            for (int i = 0; i < int'(MAX_PAYLOAD); i++) got_seen[x][i] = 1'b0;
          end
          if (!ctx_open[x] || ctx_eof[x]) fail("part outside its frame");
          if (part.open && (ctx_verdict[x] || (part.epoch != ctx_epoch[x])))
            fail("open part without its own open id");
          if (ctx_verdict[x] && !ctx_good[x] && (part.keep != '0))
            fail("payload of a bad epoch after its verdict");
          for (int b = 0; b < MRG_BYTES; b++) begin
            int offset;
            offset = int'(16'(part.offset + 16'(b)));
            if (part.keep[b]) begin
              if (offset >= int'(MAX_PAYLOAD)) begin
                fail("offset out of range");
              end else begin
                got_byte[x][offset] = part.data[8*b+:8];
                got_seen[x][offset] = 1'b1;
              end
            end
          end
          if (part.eof) begin
            ctx_eof[x] = 1'b1;
            if (ctx_verdict[x]) commit_frame(x);
          end
        end
      end
      for (int e = 0; e < NUM_EPOCHS; e++) begin
        if (verdict_out.good[e] || verdict_out.bad[e]) begin
          found = 1'b0;
          for (int x = 0; x < NUM_CTX; x++) begin
            if (!found && ctx_open[x] && ctx_has_id[x] && !ctx_verdict[x]
                && (ctx_epoch[x] == EPOCH_W'(e))) begin
              found = 1'b1;
              ctx_verdict[x] = 1'b1;
              ctx_good[x] = verdict_out.good[e];
              if (ctx_eof[x]) commit_frame(x);
            end
          end
          if (!found) fail("verdict for no open epoch");
        end
      end
      dropped_events += int'(evt_drop);
      if (evt_valid && evt_ready) begin
        case (evt.code)
          EVT_GAP: begin
            gap_from.push_back(evt.data0[31:0]);
            gap_to.push_back(evt.data1[31:0]);
            gap_cycle.push_back(cycle);
            if (evt.flags[0]) early_gaps++;
          end
          EVT_FRAME_BAD: bad_events++;
          EVT_REPLAY: if (!evt.flags[0]) replay_from_a++;
          default: ;
        endcase
      end
    end
  end

  // Stimulus
  always @(negedge clk) begin
    for (int l = 0; l < 2; l++) begin
      if (rst_n && running && (cycle >= 0) && (cycle < int'(MAX_CYCLES))) begin
        beat_in[l] <= sched_beat[l][cycle];
        seq_in[l] <= sched_seq[l][cycle];
        verdict_in[l] <= sched_verdict[l][cycle];
        start_in[l] <= sched_start[l][cycle];
      end else begin
        beat_in[l] <= '0;
        seq_in[l] <= '0;
        verdict_in[l] <= '0;
        start_in[l] <= 1'b0;
      end
    end
    evt_ready <= ($urandom % 4) != 0;
  end

  always @(posedge clk) begin
    if (!running) cycle <= -1;
    else cycle <= cycle + 1;
  end

  task automatic host_access(input bit write, input logic [15:0] address, input logic [31:0] wdata,
                             output logic [31:0] rdata);
    @(negedge clk);
    host_req = '{valid: 1'b1, write: write, addr: address, wdata: wdata};
    forever begin
      @(negedge clk);
      if (host_rsp.ready) break;
    end
    rdata = host_rsp.rdata;
    if (host_rsp.error) fail($sformatf("host access to %04x answered an error", address));
    host_req = '0;
  endtask

  // Scenarios
  task automatic build_scenario();
    int verdict;
    int verdict_a;
    int verdict_b;
    int t;
    case (scenario)
      "a1": begin
        // A's frame reads N but fails its FCS. It goes live, B's good N waits as the standby and
        // is replayed after A's bad verdict.
        place(0, N, 300, 20, 1'b0, verdict);
        place(1, N, 100, 24 + int'($urandom % 16), 1'b1, verdict);
        place(0, N + 1, 120, 200, 1'b1, verdict);
        place(1, N + 1, 120, 205, 1'b1, verdict);
        expect_frames = '{N, N + 1};
      end
      "a9": begin
        // N is lost. A's long frame reads N+1 and fails, so the window expires on a pending
        // frame and waits. The gap goes to B's good N+1.
        gap_window = 30;
        place(0, N + 1, 700, 20, 1'b0, verdict_a);
        no_gap_before = verdict_a + 1;
        place(1, N + 1, 100, verdict_a + 60, 1'b1, verdict);
        place(0, N + 2, 100, verdict + 150, 1'b1, verdict);
        place(1, N + 2, 100, verdict + 155, 1'b1, verdict);
        expect_frames   = '{N + 1, N + 2};
        expect_gap_from = '{N};
        expect_gap_to   = '{N + 1};
      end
      "a8": begin
        // N is lost. A's N+1 fails and must be freed at its verdict, B's good N+1 comes later.
        gap_window = 60;
        place(0, N + 1, 200, 20, 1'b0, verdict_a);
        no_gap_before = verdict_a + 1;
        place(1, N + 1, 200, verdict_a + 40 + int'($urandom % 40), 1'b1, verdict);
        place(0, N + 2, 100, verdict + 150, 1'b1, verdict);
        place(1, N + 2, 100, verdict + 155, 1'b1, verdict);
        no_replay_from_a = 1'b1;
        expect_frames = '{N + 1, N + 2};
        expect_gap_from = '{N};
        expect_gap_to = '{N + 1};
      end
      "a10_in_flight": begin
        // A holds N+1 and N+2 in both slots while B's N is live, so A's copy of N finds no slot
        place(0, N + 1, 80, 20, 1'b1, verdict);
        place(0, N + 2, 80, 20, 1'b1, verdict);
        t = line_free[0] + 10;
        place(1, N, 400, t, 1'b1, verdict);
        place(0, N, 400, t + 5 + int'($urandom % 20), 1'b1, verdict);
        expect_frames   = '{N, N + 1, N + 2};
        expect_overflow = '{1, 0};
      end
      "a10_pending": begin
        // A's N+2 runs out of pages while B's N+1 is still arriving, so no ahead copy is known
        // good and the frame is only dropped. B's N follows and is delivered.
        place(0, N + 2, 1100, 20, 1'b1, verdict);
        frame_len.delete(N + 2);
        place(1, N + 1, 300, 130 + int'($urandom % 10), 1'b1, verdict);
        place(1, N, 100, verdict, 1'b1, verdict);
        expect_frames   = '{N, N + 1};
        expect_overflow = '{1, 0};
      end
      "a7": begin
        // N is lost. The gap releases B's N+1 while B's next two frames arrive back to back.
        gap_window = 40;
        place(1, N + 1, 100, 20, 1'b1, verdict);
        t = 45 + int'($urandom % 35);
        place(1, N + 2, 90, t, 1'b1, verdict);
        place(1, N + 3, 90, t, 1'b1, verdict);
        place(0, N + 2, 90, verdict + 150, 1'b1, verdict);
        place(0, N + 3, 90, verdict, 1'b1, verdict);
        expect_frames   = '{N + 1, N + 2, N + 3};
        expect_gap_from = '{N};
        expect_gap_to   = '{N + 1};
        overflow_most   = '{0, 1};
        // B's N+3 may be dropped before or after the window expires, so the gap may be early
        check_no_early  = 1'b0;
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
  endtask

  task automatic check_outcome();
    if (delivered.size() != expect_frames.size())
      fail($sformatf("%0d frames delivered, expected %0d", delivered.size(), expect_frames.size()));
    foreach (expect_frames[i]) begin
      if ((i < delivered.size()) && (delivered[i] != expect_frames[i]))
        fail($sformatf("frame %0d is %08x, expected %08x", i, delivered[i], expect_frames[i]));
    end
    if (dropped_events != 0) fail("events dropped");
    if (gap_to.size() != expect_gap_to.size())
      fail($sformatf("%0d gap events, expected %0d", gap_to.size(), expect_gap_to.size()));
    foreach (expect_gap_to[i]) begin
      if ((i < gap_to.size()) && ((gap_from[i] != expect_gap_from[i])
                                  || (gap_to[i] != expect_gap_to[i]))) begin
        fail($sformatf(
             "gap %0d from %08x to %08x, expected %08x to %08x",
             i,
             gap_from[i],
             gap_to[i],
             expect_gap_from[i],
             expect_gap_to[i]
             ));
      end
    end
    foreach (gap_cycle[i]) begin
      if (gap_cycle[i] < no_gap_before) fail("gap before the pending frame's verdict");
    end
    if (check_no_early && (early_gaps != 0)) fail("gap declared early");
    if (bad_events != mac_bad_copies)
      fail($sformatf("%0d bad-frame events for %0d bad copies", bad_events, mac_bad_copies));
    if (no_replay_from_a && (replay_from_a != 0)) fail("a frame of line A was replayed");
  endtask

  initial begin
    logic [31:0] rdata;
    logic [31:0] overflow[2];
    running = 1'b0;
    failures = 0;
    last_cycle = 0;
    line_free = '{0, 0};
    host_req = '0;
    mac_bad_copies = 0;
    no_gap_before = 0;
    no_replay_from_a = 1'b0;
    check_no_early = 1'b1;
    expect_overflow = '{0, 0};
    overflow_most = '{-1, -1};
    early_gaps = 0;
    bad_events = 0;
    dropped_events = 0;
    replay_from_a = 0;
    gap_window = 2000;
    for (int l = 0; l < 2; l++) begin
      for (int t = 0; t < int'(MAX_CYCLES); t++) begin
        sched_beat[l][t] = '0;
        sched_seq[l][t] = '0;
        sched_verdict[l][t] = '0;
        sched_start[l][t] = 1'b0;
      end
    end
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "a1";
    build_scenario();

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;
    host_access(1'b1, 16'h0104, N, rdata);
    host_access(1'b1, 16'h0108, 32'(gap_window), rdata);
    running = 1'b1;
    while (cycle < last_cycle + 300) begin
      @(posedge clk);
      if (cycle > int'(MAX_CYCLES) - 2) $fatal(1, "FAIL watchdog: test did not finish");
    end
    check_outcome();

    // Counters and the state left behind
    for (int l = 0; l < 2; l++) begin
      host_access(1'b0, 16'h0008 + 16'(4 * l), 32'd0, rdata);
      overflow[l] = rdata;
      if ((overflow_most[l] < 0) && (rdata != 32'(expect_overflow[l])))
        fail($sformatf("line %0d overflow count %0d, expected %0d", l, rdata, expect_overflow[l]));
      if ((overflow_most[l] >= 0) && (rdata > 32'(overflow_most[l])))
        fail($sformatf("line %0d overflow count %0d", l, rdata));
    end
    host_access(1'b0, 16'h0010, 32'd0, rdata);
    if (rdata != {16'(BUFFER_BYTES / 256), 16'(BUFFER_BYTES / 256)})
      fail($sformatf("replay buffers not empty at the end: free pages %08x", rdata));
    host_access(1'b0, 16'h0110, 32'd0, rdata);
    if (rdata[2:1] != 2'b00) fail("channel 0 still busy or in a gap");
    if (rdata[0] != (expect_gap_to.size() != 0)) fail("stale flag does not follow the gaps");
    host_access(1'b0, 16'h0104, 32'd0, rdata);
    if (rdata != expect_frames[$] + 32'd1)
      fail($sformatf("expected number %08x at the end", rdata));

    $display("%0d frames delivered, %0d gaps, %0d frames of line A and %0d of line B overflowed",
             delivered.size(), gap_to.size(), overflow[0], overflow[1]);
    if (failures == 0) begin
      $display("PASS tbt_line_arb_model %s", scenario);
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "FAIL tbt_line_arb_model %s: %0d checks failed", scenario, failures);
    end
  end

endmodule
